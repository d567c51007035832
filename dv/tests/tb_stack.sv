`timescale 1ns / 1ps

module tb_stack #(
    parameter int DIES           = 2,
    parameter int PHASES_PER_DIE = 4,
    parameter int DITHER_BITS    = 4,
    parameter int MAX_DIES       = 8
);
  import kvr_frame_pkg::*;
  import kvr_stack_tlm::*;
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"
  `include "kvr_regmap.vh"

  localparam int P = PHASES_PER_DIE;
  localparam int PHASES = DIES * P;
  localparam real CLK_NS = 2.353;

  // PLANT AND ADC
  localparam real VREF = 0.7;
  localparam real ADC_LSB = 4.0e-3;
  localparam real AMPS_PER_PHASE = 10.0;
  localparam real STEP_AMPS_PER_PHASE = 20.0;
  localparam real L_SPREAD = 0.2;  // inductances within 20% of 150 nH

  // REGISTER SETTINGS
  // The loop gains of the single-die test are divided by the phase count,
  // since every die drives the same error with its own phases.
  localparam int KP_ONE_PHASE = 'h2000;
  localparam int KI_ONE_PHASE = 'h10;
  localparam int KD_ONE_PHASE = 'h400;
  localparam int SOFTSTART_STEP = 'h20;
  localparam int CHARGE_ONTIME = 64;
  localparam int CHARGE_THRESHOLD = 150;  // 0.1 V
  localparam int CHARGE_THRESHOLD_EQUAL = 255;  // every sample passes
  localparam int CHARGE_SETTLE = 256;
  localparam int CHARGE_TIMEOUT = 1024;  // 16,384 cycles

  // LIMITS
  localparam int SLOT_LIMIT = 3;  // counts
  localparam int STEP_LIMIT = 24;  // cycles
  localparam int PPM_LIMIT = 200;
  localparam real PERIOD_COUNTS = 531.25;
  localparam longint PERIOD_FIXED = 'h21340;
  localparam int FRAME_CYCLES = 532;
  int                   REPORT_LIMIT = 10;

  // SCENARIO SETTINGS, fixed before the clocks start
  string                scenario = "startup";
  int                   seed = 1;
  int                   periods = 200;
  real                  ppm                                                                [  DIES];
  real                  clock_ns                                                           [  DIES];
  real                  clock_phase_ns                                                     [  DIES];
  real                  release_delay_ns                                                   [  DIES];
  real                  adc_offset_v                                                       [  DIES];
  bit                   rin_stuck_high                                                     [  DIES];
  bit                   rin_stuck_low                                                      [  DIES];
  bit    [         3:0] phase_open                                                         [  DIES];
  bit                   twins = 1'b0;
  bit                   setup_done = 1'b0;
  bit                   stages_armed = 1'b0;  // the pins are known a few cycles into reset
  int                   charge_threshold = CHARGE_THRESHOLD;
  int                   forced_starter = -1;
  real                  walk_load_ohm = 0.025;
  int                   line_delay = -1;  // BUS.LINE_DELAY left at reset unless set
  int                   step_window = 10;  // error LSB
  int                   release_window = 10;

  // SHARED WIRES AND LINES
  logic  [    DIES-1:0] die_rst_n;
  wire   [    DIES-1:0] die_data_pull;
  wire   [    DIES-1:0] die_sync_pull;
  wire   [    DIES-1:0] die_alert_pull;
  wire   [    DIES-1:0] die_rout;
  wire   [2*PHASES-1:0] die_pwm;
  wire   [2*PHASES-1:0] plant_bridge;
  wire                  data_line;
  wire                  sync_line;
  wire                  alert_line;
  real                  phase_current                                                      [PHASES];
  real                  vout;

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(10.0)
  ) u_data_line (
      .pull(die_data_pull),
      .line(data_line)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(10.0)
  ) u_sync_line (
      .pull(die_sync_pull),
      .line(sync_line)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(10.0)
  ) u_alert_line (
      .pull(die_alert_pull),
      .line(alert_line)
  );

  kvr_plant #(
      .PHASES (PHASES),
      .VIN    (12.0),
      .STEP_NS(CLK_NS)
  ) u_plant (
      .bridge (plant_bridge),
      .current(phase_current),
      .vout   (vout)
  );

  // APB REQUESTS
  // Each die's BFM is served by a process in its own block, because a
  // generate block cannot be indexed by a variable.
  int apb_req[DIES];
  int apb_ack[DIES];
  bit apb_busy[DIES];
  bit apb_write[DIES];
  logic [11:0] apb_addr[DIES];
  logic [31:0] apb_wdata[DIES];
  logic [31:0] apb_rdata[DIES];
  logic apb_err[DIES];

  // MONITOR STATE
  int die_state[DIES];
  int die_index[DIES];  // -1 without a valid index
  bit die_leader[DIES];
  bit die_regulating[DIES];
  bit [3:0] die_live[DIES];
  bit [3:0] die_active[DIES];
  int die_dies[DIES];
  int die_phases[DIES];
  bit die_perm_valid[DIES];
  int die_slot[DIES][4];
  real detect_ns[DIES];
  real first_high_ns[PHASES];
  int pwm_checker_errors[DIES];
  int frame_checker_errors[DIES];
  int apb_bfm_errors[DIES];
  int data_faults[DIES];
  bit step_armed = 1'b0;
  real step_first_ns = -1.0;
  int step_first_die = -1;
  logic [2*PHASES-1:0] step_pins;  // pins at the first detection

  // DIES
  for (genvar d = 0; d < DIES; d++) begin : g_die
    logic                  clk = 1'b0;
    longint                cycle = 0;
    wire        [    11:0] paddr;
    wire                   psel;
    wire                   penable;
    wire                   pwrite;
    wire        [    31:0] pwdata;
    wire        [    31:0] prdata;
    wire                   pready;
    wire                   pslverr;
    wire        [ 2*P-1:0] pwm;
    wire        [10*P-1:0] isense;
    wire        [   P-1:0] isense_valid;
    wire signed [     8:0] verr;
    wire                   verr_valid;
    wire                   data_pull;
    wire                   sync_pull;
    wire                   alert_pull;
    wire                   rout;
    wire                   rin;

    assign rin = rin_stuck_high[d] ? 1'b1 : rin_stuck_low[d] ? 1'b0 : die_rout[(d+DIES-1)%DIES];
    assign die_data_pull[d] = data_pull;
    assign die_sync_pull[d] = sync_pull;
    assign die_alert_pull[d] = alert_pull;
    assign die_rout[d] = rout;
    assign die_pwm[2*P*d+:2*P] = pwm;

    // CLOCK
    // Edges are placed on an absolute grid, so the rounding of each delay
    // to the time precision does not build up into a frequency error.
    initial begin
      real half, start;
      longint edges;
      wait (setup_done);
      half = clock_ns[d] / 2.0;
      #(clock_phase_ns[d]);
      start = $realtime;
      edges = 0;
      forever begin
        edges++;
        #(start + edges * half - $realtime);
        clk = ~clk;
        if (clk) cycle++;
      end
    end

    kvr_top #(
        .PHASES_PER_DIE(P),
        .MAX_DIES(MAX_DIES),
        .DITHER_BITS(DITHER_BITS)
    ) u_dut (
        .clk(clk),
        .rst_n(die_rst_n[d]),
        .paddr(paddr),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .pwdata(pwdata),
        .prdata(prdata),
        .pready(pready),
        .pslverr(pslverr),
        .pwm_o(pwm),
        .isense_i(isense),
        .isense_valid_i(isense_valid),
        .verr_i(verr),
        .verr_valid_i(verr_valid),
        .data_i(data_line),
        .data_pull_o(data_pull),
        .sync_i(sync_line),
        .sync_pull_o(sync_pull),
        .alert_i(alert_line),
        .alert_pull_o(alert_pull),
        .rin_i(rin),
        .rout_o(rout)
    );

    // STAGES
    // An open phase has its stage cut from the inductor but still reports
    // currents, so it is live at the token and absent at charging.
    for (genvar p = 0; p < P; p++) begin : g_stage
      wire [1:0] bridge;

      kvr_stage_model #(
          .INDEX(d * P + p)
      ) u_stage (
          .clk(clk),
          .pwm(pwm[2*p+:2]),
          .current(phase_current[d*P+p]),
          .absent(1'b0),
          .armed(stages_armed),
          .bridge(bridge),
          .isense(isense[10*p+:10]),
          .isense_valid(isense_valid[p])
      );

      assign plant_bridge[2*(d*P+p)+:2] = phase_open[d][p] ? 2'b00 : bridge;

      initial begin
        wait (setup_done);
        if (twins) u_stage.sense_phase = 8 * p + 3;
      end
    end

    kvr_adc_model #(
        .VREF (VREF),
        .LSB_V(ADC_LSB)
    ) u_adc (
        .clk(clk),
        .vout(vout),
        .verr(verr),
        .verr_valid(verr_valid)
    );

    initial begin
      wait (setup_done);
      u_adc.offset_v = adc_offset_v[d];
      if (twins) u_adc.phase = 5;
    end

    kvr_apb_bfm u_apb (
        .clk(clk),
        .paddr(paddr),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .pwdata(pwdata),
        .prdata(prdata),
        .pready(pready),
        .pslverr(pslverr)
    );

    initial begin
      logic [31:0] data;
      logic slverr;
      forever begin
        wait (apb_req[d] != apb_ack[d]);
        data = '0;
        if (apb_write[d]) u_apb.write(apb_addr[d], apb_wdata[d], slverr);
        else u_apb.read(apb_addr[d], data, slverr);
        apb_rdata[d] = data;
        apb_err[d]   = slverr;
        apb_ack[d]   = apb_req[d];
      end
    end

    // PIN MONITORS
    logic [2*P-1:0] pwm_last = '0;

    always @(pwm) begin
      for (int p = 0; p < P; p++)
      if (pwm[2*p+:2] === KVR_PWM_HIGH && pwm_last[2*p+:2] !== KVR_PWM_HIGH) begin
        note_turn_on(d, p, $realtime);
        if (step_armed && step_first_ns >= 0.0 && first_high_ns[d*P+p] < 0.0)
          first_high_ns[d*P+p] = $realtime;
      end
      pwm_last = pwm;
    end

    always @(posedge sync_pull) note_sync(d, $realtime);

    // Several senders make DATA faults that the link is specified to flag
    // and retry, so DATA faults seen by the frame checker are counted and
    // reported here. Ring faults and long pulls stay errors.
    initial u_dut.u_frame_checker.line_errors_expected = 1'b1;

    always @(posedge clk) begin
      pwm_checker_errors[d] = u_dut.u_pwm_checker.errors;
      frame_checker_errors[d] = u_dut.u_frame_checker.errors;
      data_faults[d] = {
        u_dut.u_frame_checker.u_data.code_violations[7:0],
        u_dut.u_frame_checker.u_data.crc_errors[7:0],
        u_dut.u_frame_checker.u_data.timing_errors[7:0],
        u_dut.u_frame_checker.u_data.window_errors[7:0]
      };
      apb_bfm_errors[d] = u_apb.errors;
    end

    // LOAD-STEP AND RELEASE DETECTION, two samples beyond a window as the die sees them
    int beyond = 0;
    int below = 0;
    bit skipping = 1'b0;

    always @(posedge clk) begin
      if (verr_valid === 1'b1 && die_rst_n[d]) begin
        below = (verr < -release_window) ? below + 1 : 0;
        if (below >= 2 && !skipping) begin
          skipping = 1'b1;
          skip_starts.push_back($realtime);
        end else if (below == 0 && skipping) begin
          skipping = 1'b0;
          skip_ends.push_back($realtime);
        end
      end
    end

    always @(posedge clk) begin
      if (verr_valid === 1'b1 && die_rst_n[d]) begin
        beyond = (verr > step_window) ? beyond + 1 : 0;
        if (beyond >= 2 && step_armed && detect_ns[d] < 0.0) begin
          detect_ns[d] = $realtime;
          if (step_first_ns < 0.0) begin
            step_first_ns = $realtime;
            step_first_die = d;
            step_pins = die_pwm;
          end
        end
      end
    end
  end

  // FRAMES ON DATA, timed by the first die's clock
  frame_t data_frames[$];

  kvr_frame_decoder #(
      .RING(1'b0),
      .NAME("DATA")
  ) u_data_decoder (
      .clk(g_die[0].clk),
      .enable(1'b1),
      .line(data_line),
      .bit_cycles(KVR_BIT_CYCLES_DEFAULT)
  );

  initial begin
    forever begin
      @(u_data_decoder.frame_done);
      data_frames.push_back(u_data_decoder.last);
    end
  end

  // RESULTS
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string name, input string detail = "");
    checks++;
    if (ok) begin
      $display("CHECK PASS %s %s", name, detail);
    end else begin
      errors++;
      $display("CHECK FAIL %s %s (at %0.1f us)", name, detail, $realtime / 1000.0);
    end
  endtask

  task automatic measure(input string name, input real value, input real limit);
    $display("MEASURE %s %0.3f %0.3f", name, value, limit);
    check(value <= limit, {"target_", name}, $sformatf("%0.3f <= %0.3f", value, limit));
  endtask

  task automatic report(input string name, input real value);
    $display("MEASURE %s %0.3f -", name, value);
  endtask

  // HELPERS
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge g_die[0].clk);
  endtask

  task automatic apb(input int d, input bit write, input logic [11:0] addr,
                     input logic [31:0] wdata, output logic [31:0] rdata);
    while (apb_busy[d]) #(1);
    apb_busy[d]  = 1'b1;
    apb_write[d] = write;
    apb_addr[d]  = addr;
    apb_wdata[d] = wdata;
    apb_req[d]++;
    // Polled, because a wait on an element picked by a variable index was
    // seen to miss its wake-up in one simulator.
    while (apb_ack[d] != apb_req[d]) #(1);
    rdata = apb_rdata[d];
    if (apb_err[d] !== 1'b0)
      check(1'b0, "apb_transfer", $sformatf("die %0d PSLVERR at 0x%03h", d, addr));
    apb_busy[d] = 1'b0;
  endtask

  task automatic write_reg(input int d, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] back;
    apb(d, 1'b1, addr, data, back);
    apb(d, 1'b0, addr, 32'h0, back);
    if (back !== data)
      check(1'b0, "register_readback", $sformatf(
            "die %0d 0x%03h wrote 0x%08h read 0x%08h", d, addr, data, back));
  endtask

  task automatic read_reg(input int d, input logic [11:0] addr, output logic [31:0] data);
    apb(d, 1'b0, addr, 32'h0, data);
  endtask

  // SETUP
  function automatic real draw_ppm();
    return real'($urandom_range(2 * PPM_LIMIT)) - PPM_LIMIT;
  endfunction

  task automatic setup();
    int ppm_step, stuck_at, open_die, open_phase;
    string stuck;
    bit distinct;
    for (int d = 0; d < DIES; d++) begin
      ppm[d] = 0.0;
      clock_phase_ns[d] = $urandom_range(2352) / 1000.0;
      release_delay_ns[d] = 0.0;
      adc_offset_v[d] = 0.0;
      rin_stuck_high[d] = 1'b0;
      rin_stuck_low[d] = 1'b0;
      phase_open[d] = '0;
      die_index[d] = -1;
      die_state[d] = -1;
      detect_ns[d] = -1.0;
      for (int p = 0; p < 4; p++) die_slot[d][p] = -1;
    end

    // clock offsets, distinct unless the dies are twins
    if ($value$plusargs("ppm_step=%d", ppm_step)) begin
      for (int d = 0; d < DIES; d++)
      ppm[d] = (DIES == 1) ? 0.0 : -ppm_step / 2.0 + ppm_step * d / real'(DIES - 1);
    end else begin
      do begin
        distinct = 1'b1;
        for (int d = 0; d < DIES; d++) ppm[d] = draw_ppm();
        for (int a = 0; a < DIES; a++)
        for (int b = a + 1; b < DIES; b++) if (ppm[a] == ppm[b]) distinct = 1'b0;
      end while (!distinct);
    end
    if (scenario == "twins") begin
      twins = 1'b1;
      for (int d = 0; d < DIES; d++) begin
        ppm[d] = 0.0;
        clock_phase_ns[d] = 0.0;
      end
    end

    // ADC offsets of up to 1 LSB
    if ($test$plusargs("adc_offsets"))
      for (int d = 0; d < DIES; d++)
        adc_offset_v[d] = (real'($urandom_range(2000)) / 1000.0 - 1.0) * ADC_LSB;

    // stuck ring input, counted in ring order from a starter that is
    // released early so that it wins contention
    if (scenario == "stuck_rin") begin
      stuck = "high";
      stuck_at = 0;
      void'($value$plusargs("stuck=%s", stuck));
      void'($value$plusargs("stuck_at=%d", stuck_at));
      forced_starter = $urandom_range(DIES - 1);
      for (int d = 0; d < DIES; d++) if (d != forced_starter) release_delay_ns[d] = 8000.0;
      if (stuck == "low") rin_stuck_low[(forced_starter+stuck_at)%DIES] = 1'b1;
      else rin_stuck_high[(forced_starter+stuck_at)%DIES] = 1'b1;
      $display("tb_stack: starter die %0d, RIN of die %0d stuck %s", forced_starter,
               (forced_starter + stuck_at) % DIES, stuck);
    end

    if (scenario == "absent_phase") begin
      open_die = $urandom_range(DIES - 1);
      open_phase = $urandom_range(P - 1);
      phase_open[open_die][open_phase] = 1'b1;
      $display("tb_stack: phase %0d of die %0d absent at charging", open_phase, open_die);
    end
    if (scenario == "equal_charge") charge_threshold = CHARGE_THRESHOLD_EQUAL;

    for (int d = 0; d < DIES; d++) begin
      clock_ns[d] = CLK_NS / (1.0 + ppm[d] * 1.0e-6);
      $display("tb_stack: die %0d clock %0.0f ppm, phase %0.3f ns, release +%0.0f ns", d, ppm[d],
               clock_phase_ns[d], release_delay_ns[d]);
    end

    // inductances within 20% of nominal, except for equal charge times
    for (int g = 0; g < PHASES; g++)
      if (scenario != "equal_charge" && scenario != "twins")
        u_plant.set_inductance(g, 150.0e-9 * (1.0 + L_SPREAD * (real'($urandom_range(2000
                               )) / 1000.0 - 1.0)));
  endtask

  // CONFIGURATION OF ONE DIE
  task automatic configure(input int d);
    int gain_div;
    gain_div = PHASES;
    write_reg(d, KVR_REG_KP, KP_ONE_PHASE / gain_div);
    write_reg(d, KVR_REG_KI, (KI_ONE_PHASE / gain_div > 0) ? KI_ONE_PHASE / gain_div : 1);
    write_reg(d, KVR_REG_KD, KD_ONE_PHASE / gain_div);
    write_reg(d, KVR_REG_STEP_WINDOW, (release_window << 16) | step_window);
    write_reg(d, KVR_REG_SOFTSTART, SOFTSTART_STEP);
    write_reg(d, KVR_REG_CHARGE, (charge_threshold << 16) | CHARGE_ONTIME);
    write_reg(d, KVR_REG_CHARGE_TIME, (CHARGE_TIMEOUT << 16) | CHARGE_SETTLE);

    // Only while the die is disabled, as the bus settings require
    if (line_delay >= 0) begin
      write_reg(d, KVR_REG_CTRL, 32'h0000_00f0);
      write_reg(d, KVR_REG_BUS, (32'h0080 << 16) | (line_delay << 8) | 32'h18);
      write_reg(d, KVR_REG_CTRL, 32'h0000_00f1);
    end
  endtask

  task automatic configure_all();
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        configure(dd);
      join_none
    end
    wait fork;
  endtask

  // REGISTER MONITOR
  // Reads every die's status and updates the state the pin checks use.
  // The dies in RUN must agree on D and N, and the active phases of the
  // dies in RUN must hold distinct slots below N, all N of them once
  // every die with an index runs.
  bit poll_enable = 1'b0;
  bit stack_complete;
  bit stack_transient = 1'b0;  // a die has left, and the commit that drops it may not have come
  int agree_errors = 0;
  int perm_errors = 0;
  int polls = 0;

  task automatic poll_die(input int d);
    logic [31:0] status, stack, slots;
    if (die_rst_n[d] !== 1'b1) begin
      die_state[d]  = -1;
      die_index[d]  = -1;
      die_leader[d] = 1'b0;
      die_active[d] = '0;
      return;
    end
    read_reg(d, KVR_REG_STATUS, status);
    read_reg(d, KVR_REG_STACK, stack);
    read_reg(d, KVR_REG_SLOTS, slots);
    die_state[d] = status[2:0];
    die_index[d] = status[7] ? int'(status[6:4]) : -1;
    die_leader[d] = status[8];
    die_regulating[d] = status[11];
    die_live[d] = status[19:16];
    die_active[d] = status[23:20];
    die_dies[d] = stack[3:0];
    die_phases[d] = stack[9:4];
    die_perm_valid[d] = stack[15];
    for (int p = 0; p < 4; p++) die_slot[d][p] = (p < P) ? int'(slots[8*p+:5]) : -1;
  endtask

  function automatic string die_line(input int d);
    return $sformatf(
        "die %0d state %0d index %0d leader %0d D %0d N %0d valid %0d live %b active %b slots %0d %0d %0d %0d",
        d,
        die_state[d],
        die_index[d],
        die_leader[d],
        die_dies[d],
        die_phases[d],
        die_perm_valid[d],
        die_live[d],
        die_active[d],
        die_slot[d][0],
        die_slot[d][1],
        die_slot[d][2],
        die_slot[d][3]
    );
  endfunction

  task automatic check_agreement(input bit require_complete);
    int n, dcount, first, used[32], active_count, leaders;
    bit bad_agree, bad_perm;
    string detail;
    first = -1;
    bad_agree = 1'b0;
    bad_perm = 1'b0;
    leaders = 0;
    active_count = 0;
    stack_complete = 1'b1;
    foreach (used[s]) used[s] = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] == KVR_ST_RUN) begin
        if (die_leader[d]) leaders++;
        if (first < 0) begin
          first = d;
          n = die_phases[d];
          dcount = die_dies[d];
        end else if (die_phases[d] != n || die_dies[d] != dcount) bad_agree = 1'b1;
        if (!die_perm_valid[d]) bad_perm = 1'b1;
        for (int p = 0; p < P; p++)
        if (die_active[d][p]) begin
          active_count++;
          if (die_slot[d][p] >= die_phases[d]) bad_perm = 1'b1;
          else used[die_slot[d][p]]++;
        end
      end else if (die_index[d] >= 0 || die_state[d] < 0) begin
        stack_complete = 1'b0;
      end
    end
    if (first < 0) return;
    for (int s = 0; s < 32; s++) if (used[s] > 1) bad_perm = 1'b1;
    if ((stack_complete && !stack_transient) || require_complete) begin
      if (active_count != n) bad_perm = 1'b1;
      for (int s = 0; s < n; s++) if (used[s] != 1) bad_perm = 1'b1;
      if (leaders != 1) bad_agree = 1'b1;
    end
    if (bad_agree) begin
      agree_errors++;
      if (agree_errors <= REPORT_LIMIT) begin
        $display("monitor: dies in RUN disagree on D or N, or %0d leaders", leaders);
        for (int d = 0; d < DIES; d++) $display("  %s", die_line(d));
      end
    end
    if (bad_perm) begin
      perm_errors++;
      if (perm_errors <= REPORT_LIMIT) begin
        $display("monitor: active slots are not a bijection on 0..%0d", n - 1);
        for (int d = 0; d < DIES; d++) $display("  %s", die_line(d));
      end
    end
  endtask

  task automatic poll_all();
    for (int d = 0; d < DIES; d++) poll_die(d);
    update_leader();
  endtask

  initial begin
    wait (setup_done);
    forever begin
      wait (poll_enable);
      poll_all();
      check_agreement(1'b0);
      polls++;
      wait_cycles(8 * FRAME_CYCLES);
    end
  end

  // PIN MONITOR
  // Every turn-on of a die in RUN must fall within SLOT_LIMIT counts of
  // its slot, which is the leader's SYNC pull plus s x T/N in the leader's
  // clock. Turn-ons are binned to the nearest slot of the leader's frame,
  // and no slot may hold two. With the fill check on, every slot of every
  // frame holds one.
  typedef struct {
    int  die;
    int  phase;
    real at;
  } turn_on_t;

  turn_on_t turn_ons[$];
  real leader_rises[$];
  longint leader_frames = 0;
  int leader_die = -1;
  bit pin_check = 1'b0;
  bit alert_low = 1'b0;
  int alert_pulls = 0;
  int forced_turn_ons = 0;
  bit trace_pins = 1'b0;
  bit fill_check = 1'b0;
  longint fill_from_frame = -1;
  int frame_fill[longint];
  int pin_checked = 0;
  int leader_checked = 0;
  int leader_offset_errors = 0;
  int slot_errors = 0;
  int double_errors = 0;
  int noslot_errors = 0;
  int empty_errors = 0;
  real worst_slot_error = 0.0;
  longint first_slot_error_frame = -1;

  function automatic void update_leader();
    int found;
    found = -1;
    for (int d = 0; d < DIES; d++)
    if (die_state[d] == KVR_ST_RUN && die_leader[d] && found < 0) found = d;
    if (found != leader_die) begin
      leader_die = found;
      leader_rises.delete();
      turn_ons.delete();
      frame_fill.delete();
      fill_from_frame = -1;
    end
  endfunction

  function automatic void note_turn_on(input int d, input int p, input real at);
    turn_on_t item;
    if (trace_pins) $display("trace turn-on die %0d phase %0d at %0.3f", d, p, at);
    if (!pin_check || leader_die < 0) return;
    item.die = d;
    item.phase = p;
    item.at = at;
    turn_ons.push_back(item);
  endfunction

  function automatic void note_sync(input int d, input real at);
    if (trace_pins) $display("trace sync die %0d at %0.3f", d, at);
    if (d != leader_die) return;
    leader_rises.push_back(at);
    leader_frames++;
    if (leader_rises.size() > 4) void'(leader_rises.pop_front());
    if (pin_check) check_turn_ons();
    else turn_ons.delete();
  endfunction

  function automatic void check_turn_ons();
    real tick, now, slot_len, error, best, expected, rel;
    int n, slot, best_frame, bin, count;
    longint frame_number, key;
    turn_on_t item;
    count = leader_rises.size();
    if (count < 3 || leader_die < 0) return;
    tick = clock_ns[leader_die];
    n = die_phases[leader_die];
    if (n <= 0) return;
    now = leader_rises[count-1];
    slot_len = PERIOD_COUNTS / n * tick;
    while (turn_ons.size() > 0 && turn_ons[0].at < now - 2.0 * SLOT_LIMIT * tick) begin
      item = turn_ons.pop_front();
      if (item.at < leader_rises[0]) continue;
      if (under_all_on(item.at, item.at, tick)) begin
        forced_turn_ons++;
        continue;
      end
      pin_checked++;
      slot = die_slot[item.die][item.phase];
      if (die_state[item.die] != KVR_ST_RUN || !die_active[item.die][item.phase] || slot < 0 ||
          slot >= n) begin
        noslot_errors++;
        if (noslot_errors <= REPORT_LIMIT)
          $display(
              "pin monitor: die %0d phase %0d turned on at %0.1f ns with no slot (%s)",
              item.die,
              item.phase,
              item.at,
              die_line(
                  item.die
              )
          );
        continue;
      end

      // nearest frame for the phase's own slot
      best = 1.0e9;
      best_frame = count - 1;
      for (int k = 0; k < count; k++) begin
        expected = leader_rises[k] + slot_time(slot, PERIOD_FIXED, n) * tick;
        error = (item.at - expected) / tick;
        if ((error < 0 ? -error : error) < (best < 0 ? -best : best)) begin
          best = error;
          best_frame = k;
        end
      end
      if ((best < 0 ? -best : best) > worst_slot_error)
        worst_slot_error = (best < 0 ? -best : best);
      if (best > SLOT_LIMIT || best < -SLOT_LIMIT) begin
        slot_errors++;
        if (first_slot_error_frame < 0) first_slot_error_frame = leader_frames;
        if (slot_errors <= REPORT_LIMIT)
          $display(
              "pin monitor: die %0d phase %0d slot %0d of %0d turned on %0.2f counts off, leader frame %0d",
              item.die,
              item.phase,
              slot,
              n,
              best,
              leader_frames
          );
      end

      // The leader's own turn-ons come exactly at the integer part of
      // slot * floor(T / N) counts, or one count later on a dither carry.
      if (item.die == leader_die) begin
        int late;
        late = $rtoi((item.at - leader_rises[best_frame]) / tick + 1000.5) - 1000 -
            int'(slot_offset(slot, PERIOD_FIXED, n) >> 8);
        leader_checked++;
        if (late != 0 && !(DITHER_BITS > 0 && late == 1)) begin
          leader_offset_errors++;
          if (leader_offset_errors <= REPORT_LIMIT)
            $display(
                "pin monitor: leader phase %0d slot %0d turned on %0d counts from its offset",
                item.phase,
                slot,
                late
            );
        end
      end

      // occupancy of the nearest slot
      rel = (item.at - leader_rises[best_frame]) / slot_len;
      bin = $rtoi(rel + 0.5 + 1000.0) - 1000;
      frame_number = leader_frames - count + best_frame;
      while (bin >= n) begin
        bin -= n;
        frame_number++;
      end
      while (bin < 0) begin
        bin += n;
        frame_number--;
      end
      key = frame_number * 64 + bin;
      if (frame_fill.exists(key)) begin
        frame_fill[key]++;
        double_errors++;
        if (double_errors <= REPORT_LIMIT)
          $display(
              "pin monitor: slot %0d of leader frame %0d turned on twice, die %0d phase %0d at %0.2f slots",
              bin,
              frame_number,
              item.die,
              item.phase,
              rel
          );
      end else begin
        frame_fill[key] = 1;
      end
    end

    // frames that no turn-on can reach any more
    if (under_all_on(
            now - 4 * PERIOD_COUNTS * tick, now, tick
        ) || near_release(
            now - 4 * PERIOD_COUNTS * tick, now, tick
        ))
      fill_from_frame = -1;
    else if (fill_check && fill_from_frame < 0) fill_from_frame = leader_frames + 1;
    if (fill_check && fill_from_frame >= 0 && leader_frames - 3 > fill_from_frame) begin
      frame_number = leader_frames - 3;
      for (int s = 0; s < n; s++)
      if (!frame_fill.exists(frame_number * 64 + s)) begin
        empty_errors++;
        if (empty_errors <= REPORT_LIMIT)
          $display("pin monitor: slot %0d of leader frame %0d had no turn-on", s, frame_number);
      end
    end
    begin
      longint stale[$];
      foreach (frame_fill[k]) if (k < (leader_frames - 8) * 64) stale.push_back(k);
      foreach (stale[i]) frame_fill.delete(stale[i]);
    end
  endfunction

  // All-on turns every phase on outside its slot, so turn-ons from a few
  // cycles before the first ALERT pull to two frames after the line is
  // released again are counted but not checked. The detecting die turns
  // its phases on before its pull reaches the line.
  wire alert_any = (|die_alert_pull) || (alert_line === 1'b0);
  real alert_starts[$];
  real alert_ends[$];
  real skip_starts[$];  // load release at any die, from its second sample
  real skip_ends[$];

  always @(alert_any) begin
    if (alert_any) begin
      alert_low = 1'b1;
      alert_pulls++;
      alert_starts.push_back($realtime);
      if (trace_pins) $display("trace ALERT at %0.3f", $realtime);
    end else if (alert_low) begin
      alert_low = 1'b0;
      alert_ends.push_back($realtime);
    end
  end

  // A load release skips pulses, so frames near one are not checked for
  // empty slots. Starts and ends come from several dies and are not paired.
  function automatic bit near_release(input real from, input real to, input real tick);
    real last_start, last_end;
    last_start = (skip_starts.size() > 0) ? skip_starts[$] : -1.0e12;
    last_end   = (skip_ends.size() > 0) ? skip_ends[$] : -1.0e12;
    return (skip_starts.size() > skip_ends.size()) || last_start >= from - 2 * PERIOD_COUNTS * tick ||
        last_end >= from - 2 * PERIOD_COUNTS * tick;
  endfunction

  function automatic bit under_all_on(input real from, input real to, input real tick);
    for (int k = alert_starts.size() - 1; k >= 0; k--) begin
      if (to >= alert_starts[k] - 4 * tick &&
          (k >= alert_ends.size() || from <= alert_ends[k] + 2 * PERIOD_COUNTS * tick))
        return 1'b1;
      if (k < alert_ends.size() && alert_ends[k] + 2 * PERIOD_COUNTS * tick < from) break;
    end
    return 1'b0;
  endfunction

  task automatic pins_on(input bit fill);
    poll_all();
    turn_ons.delete();
    frame_fill.delete();
    fill_from_frame = -1;
    fill_check = fill;
    pin_check = 1'b1;
  endtask

  task automatic pins_off();
    pin_check  = 1'b0;
    fill_check = 1'b0;
  endtask

  // START-UP
  // Waits end_frame every die is in RUN or JOIN, polling the status registers.
  task automatic wait_settled(input longint timeout, output bit settled);
    longint limit;
    int running, joined, listening;
    limit   = g_die[0].cycle + timeout;
    settled = 1'b0;
    while (!settled && g_die[0].cycle < limit) begin
      wait_cycles(2000);
      poll_all();
      running = 0;
      joined  = 0;
      for (int d = 0; d < DIES; d++) begin
        if (die_state[d] == KVR_ST_RUN) running++;
        if (die_state[d] == KVR_ST_JOIN) joined++;
      end
      settled = running > 0 && running + joined == DIES;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s", die_line(d));
  endtask

  function automatic int find_frames(input logic [3:0] ftype, ref frame_t found[$]);
    found.delete();
    foreach (data_frames[i])
    if (data_frames[i].ftype == ftype && data_frames[i].crc_ok && !data_frames[i].flagged)
      found.push_back(data_frames[i]);
    return found.size();
  endfunction

  enum_result_t expected;
  int table_times[TLM_PHASES];

  task automatic check_startup();
    int starter, leaders, start_count, enum_count, enum_tag;
    bit [3:0] live_mask[TLM_DIES];
    bit stuck[TLM_DIES];
    bit [3:0] absent[TLM_DIES];
    int model_slot[TLM_PHASES];
    int paired_slot[TLM_PHASES];
    frame_t frames[$];
    bit ok, paired_same;
    string detail;

    // one starter, taken as the die with index 0
    starter = -1;
    leaders = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_index[d] == 0 && starter < 0) starter = d;
      if (die_leader[d]) leaders++;
    end
    check(starter >= 0 && leaders == 1 && die_leader[starter], "one_starter", $sformatf(
          "die %0d has index 0, %0d leaders", starter, leaders));
    if (forced_starter >= 0)
      check(starter == forced_starter, "starter_is_first_released", $sformatf(
            "starter %0d, released first %0d", starter, forced_starter));
    if (starter < 0) return;

    // enumeration against the model
    for (int d = 0; d < TLM_DIES; d++) begin
      live_mask[d] = (d < DIES) ? 4'((1 << P) - 1) : 4'h0;
      stuck[d] = (d < DIES) ? (rin_stuck_high[d] || rin_stuck_low[d]) : 1'b0;
      absent[d] = (d < DIES) ? phase_open[d] : 4'h0;
    end
    expected = predict_enum(DIES, starter, live_mask, stuck, absent);
    $display("tb_stack: model D %0d, N %0d at ENUM, %0d at START, ring %s", expected.dies,
             expected.phases_enum, expected.phases_start,
             expected.ring_closed ? "closed" : "timed out");
    for (int d = 0; d < DIES; d++) begin
      if (expected.index[d] >= 0)
        check(
            die_state[d] == KVR_ST_RUN && die_index[d] == expected.index[d] &&
                  die_dies[d] == expected.dies && die_phases[d] == expected.phases_start,
            $sformatf("die%0d_run", d), $sformatf(
            "state %0d index %0d D %0d N %0d, expected RUN index %0d D %0d N %0d",
            die_state[d],
            die_index[d],
            die_dies[d],
            die_phases[d],
            expected.index[d],
            expected.dies,
            expected.phases_start
            ));
      else
        check(die_state[d] == KVR_ST_JOIN && die_active[d] == 4'h0, $sformatf("die%0d_join", d),
              $sformatf(
              "state %0d active %b, expected JOIN and tri-stated", die_state[d], die_active[d]));
    end

    // frames
    enum_count = find_frames(KVR_FT_ENUM, frames);
    enum_tag = (enum_count > 0) ? int'(frames[enum_count-1].payload[11:0]) : -1;
    ok = enum_count > 0;
    foreach (frames[i])
      if (frames[i].payload[23:20] != expected.dies || frames[i].payload[19:14] != expected.phases_enum)
        ok = 1'b0;
    check(ok, "enum_frames", $sformatf(
          "%0d ENUM frames, expected D %0d N %0d", enum_count, expected.dies, expected.phases_enum
          ));
    start_count = find_frames(KVR_FT_START, frames);
    ok = start_count == 1;
    foreach (frames[i])
      if (frames[i].payload[23:20] != expected.dies ||
          frames[i].payload[19:14] != expected.phases_start)
        ok = 1'b0;
    check(ok, "start_frame", start_count > 0 ? $sformatf(
          "%0d START frames, payload 0x%06h, expected D %0d N %0d",
          start_count,
          frames[0].payload,
          expected.dies,
          expected.phases_start
          ) : "none");
    void'(find_frames(KVR_FT_ANNOUNCE, frames));
    for (int d = 0; d < DIES; d++)
      if (expected.index[d] >= 0) begin
        ok = 1'b0;
        foreach (frames[i])
        if (frames[i].id[7:5] == expected.index[d] &&
              frames[i].payload[11:0] == enum_tag &&
              frames[i].payload[23:19] == expected.first_phase[d] &&
              frames[i].payload[18:16] == P)
          ok = 1'b1;
        check(ok, $sformatf("die%0d_first_phase", d), $sformatf(
              "ANNOUNCE of index %0d with first phase %0d and %0d live",
              expected.index[d],
              expected.first_phase[d],
              P
              ));
      end

    // charge-time table from CHARGE and SKIP frames
    for (int g = 0; g < TLM_PHASES; g++) table_times[g] = -1;
    void'(find_frames(KVR_FT_CHARGE, frames));
    foreach (frames[i]) table_times[frames[i].payload[23:19]] = frames[i].payload[18:1];
    void'(find_frames(KVR_FT_SKIP, frames));
    foreach (frames[i]) table_times[frames[i].payload[23:19]] = TLM_CHARGE_ABSENT;
    ok = 1'b1;
    detail = "";
    for (int g = 0; g < expected.phases_enum; g++) begin
      if (table_times[g] < 0) ok = 1'b0;
      detail = {detail, $sformatf(" %0d", table_times[g])};
    end
    check(ok, "charge_table", {"times", detail});
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        int g;
        g = expected.global_phase[d][p];
        if (g >= 0)
          check((table_times[g] == TLM_CHARGE_ABSENT) == phase_open[d][p], $sformatf(
                "die%0d_phase%0d_charge", d, p), $sformatf(
                "global %0d time %0d, %s", g, table_times[g], phase_open[d][p] ? "open" : "fitted"
                ));
      end

    // slots against the ordering model
    search_slots(expected.phases_enum, table_times, DUTY_NOMINAL, 1'b0, model_slot);
    search_slots(expected.phases_enum, table_times, DUTY_NOMINAL, 1'b1, paired_slot);
    ok = 1'b1;
    paired_same = 1'b1;
    detail = "";
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        int g;
        g = expected.global_phase[d][p];
        if (g < 0 || model_slot[g] < 0) continue;
        if (die_slot[d][p] != model_slot[g]) ok = 1'b0;
        if (die_slot[d][p] != paired_slot[g]) paired_same = 1'b0;
        detail = {detail, $sformatf(" g%0d:%0d/%0d", g, die_slot[d][p], model_slot[g])};
      end
    check(ok, "slots_match_ordering_model", {"die/model", detail});
    $display("tb_stack: slots %s the paired order of the sequencer section",
             paired_same ? "match" : "differ from");
  endtask

  // Observes the stack for a number of leader frames with the monitors on.
  task automatic observe(input int frames, input bit fill);
    longint end_frame;
    pins_on(fill);
    end_frame = leader_frames + frames;
    while (leader_frames < end_frame && leader_die >= 0) wait_cycles(FRAME_CYCLES);
    if (leader_die < 0) check(1'b0, "leader_present", "no die in RUN leads");
    pins_off();
  endtask

  task automatic startup(output bit settled);
    longint timeout;
    // The load is on from power-up. It damps the discharge after each
    // charge measurement, which keeps the walk short.
    u_plant.connect_load(walk_load_ohm);
    #(20);
    die_rst_n = '0;
    #(30);
    stages_armed = 1'b1;
    #(50);
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        begin
          #(release_delay_ns[dd]);
          die_rst_n[dd] = 1'b1;
          #(1);
          configure(dd);
        end
      join_none
    end
    wait fork;
    $display("tb_stack: configured at %0.1f us", $realtime / 1000.0);
    timeout = 80000 + 12000 * PHASES;
    wait_settled(timeout, settled);
    check(settled, "stack_settled", "every die in RUN or JOIN, at least one in RUN");
    poll_enable = 1'b1;
  endtask

  // REGULATION
  task automatic wait_regulating(input longint timeout, output bit reached);
    longint limit;
    limit   = g_die[0].cycle + timeout;
    reached = 1'b0;
    while (!reached && g_die[0].cycle < limit) begin
      wait_cycles(4000);
      poll_all();
      reached = 1'b1;
      for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN && !die_regulating[d]) reached = 1'b0;
    end
    check(reached, "regulating", "every die in RUN ends soft-start");
  endtask

  // LOAD STEP ACROSS THE STACK
  // Detection is the edge at which a die takes its second sample beyond
  // the step window. Every live phase of every running die must have its
  // high side on within STEP_LIMIT cycles of the first detection.
  task automatic run_load_step();
    real first_ns, tick, worst;
    int first_die, late;
    bit reached;
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    wait_cycles(20000);
    pins_off();
    for (int d = 0; d < DIES; d++) detect_ns[d] = -1.0;
    for (int g = 0; g < PHASES; g++) first_high_ns[g] = -1.0;
    step_armed = 1'b1;
    u_plant.set_load_current(STEP_AMPS_PER_PHASE * PHASES);
    step_first_ns = -1.0;
    repeat (3000) begin
      @(posedge g_die[0].clk);
      if (step_first_ns >= 0.0) break;
    end
    check(step_first_ns >= 0.0, "loadstep_detected",
          "a die saw two samples beyond the step window");
    if (step_first_ns < 0.0) return;
    first_ns  = step_first_ns;
    first_die = step_first_die;
    for (int g = 0; g < PHASES; g++)
      if (step_pins[2*g+:2] == KVR_PWM_HIGH) first_high_ns[g] = first_ns;
    wait_cycles(200);
    step_armed = 1'b0;
    tick = clock_ns[first_die];
    worst = 0.0;
    late = 0;
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++)
        if (die_state[d] == KVR_ST_RUN && die_active[d][p]) begin
          real delay;
          delay = (first_high_ns[d*P+p] < 0.0) ? 1.0e6 : (first_high_ns[d*P+p] - first_ns) / tick;
          if (delay > worst) worst = delay;
          $display("load step: die %0d phase %0d high side %0.1f cycles after detection at die %0d",
                   d, p, delay, first_die);
          if (delay > STEP_LIMIT) begin
            late++;
          end
        end
    measure("stack_loadstep_to_high_side_cycles", worst, STEP_LIMIT);
    check(late == 0, "loadstep_every_phase", $sformatf(
          "%0d phases later than %0d cycles", late, STEP_LIMIT));
    wait_cycles(20000);
    check(alert_line === 1'b1, "loadstep_alert_released", "ALERT high after all-on");
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] fault, status;
      read_reg(d, KVR_REG_FAULT, fault);
      read_reg(d, KVR_REG_STATUS, status);
      $display("tb_stack: die %0d after the load step, FAULT 0x%08h STATUS 0x%08h ALERT pull %b",
               d, fault, status, die_alert_pull[d]);
    end
  endtask

  // LEADER RESET UNDER LOAD
  // The survivors must elect a new leader, and the reset die must rejoin,
  // after which the stack agrees on every phase again.
  task automatic run_leader_reset();
    int old_leader, leaders, running;
    logic [31:0] unused, stack;
    bit reached, back, epoch_ok;
    longint limit;
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    wait_cycles(20000);
    poll_all();
    old_leader = leader_die;
    check(old_leader >= 0, "leader_before_reset", $sformatf("die %0d leads", old_leader));
    if (old_leader < 0) return;
    pins_off();
    poll_enable = 1'b0;
    while (apb_busy[old_leader]) #(1);
    apb_busy[old_leader] = 1'b1;
    $display("tb_stack: leader die %0d reset at %0.1f us", old_leader, $realtime / 1000.0);
    stack_transient = 1'b1;
    die_rst_n[old_leader] = 1'b0;
    wait_cycles(100);
    die_rst_n[old_leader] = 1'b1;
    apb_busy[old_leader]  = 1'b0;
    configure(old_leader);
    poll_enable = 1'b1;

    // new leader and rejoin
    back = 1'b0;
    limit = g_die[0].cycle + 600000;
    while (!back && g_die[0].cycle < limit) begin
      wait_cycles(8000);
      poll_all();
      leaders = 0;
      running = 0;
      for (int d = 0; d < DIES; d++) begin
        if (die_state[d] == KVR_ST_RUN) running++;
        if (die_state[d] == KVR_ST_RUN && die_leader[d]) leaders++;
      end
      back = running == DIES && leaders == 1;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s", die_line(d));
    check(leader_die >= 0 && (leader_die != old_leader || DIES == 1), "new_leader", $sformatf(
          "leader die %0d, reset die %0d", leader_die, old_leader));

    // survivors after the drop commit, checked whether or not the reset die is back
    running = 0;
    epoch_ok = 1'b1;
    for (int d = 0; d < DIES; d++)
    if (d != old_leader && die_state[d] == KVR_ST_RUN) begin
      running++;
      read_reg(d, KVR_REG_STACK, stack);
      if (stack[14:10] == 5'd0) epoch_ok = 1'b0;
    end
    check(running == DIES - 1 && epoch_ok, "survivors_committed", $sformatf(
          "%0d of %0d survivors in RUN, epoch above 0 at every one %0d", running, DIES - 1, epoch_ok));
    check(back, "leader_reset_rejoined", "the reset die back in RUN, one leader");
    stack_transient = 1'b0;
    if (leader_die >= 0) begin
      check_agreement(1'b1);
      observe(40, 1'b0);
    end
  endtask

  // TWINS
  // Identical clocks and reset timing break the distinct-nonce assumption.
  // The outcome is reported, and the monitors stay on.
  task automatic report_twins();
    int leaders, index0;
    leaders = 0;
    index0  = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_leader[d]) leaders++;
      if (die_index[d] == 0) index0++;
    end
    report("twins_leaders", leaders);
    report("twins_index0_dies", index0);
    check(leaders == 1 && index0 == 1, "twins_one_starter", $sformatf(
          "%0d leaders, %0d dies with index 0", leaders, index0));
  endtask

  // FINISH
  task automatic finish_test();
    int pwm_errors, frame_errors, apb_errors, stage_errors;
    pwm_errors   = 0;
    frame_errors = 0;
    apb_errors   = 0;
    stage_errors = 0;
    pins_off();
    poll_enable = 1'b0;
    check(agree_errors == 0, "monitor_agreement", $sformatf(
          "%0d polls of %0d with dies in RUN disagreeing on D, N or the leader", agree_errors, polls
          ));
    check(perm_errors == 0, "monitor_permutation", $sformatf(
          "%0d polls of %0d with active slots not a bijection", perm_errors, polls));
    check(pin_checked > 0, "monitor_pins_ran", $sformatf("%0d turn-ons checked", pin_checked));
    check(noslot_errors == 0, "monitor_live_phase_slot", $sformatf(
          "%0d turn-ons of phases without a slot", noslot_errors));
    check(double_errors == 0, "monitor_one_turn_on_a_slot", $sformatf(
          "%0d slots with two turn-ons", double_errors));
    check(empty_errors == 0, "monitor_no_empty_slot", $sformatf(
          "%0d empty slots in filled frames", empty_errors));
    check(slot_errors == 0, "monitor_slot_timing", $sformatf(
          "%0d of %0d turn-ons beyond %0d counts, first in leader frame %0d",
          slot_errors,
          pin_checked,
          SLOT_LIMIT,
          first_slot_error_frame
          ));
    check(leader_offset_errors == 0, "monitor_leader_offsets", $sformatf(
          "%0d of %0d leader turn-ons not at slot * floor(T / N)",
          leader_offset_errors,
          leader_checked
          ));
    report("slot_error_worst_counts", worst_slot_error);
    report("alert_pulls", alert_pulls);
    report("turn_ons_under_all_on", forced_turn_ons);
    for (int d = 0; d < DIES; d++) begin
      pwm_errors += pwm_checker_errors[d];
      frame_errors += frame_checker_errors[d];
      apb_errors += apb_bfm_errors[d];
    end
    check(pwm_errors == 0, "pwm_checker", $sformatf("%0d min time or code errors", pwm_errors));
    check(frame_errors == 0, "frame_checker", $sformatf(
          "%0d ring faults or long pulls", frame_errors));
    for (int d = 0; d < DIES; d++)
      $display(
          "tb_stack: die %0d DATA faults seen, violations %0d CRC %0d timing %0d window %0d",
          d,
          data_faults[d][31:24],
          data_faults[d][23:16],
          data_faults[d][15:8],
          data_faults[d][7:0]
      );
    check(apb_errors == 0, "apb_bfm", $sformatf("%0d transfers without PREADY", apb_errors));
    $display("RESULT checks %0d failed %0d at %0.1f us, die 0 cycle %0d", checks, errors,
             $realtime / 1000.0, g_die[0].cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // WATCHDOG, in cycles of the first die
  longint watchdog_cycles;

  initial begin
    wait (setup_done);
    wait (g_die[0].cycle >= watchdog_cycles);
    $display("CHECK FAIL watchdog cycle limit %0d reached", watchdog_cycles);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    if ($test$plusargs("trace_vout"))
      forever begin
        #(500);
        $display("trace %0.1f us vout %0.4f pwm %b verr0 %0d", $realtime / 1000.0, vout, die_pwm,
                 g_die[0].verr);
      end
  end

  // SCENARIO DISPATCH
  `include "tb_stack_shed.svh"
  `include "tb_stack_fault.svh"

  task automatic dispatch(output bit handled);
    handled = 1'b1;
    case (scenario)
      "startup", "slot_accuracy", "absent_phase", "equal_charge", "stuck_rin", "twins": ;
      "load_step": run_load_step();
      "leader_reset": run_leader_reset();
      default: begin
        run_shed_scenario(handled);
        if (!handled) run_fault_scenario(handled);
      end
    endcase
  endtask

  // SEQUENCE
  initial begin
    bit settled, handled;
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("periods=%d", periods));
    void'($value$plusargs("report_limit=%d", REPORT_LIMIT));
    void'($value$plusargs("walk_load=%f", walk_load_ohm));
    void'($value$plusargs("line_delay=%d", line_delay));
    void'($value$plusargs("step_window=%d", step_window));
    void'($value$plusargs("release_window=%d", release_window));
    trace_pins = $test$plusargs("trace_pins");
    void'($urandom(seed));
    $display("tb_stack: scenario %s, seed %0d, DIES %0d, PHASES_PER_DIE %0d, DITHER_BITS %0d",
             scenario, seed, DIES, P, DITHER_BITS);
    die_rst_n = '1;

    // after the plant's own time-zero settings
    #(1);
    setup();
    watchdog_cycles = 200000 + 14000 * PHASES + 700 * longint'(periods);
    if (scenario == "load_step") watchdog_cycles += 500000;
    if (scenario == "leader_reset") watchdog_cycles += 1200000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    setup_done = 1'b1;

    startup(settled);
    if (settled) begin
      if (scenario == "twins") report_twins();
      else check_startup();
      check_agreement(1'b1);
      wait_cycles(4 * FRAME_CYCLES);
      observe(
          periods,
          scenario == "slot_accuracy" || scenario == "absent_phase" || scenario == "equal_charge");
      dispatch(handled);
      check(handled, "scenario_known", scenario);
    end
    finish_test();
  end

endmodule

bind kvr_top kvr_pwm_checker #(
    .PHASES(PHASES_PER_DIE)
) u_pwm_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pwm_o(pwm_o),
    .data_pull_o(data_pull_o),
    .sync_pull_o(sync_pull_o),
    .alert_pull_o(alert_pull_o),
    .rout_o(rout_o),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr)
);

bind kvr_top kvr_frame_checker u_frame_checker (
    .clk(clk),
    .rst_n(rst_n),
    .data_i(data_i),
    .data_pull_o(data_pull_o),
    .rout_o(rout_o),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr)
);
