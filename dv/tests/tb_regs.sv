// Unit testbench of the APB register file.
module tb_regs;

  localparam int HALF = 5;
  localparam int SLOTS = 64;  // word slots 0x000 to 0x0fc

  typedef enum int {
    KIND_NONE,
    KIND_RW,
    KIND_ID,
    KIND_RO,
    KIND_W1C
  } kind_t;

  // REFERENCE MAP, from the register tables of the interface document
  localparam logic [31:0] ID_VALUE = 32'h4b56_5201;
  localparam logic [31:0] PERIOD_MIN = 32'd72533;  // 283.33 counts, 1.5 MHz
  localparam logic [31:0] PERIOD_MAX = 32'd181333;  // 708.33 counts, 600 kHz
  localparam int BIT_MARGIN = 8;  // BIT_CYCLES at least 4 x LINE_DELAY + 8
  localparam int LOG2_M_MIN = 2;
  localparam logic [31:0] PROT_DEFAULT = (32'd128 << 23) | ((32'h200 - 32'd128) << 12) | 32'd960;

  kind_t kind[SLOTS];
  logic [31:0] reset_value[SLOTS];
  logic [31:0] write_mask[SLOTS];
  logic [31:0] model[SLOTS];
  string reg_name[SLOTS];

  // DUT
  logic clk;
  logic rst_n;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [31:0] settings[20];
  wire [6:0] regs_fault_clear;
  logic [31:0] status_word;
  logic [31:0] stack_word;
  logic [31:0] frame_num_word;
  logic [31:0] slots_word;
  logic [6:0] fault_bits;
  logic [31:0] ontime_word;
  logic [127:0] local_charge_word;
  logic [17:0] lock_trim;
  logic lock_locked;
  logic lock_fallback;
  logic [6:0] event_pulse;  // step, release, retry, flag, commit, grant, cut

  kvr_regs u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .regs_ctrl_o       (settings[1]),
      .regs_period_o     (settings[2]),
      .regs_min_time_o   (settings[3]),
      .regs_kp_o         (settings[4]),
      .regs_ki_o         (settings[5]),
      .regs_kd_o         (settings[6]),
      .regs_step_window_o(settings[7]),
      .regs_step_ctrl_o  (settings[8]),
      .regs_softstart_o  (settings[9]),
      .regs_share_o      (settings[10]),
      .regs_shed_o       (settings[11]),
      .regs_bus_o        (settings[12]),
      .regs_lock_o       (settings[13]),
      .regs_lock_bin_o   (settings[14]),
      .regs_charge_o     (settings[15]),
      .regs_charge_time_o(settings[16]),
      .regs_prot_o       (settings[17]),
      .regs_prot_count_o (settings[18]),
      .regs_shed_dwell_o (settings[19]),
      .regs_fault_clear_o(regs_fault_clear),
      .status_i          (status_word),
      .stack_i           (stack_word),
      .frame_num_i       (frame_num_word),
      .slots_i           (slots_word),
      .fault_i           (fault_bits),
      .ontime_i          (ontime_word),
      .local_charge_i    (local_charge_word),
      .lock_trim_i       (lock_trim),
      .lock_locked_i     (lock_locked),
      .lock_fallback_i   (lock_fallback),
      .vloop_step_i      (event_pulse[0]),
      .vloop_release_i   (event_pulse[1]),
      .link_retry_i      (event_pulse[2]),
      .link_flag_i       (event_pulse[3]),
      .enum_commit_i     (event_pulse[4]),
      .link_grant_i      (event_pulse[5]),
      .prot_cut_start_i  (event_pulse[6])
  );

  assign settings[0] = 32'd0;

  bind kvr_regs kvr_apb_checker u_apb_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  // EVENT COUNTER MODEL, saturating at 255, a SYNC loss at each rise of fallback
  int event_count[7];
  int loss_count;
  logic fallback_before;
  int pulse_rate = 0;  // one pulse in this many cycles a counter, 0 for none

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 7; i++) event_count[i] <= 0;
      loss_count <= 0;
      fallback_before <= 1'b0;
    end else begin
      for (int i = 0; i < 7; i++) begin
        if (event_pulse[i] && event_count[i] < 255) event_count[i] <= event_count[i] + 1;
      end
      if (lock_fallback && !fallback_before && loss_count < 255) loss_count <= loss_count + 1;
      fallback_before <= lock_fallback;
    end
  end

  always @(negedge clk) begin
    for (int i = 0; i < 7; i++) begin
      event_pulse[i] <= (pulse_rate == 1) || (pulse_rate > 1 && $urandom_range(1, pulse_rate) == 1);
    end
    if (pulse_rate > 1 && $urandom_range(1, 4 * pulse_rate) == 1) lock_fallback <= !lock_fallback;
    else if (pulse_rate == 1) lock_fallback <= !lock_fallback;
  end

  // SCOREBOARD
  int errors = 0;
  int transfers = 0;
  int error_responses = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  task automatic add_reg(input int offset, input string name, input kind_t k,
                         input logic [31:0] value, input logic [31:0] mask);
    kind[offset/4] = k;
    reg_name[offset/4] = name;
    reset_value[offset/4] = value;
    write_mask[offset/4] = mask;
  endtask

  task automatic build_map();
    for (int i = 0; i < SLOTS; i++) begin
      kind[i] = KIND_NONE;
      reg_name[i] = "unmapped";
      reset_value[i] = '0;
      write_mask[i] = '0;
    end
    add_reg('h000, "ID", KIND_ID, ID_VALUE, '0);
    add_reg('h004, "CTRL", KIND_RW, 32'h0000_00f1, 32'h0000_00f1);
    add_reg('h008, "PERIOD", KIND_RW, 32'd136000, 32'h0003_ffff);  // 531.25 * 256
    add_reg('h00c, "MIN_TIME", KIND_RW, (32'd10 << 8) | 32'd8, 32'h0000_ffff);
    add_reg('h010, "KP", KIND_RW, 32'h800, 32'h0000_ffff);
    add_reg('h014, "KI", KIND_RW, 32'h40, 32'h0000_ffff);
    add_reg('h018, "KD", KIND_RW, 32'h400, 32'h0000_ffff);
    add_reg('h01c, "STEP_WINDOW", KIND_RW, (32'd40 << 16) | 32'd40, 32'h00ff_00ff);
    add_reg('h020, "STEP_CTRL", KIND_RW, (32'h400 << 16) | 32'd2048, 32'hffff_ffff);
    add_reg('h024, "SOFTSTART", KIND_RW, 32'h10, 32'h0000_ffff);
    add_reg('h028, "SHARE", KIND_RW, (32'h200 << 16) | (32'd4 << 8) | 32'd4, 32'h0fff_ffff);
    add_reg('h02c, "SHED", KIND_RW, 32'd0, 32'h0fff_0fff);
    add_reg('h030, "BUS", KIND_RW, ((32'd32768 / 256) << 16) | (32'd4 << 8) | 32'd24,
            32'hffff_ffff);
    add_reg('h034, "LOCK", KIND_RW,
            (32'd16 << 24) | (32'd8 << 16) | (32'd32 << 8) | (32'd2 << 4) | 32'd4, 32'hffff_ffff);
    add_reg('h038, "LOCK_BIN", KIND_RW, (32'd8 << 16) | (32'd2 << 8) | 32'd1, 32'h00ff_ffff);
    add_reg('h03c, "CHARGE", KIND_RW, (32'd64 << 16) | 32'd64, 32'h01ff_03ff);
    add_reg('h040, "CHARGE_TIME", KIND_RW, ((32'd65536 / 16) << 16) | 32'd1024, 32'hffff_ffff);
    add_reg('h044, "PROT", KIND_RW, PROT_DEFAULT, 32'hff9f_f3ff);
    add_reg('h048, "PROT_COUNT", KIND_RW, (32'd16 << 8) | 32'd4, 32'h0000_ff0f);
    add_reg('h04c, "SHED_DWELL", KIND_RW, 32'd256, 32'h0000_ffff);
    add_reg('h080, "STATUS", KIND_RO, '0, '0);
    add_reg('h084, "STACK", KIND_RO, '0, '0);
    add_reg('h088, "FRAME_NUM", KIND_RO, '0, '0);
    add_reg('h08c, "SLOTS", KIND_RO, '0, '0);
    add_reg('h090, "FAULT", KIND_W1C, '0, 32'h7f);
    add_reg('h094, "ONTIME", KIND_RO, '0, '0);
    add_reg('h098, "LOCAL_CHARGE0", KIND_RO, '0, '0);
    add_reg('h09c, "LOCAL_CHARGE1", KIND_RO, '0, '0);
    add_reg('h0a0, "LOCAL_CHARGE2", KIND_RO, '0, '0);
    add_reg('h0a4, "LOCAL_CHARGE3", KIND_RO, '0, '0);
    add_reg('h0a8, "EVENTS", KIND_RO, '0, '0);
    add_reg('h0ac, "LOCK_STATUS", KIND_RO, '0, '0);
    add_reg('h0b0, "STACK_EVENTS", KIND_RO, '0, '0);
  endtask

  function automatic int slot_of(input logic [11:0] addr);
    if (addr[1:0] != 2'b00 || addr >= 12'h100) return -1;
    return int'(addr[11:2]);
  endfunction

  function automatic kind_t kind_of(input logic [11:0] addr);
    int s = slot_of(addr);
    return (s < 0) ? KIND_NONE : kind[s];
  endfunction

  function automatic logic [31:0] expected_read(input logic [11:0] addr);
    int s = slot_of(addr);
    case (kind_of(
        addr
    ))
      KIND_ID:  return ID_VALUE;
      KIND_RW:  return model[s];
      KIND_W1C: return {25'd0, fault_bits};
      KIND_RO: begin
        case (addr)
          12'h080: return status_word;
          12'h084: return stack_word;
          12'h088: return frame_num_word;
          12'h08c: return slots_word;
          12'h094: return ontime_word;
          12'h098: return local_charge_word[31:0];
          12'h09c: return local_charge_word[63:32];
          12'h0a0: return local_charge_word[95:64];
          12'h0a4: return local_charge_word[127:96];
          12'h0a8:
          return {8'(event_count[3]), 8'(event_count[2]), 8'(event_count[1]), 8'(event_count[0])};
          12'h0ac: return {8'(loss_count), 2'd0, lock_fallback, lock_locked, 2'd0, lock_trim};
          default: return {8'd0, 8'(event_count[6]), 8'(event_count[5]), 8'(event_count[4])};
        endcase
      end
      default:  return 32'd0;
    endcase
  endfunction

  // Reserved bits are dropped first, and the PERIOD clamp acts on the field.
  // A BUS or LOCK field that breaks its rule keeps the value in the model.
  function automatic logic [31:0] written_value(input int s, input logic [31:0] data);
    logic [31:0] value = data & write_mask[s];
    if (s == 2) begin
      if (value < PERIOD_MIN) value = PERIOD_MIN;
      else if (value > PERIOD_MAX) value = PERIOD_MAX;
    end
    if (s == 12) begin
      if (int'(value[7:0]) < 4 * int'(value[15:8]) + BIT_MARGIN) value[15:0] = model[s][15:0];
      if (value[31:16] == 16'd0) value[31:16] = model[s][31:16];
    end
    if (s == 13 && value[3:0] < LOG2_M_MIN) value[3:0] = model[s][3:0];
    return value;
  endfunction

  task automatic reset_model();
    for (int i = 0; i < SLOTS; i++) model[i] = reset_value[i];
  endtask

  task automatic check_settings(input string where);
    for (int s = 1; s <= 19; s++) begin
      if (settings[s] !== model[s]) begin
        fail($sformatf("%s: %s port %h, expected %h", where, reg_name[s], settings[s], model[s]));
      end
    end
  endtask

  // FAULT CLEAR MONITOR
  logic [6:0] clear_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_expected <= '0;
    end else if (psel && penable && pready && pwrite && paddr == 12'h090) begin
      clear_expected <= pwdata[6:0];
    end else begin
      clear_expected <= '0;
    end
  end

  bit monitor_on = 1'b0;

  always @(negedge clk) begin
    if (monitor_on && regs_fault_clear !== clear_expected) begin
      fail($sformatf("fault clear %h, expected %h", regs_fault_clear, clear_expected));
    end
    if (!rst_n && pready) fail("pready high in reset");
  end

  // APB BUS-FUNCTIONAL MODEL
  bit in_reset_during_transfer;
  int wait_cycles;

  task automatic bus_idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic bus_setup(input bit write, input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    in_reset_during_transfer = !rst_n;
  endtask

  task automatic bus_access();
    @(negedge clk);
    penable = 1'b1;
    in_reset_during_transfer |= !rst_n;
  endtask

  // Waits for pready, samples the response and returns just after the completing edge.
  task automatic bus_complete(output logic [31:0] data, output bit err);
    wait_cycles = 0;
    #1;
    while (!pready) begin
      in_reset_during_transfer |= !rst_n;
      @(negedge clk);
      #1;
      wait_cycles++;
      if (wait_cycles > 1000) begin
        fail("transfer timed out");
        break;
      end
    end
    if (wait_cycles != 0 && !in_reset_during_transfer)
      fail($sformatf("wait state outside reset, %0d cycles, addr %h", wait_cycles, paddr));
    data = prdata;
    err  = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    transfers++;
  endtask

  // Runs one transfer and checks it against the reference.
  task automatic transfer_checked(input bit write, input logic [11:0] addr,
                                  input logic [31:0] data);
    logic [31:0] read_data;
    logic [31:0] expected;
    bit err;
    bit expected_err;
    kind_t k = kind_of(addr);
    bus_setup(write, addr, data);
    bus_access();
    #1;
    expected = expected_read(addr);
    expected_err = (k == KIND_NONE) || (write && (k == KIND_ID || k == KIND_RO));
    bus_complete(read_data, err);
    if (err !== expected_err) begin
      fail($sformatf(
           "%s %s %h: pslverr %b, expected %b",
           write ? "write" : "read",
           reg_name[slot_of(
               addr
           )<0?63 : slot_of(
               addr
           )],
           addr,
           err,
           expected_err
           ));
    end
    error_responses += err;
    if (!write && !expected_err && read_data !== expected) begin
      fail($sformatf("read %s: %h, expected %h", reg_name[slot_of(addr)], read_data, expected));
    end
    if (!write && expected_err && read_data !== 32'd0)
      fail($sformatf("error read %h returned data", addr));
    if (write && k == KIND_RW) model[slot_of(addr)] = written_value(slot_of(addr), data);
    @(negedge clk);
    check_settings($sformatf("after %s %h", write ? "write" : "read", addr));
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    transfer_checked(1'b1, addr, data);
  endtask

  task automatic read_reg(input logic [11:0] addr);
    transfer_checked(1'b0, addr, 32'd0);
  endtask

  task automatic randomize_status();
    status_word = $urandom();
    stack_word = $urandom();
    frame_num_word = $urandom();
    slots_word = $urandom();
    fault_bits = 7'($urandom());
    ontime_word = $urandom();
    local_charge_word = {$urandom(), $urandom(), $urandom(), $urandom()};
    lock_trim = 18'($urandom());
    lock_locked = 1'($urandom());
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (cycles) @(negedge clk);
    check_settings("in reset");
    rst_n = 1'b1;
  endtask

  function automatic logic [11:0] random_address();
    int pick = $urandom_range(0, 9);
    if (pick < 7) begin
      int s;
      do s = $urandom_range(0, SLOTS - 1); while (kind[s] == KIND_NONE);
      return 12'(s * 4);
    end
    return 12'($urandom());
  endfunction

  // DIRECTED CASES
  task automatic test_reset_values();
    for (int s = 0; s < SLOTS; s++) begin
      if (kind[s] != KIND_NONE) read_reg(12'(s * 4));
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (kind[s] == KIND_RW && model[s] !== reset_value[s])
        fail($sformatf("%s reset model", reg_name[s]));
    end
  endtask

  task automatic test_read_write();
    for (int s = 0; s < SLOTS; s++) begin
      if (kind[s] == KIND_RW) begin
        write_reg(12'(s * 4), 32'hffff_ffff);
        read_reg(12'(s * 4));
        write_reg(12'(s * 4), 32'h0000_0000);
        read_reg(12'(s * 4));
        write_reg(12'(s * 4), $urandom());
        read_reg(12'(s * 4));
      end
    end
    write_reg(12'h008, 32'd100000);
    read_reg(12'h008);
    if (settings[2] !== 32'd100000) fail("PERIOD in range not kept");
    write_reg(12'h008, 32'd72532);
    if (settings[2] !== PERIOD_MIN) fail("PERIOD below range not clamped");
    write_reg(12'h008, 32'h0003_ffff);
    if (settings[2] !== PERIOD_MAX) fail("PERIOD above range not clamped");
    write_reg(12'h008, 32'hfffd_ecbf);
    if (settings[2] !== 32'h0001_ecbf) fail("PERIOD reserved bits moved the field to a limit");
    write_reg(12'h008, 32'hfffc_0000);
    if (settings[2] !== PERIOD_MIN) fail("PERIOD zero field with reserved bits not clamped");
  endtask

  // BUS and LOCK writes that break a rule, checked at the setting pins
  task automatic test_refused_fields();
    write_reg(12'h030, 32'h0080_0418);
    write_reg(12'h030, 32'h0000_0518);
    if (settings[12] !== 32'h0080_0418)
      fail("BUS interval 0 and 24 cycles on a 5-cycle line taken");
    write_reg(12'h030, 32'h0040_0517);
    if (settings[12] !== 32'h0040_0418) fail("BUS bit time 23 below 4 x 5 + 8 taken");
    write_reg(12'h030, 32'h0040_051c);
    if (settings[12] !== 32'h0040_051c) fail("BUS bit time 28 at 4 x 5 + 8 not kept");
    write_reg(12'h030, 32'h0001_0210);
    if (settings[12] !== 32'h0001_0210)
      fail("BUS 16 cycles on a 2-cycle line and interval 1 not kept");
    write_reg(12'h030, 32'h0000_ffff);
    if (settings[12] !== 32'h0001_0210) fail("BUS line delay of 255 cycles taken");
    write_reg(12'h030, 32'h0080_0418);
    write_reg(12'h034, 32'h1008_2024);
    write_reg(12'h034, 32'h1008_2020);
    if (settings[13] !== 32'h1008_2024) fail("LOCK M = 1 taken");
    write_reg(12'h034, 32'h0000_0031);
    if (settings[13] !== 32'h0000_0034) fail("LOCK M = 2 taken or the other fields refused");
    write_reg(12'h034, 32'h1008_2022);
    if (settings[13] !== 32'h1008_2022) fail("LOCK M = 4 not kept");
    write_reg(12'h034, 32'h1008_202f);
    if (settings[13] !== 32'h1008_202f) fail("LOCK M = 32768 not kept");
    write_reg(12'h034, 32'h1008_2024);
  endtask

  task automatic test_errors();
    logic [11:0] unmapped[] = '{
        12'h050,
        12'h07c,
        12'h0b4,
        12'h0fc,
        12'h100,
        12'hffc,
        12'h006,
        12'h091
    };
    for (int s = 0; s < SLOTS; s++) begin
      if (kind[s] == KIND_RO || kind[s] == KIND_ID) begin
        write_reg(12'(s * 4), $urandom());
        read_reg(12'(s * 4));
      end
    end
    foreach (unmapped[i]) begin
      write_reg(unmapped[i], $urandom());
      read_reg(unmapped[i]);
    end
  endtask

  task automatic test_fault_clear();
    fault_bits = 7'h7f;
    read_reg(12'h090);
    write_reg(12'h090, 32'hffff_ff15);
    // clear pulse is checked by the monitor; the bits read back what protection reports
    fault_bits = 7'h6a;
    read_reg(12'h090);
    write_reg(12'h090, 32'h0000_0000);
    bus_setup(1'b1, 12'h090, 32'h7f);
    bus_access();
    fault_bits = 7'h7f;  // protection sets every bit in the cycle of the write
    begin
      logic [31:0] d;
      bit e;
      bus_complete(d, e);
    end
    read_reg(12'h090);
  endtask

  task automatic test_status();
    repeat (20) begin
      randomize_status();
      for (int s = 32; s < 45; s++) read_reg(12'(s * 4));
    end
  endtask

  // Counters count while they are read, then saturate, and reset clears them.
  task automatic test_counters();
    logic [31:0] d;
    bit e;
    randomize_status();
    pulse_rate = 6;
    repeat (60) begin
      read_reg(12'h0a8);
      read_reg(12'h0ac);
      read_reg(12'h0b0);
    end
    pulse_rate = 1;
    repeat (600) @(negedge clk);
    pulse_rate = 0;
    repeat (2) @(negedge clk);
    read_reg(12'h0a8);
    read_reg(12'h0b0);
    read_reg(12'h0ac);
    bus_setup(1'b0, 12'h0a8, 32'd0);
    bus_access();
    bus_complete(d, e);
    if (d !== 32'hffff_ffff) fail($sformatf("EVENTS not saturated: %h", d));
    bus_setup(1'b0, 12'h0b0, 32'd0);
    bus_access();
    bus_complete(d, e);
    if (d !== 32'h00ff_ffff) fail($sformatf("STACK_EVENTS not saturated: %h", d));
    bus_setup(1'b0, 12'h0ac, 32'd0);
    bus_access();
    bus_complete(d, e);
    if (d[31:24] !== 8'hff) fail($sformatf("SYNC loss count not saturated: %h", d));
    apply_reset(2);
    lock_fallback = 1'b0;
    for (int s = 42; s < 45; s++) read_reg(12'(s * 4));
  endtask

  // Starts a transfer, resets the block at the given phase, and lets the master finish it.
  task automatic test_reset_mid_transfer(input bit write, input int phase);
    logic [31:0] d;
    bit e;
    logic [31:0] value = $urandom();
    bus_setup(write, 12'h010, value);
    if (phase == 0) begin
      rst_n = 1'b0;
      reset_model();
      bus_access();
    end else begin
      bus_access();
      #1;
      rst_n = 1'b0;
      reset_model();
    end
    in_reset_during_transfer = 1'b1;
    repeat (3) @(negedge clk);
    #1;
    if (pready) fail("pready in reset mid-transfer");
    check_settings("reset mid-transfer");
    rst_n = 1'b1;
    bus_complete(d, e);
    if (e) fail("error on transfer finished after reset");
    if (write) model[4] = value & 32'hffff;
    else if (d !== 32'h800) fail($sformatf("read after reset %h", d));
    @(negedge clk);
    check_settings("after reset mid-transfer");
  endtask

  // A master that gives up while the block is in reset leaves no trace.
  task automatic test_abandon_in_reset();
    bus_setup(1'b1, 12'h004, 32'h0);
    bus_access();
    rst_n = 1'b0;
    reset_model();
    repeat (4) begin
      @(negedge clk);
      if (pready) fail("pready in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_settings("after abandoned transfer");
  endtask

  // First cycle after reset: the setup phase is driven in the cycle that reset ends.
  task automatic test_first_cycle_after_reset();
    logic [31:0] d;
    bit e;
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h014;
    pwdata = 32'h1234_5678;
    in_reset_during_transfer = 1'b0;
    bus_access();
    bus_complete(d, e);
    if (e) fail("error on first write after reset");
    model[5] = 32'h5678;
    @(negedge clk);
    check_settings("first write after reset");
    read_reg(12'h014);
  endtask

  task automatic test_random(input int count);
    for (int i = 0; i < count; i++) begin
      int pick = $urandom_range(0, 99);
      if (pick < 2) begin
        apply_reset($urandom_range(1, 4));
      end else if (pick < 4) begin
        test_reset_mid_transfer(1'($urandom()), $urandom_range(0, 1));
      end else begin
        if (pick < 15) randomize_status();
        transfer_checked(1'($urandom()), random_address(), $urandom());
        if ($urandom_range(0, 3) == 0) bus_idle($urandom_range(1, 3));
      end
    end
  endtask

  // MAIN
  initial begin
    int seed;
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    build_map();
    reset_model();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    status_word = '0;
    stack_word = '0;
    frame_num_word = '0;
    slots_word = '0;
    fault_bits = '0;
    ontime_word = '0;
    local_charge_word = '0;
    lock_trim = '0;
    lock_locked = 1'b0;
    lock_fallback = 1'b0;
    @(negedge clk);
    monitor_on = 1'b1;
    test_abandon_in_reset();
    test_reset_values();
    test_read_write();
    test_refused_fields();
    test_errors();
    test_fault_clear();
    test_status();
    test_counters();
    test_reset_mid_transfer(1'b1, 1);
    test_reset_mid_transfer(1'b0, 1);
    test_reset_mid_transfer(1'b1, 0);
    test_first_cycle_after_reset();
    apply_reset(2);
    test_reset_values();
    pulse_rate = 16;
    test_random(3000);
    repeat (4) @(negedge clk);
    $display("transfers %0d, error responses %0d", transfers, error_responses);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (20_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog at 20,000,000 cycles");
    $finish;
  end

endmodule
