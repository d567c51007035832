// FAULT AND RESET SCENARIOS
localparam int FAULT_OC_LIMIT = KVR_PROT_RESET[9:0];
localparam int FAULT_OC_COUNT = KVR_PROT_COUNT_RESET[3:0];
localparam int FAULT_UV_COUNT = KVR_PROT_COUNT_RESET[15:8];
localparam int FAULT_UV_LIMIT_TEST = 20;
localparam int FAULT_OV_SAMPLE = -200;
localparam int FAULT_RESET_CYCLES = 100;
localparam logic [31:0] FAULT_ALL_BITS = 32'h0000_007f;

`include "tb_regs_header.svh"

// PER-DIE REQUESTS
// Each request is served in its die's own block, because a generate block
// cannot be indexed by a variable. Requests are polled, as in apb().
localparam int REQ_VERR = 1;
localparam int REQ_RESET_IN_ACCESS = 2;
localparam int REQ_RESET_THEN_ACCESS = 3;

real fault_amps = 2.0;  // load a phase
int fault_req[DIES];
int fault_ack[DIES];
int fault_kind[DIES];
logic signed [8:0] fault_verr[DIES];
int fault_code[DIES][4];
bit oc_watch[DIES];
int oc_phase_watched[DIES];
int oc_events[DIES];
int oc_late[DIES];
int oc_cut_runs[DIES];
int oc_worst_late[DIES];
logic [15:0] oc_min_time[DIES];

// results of the reset requests
logic [31:0] access_rdata[DIES];
logic access_slverr[DIES];
int access_wait[DIES];
bit access_in_reset[DIES];
bit outputs_released[DIES];
string outputs_detail[DIES];

initial begin
  void'($value$plusargs("fault_amps=%f", fault_amps));
  for (int d = 0; d < DIES; d++) begin
    fault_req[d] = 0;
    fault_ack[d] = 0;
    oc_watch[d] = 1'b0;
    oc_phase_watched[d] = 0;
    oc_events[d] = 0;
    oc_late[d] = 0;
    oc_cut_runs[d] = 0;
    oc_worst_late[d] = 0;
    oc_min_time[d] = KVR_MIN_TIME_RESET[15:0];
    for (int p = 0; p < 4; p++) fault_code[d][p] = -1;
  end
end

for (genvar d = 0; d < DIES; d++) begin : g_fault
  for (genvar p = 0; p < P; p++) begin : g_code
    always @(fault_code[d][p]) g_die[d].g_stage[p].u_stage.forced_code = fault_code[d][p];
  end

  initial begin
    logic [31:0] data;
    logic slverr;
    bit completed;
    forever begin
      while (fault_req[d] == fault_ack[d]) @(posedge g_die[d].clk);
      case (fault_kind[d])
        REQ_VERR: g_die[d].u_adc.inject(fault_verr[d]);

        // reset asserted one cycle into the access phase of an ID read
        REQ_RESET_IN_ACCESS: begin
          fork
            g_die[d].u_apb.transfer(1'b0, KVR_REG_ID, 32'h0, access_rdata[d], access_slverr[d],
                                    1'b1);
            begin
              @(posedge g_die[d].clk);
              #(0.5);
              die_rst_n[d] = 1'b0;
              #(1);
              outputs_released[d] = g_die[d].pwm === '0 && g_die[d].data_pull === 1'b0 &&
                  g_die[d].sync_pull === 1'b0 && g_die[d].alert_pull === 1'b0 &&
                  g_die[d].rout === 1'b1;
              outputs_detail[d] = $sformatf(
                  "pwm %b pulls %b%b%b rout %b 1 ns into reset",
                  g_die[d].pwm,
                  g_die[d].data_pull,
                  g_die[d].sync_pull,
                  g_die[d].alert_pull,
                  g_die[d].rout
              );
              access_in_reset[d] = 1'b0;
              repeat (FAULT_RESET_CYCLES) begin
                @(posedge g_die[d].clk);
                if (g_die[d].pready === 1'b1) access_in_reset[d] = 1'b1;
              end
              @(negedge g_die[d].clk);
              die_rst_n[d] = 1'b1;
            end
          join
          access_wait[d] = g_die[d].u_apb.last_wait_cycles;
        end

        // a write set up in the first cycle out of reset, three edges
        // after a release between edges, then read back
        REQ_RESET_THEN_ACCESS: begin
          die_rst_n[d] = 1'b0;
          repeat (FAULT_RESET_CYCLES) @(posedge g_die[d].clk);
          @(negedge g_die[d].clk);
          die_rst_n[d] = 1'b1;
          repeat (3) @(posedge g_die[d].clk);
          g_die[d].u_apb.transfer(1'b1, KVR_REG_KP, 32'h0000_0123, data, slverr, 1'b1);
          access_wait[d]   = g_die[d].u_apb.last_wait_cycles;
          access_slverr[d] = slverr;
          g_die[d].u_apb.transfer(1'b0, KVR_REG_KP, 32'h0, access_rdata[d], slverr);
        end
        default: ;
      endcase
      fault_ack[d] = fault_req[d];
    end
  end

  // OC CUT MONITOR
  // Every sample above the limit is an event. An event with the high side on
  // must end that high run two cycles later, or at the minimum on time if
  // that is later. An event with the high side off holds a cut that ends the
  // next high run at the minimum on time, unless a valid sample at or below
  // the limit drops it first.
  initial begin
    longint rise, expected_off;
    logic [1:0] pin, pin_before;
    logic [9:0] code;
    bit waiting, valid, high, event_seen;
    int n, min_on;
    rise = -1;
    expected_off = -1;
    waiting = 1'b0;
    pin_before = KVR_PWM_TRI;
    forever begin
      @(negedge g_die[d].clk);
      n      = oc_phase_watched[d];
      pin    = g_die[d].pwm[2*n+:2];
      high   = pin == KVR_PWM_HIGH;
      valid  = g_die[d].isense_valid[n] === 1'b1;
      code   = g_die[d].isense[10*n+:10];
      min_on = (oc_min_time[d][7:0] == 8'd0) ? 1 : int'(oc_min_time[d][7:0]);
      event_seen = valid && code > FAULT_OC_LIMIT && code != 10'd1023;
      if (oc_watch[d] && die_rst_n[d] === 1'b1) begin
        if (high && pin_before != KVR_PWM_HIGH) begin
          rise = g_die[d].cycle;
          if (waiting) begin
            expected_off = rise + min_on;
            oc_cut_runs[d]++;
          end
          waiting = 1'b0;
        end
        if (!high && expected_off >= 0) begin
          if (g_die[d].cycle > expected_off) begin
            oc_late[d]++;
            if (g_die[d].cycle - expected_off > oc_worst_late[d])
              oc_worst_late[d] = int'(g_die[d].cycle - expected_off);
          end
          expected_off = -1;
        end
        if (expected_off >= 0 && g_die[d].cycle > expected_off + 200) begin
          oc_late[d]++;
          oc_worst_late[d] = 200;
          expected_off = -1;
        end

        // sample
        if (event_seen) begin
          oc_events[d]++;
          if (!high) waiting = 1'b1;
          else if (expected_off < 0) begin
            expected_off = (g_die[d].cycle + 2 > rise + min_on) ? g_die[d].cycle + 2 : rise + min_on;
            oc_cut_runs[d]++;
          end
        end else if (valid && !high) begin
          waiting = 1'b0;
        end
      end else begin
        expected_off = -1;
        waiting = 1'b0;
      end
      pin_before = pin;
    end
  end
end

// HELPERS
task automatic fault_request(input int d, input int kind);
  fault_kind[d] = kind;
  fault_req[d]++;
  while (fault_ack[d] != fault_req[d]) #(1);
endtask

task automatic inject_verr(input int d, input int value);
  fault_verr[d] = 9'(value);
  fault_request(d, REQ_VERR);
endtask

function automatic logic [1:0] pin_of(input int d, input int p);
  return die_pwm[2*(d*P+p)+:2];
endfunction

// Cycles of the first die's clock in which a phase of a die in the mask is
// not at the given code.
task automatic count_pins_off_code(input bit [7:0] dies, input logic [1:0] code, input int cycles,
                                   output int other);
  other = 0;
  repeat (cycles) begin
    @(negedge g_die[0].clk);
    for (int d = 0; d < DIES; d++)
    if (dies[d]) for (int p = 0; p < P; p++) if (pin_of(d, p) !== code) other++;
  end
endtask

// Turn-ons of every phase of the dies in the mask over a window.
string counted;  // turn-ons of each die.phase in the last count

task automatic count_turn_ons(input bit [7:0] dies, input int cycles, output int fewest);
  int count[DIES][4];
  logic [1:0] last[DIES][4];
  for (int d = 0; d < DIES; d++)
    for (int p = 0; p < P; p++) begin
      count[d][p] = 0;
      last[d][p]  = pin_of(d, p);
    end
  repeat (cycles) begin
    @(negedge g_die[0].clk);
    for (int d = 0; d < DIES; d++)
    for (int p = 0; p < P; p++) begin
      if (pin_of(d, p) == KVR_PWM_HIGH && last[d][p] != KVR_PWM_HIGH) count[d][p]++;
      last[d][p] = pin_of(d, p);
    end
  end
  fewest  = 1 << 30;
  counted = "";
  for (int d = 0; d < DIES; d++)
    if (dies[d])
      for (int p = 0; p < P; p++) begin
        if (count[d][p] < fewest) fewest = count[d][p];
        counted = {counted, $sformatf(" %0d.%0d:%0d", d, p, count[d][p])};
      end
endtask

function automatic bit [7:0] die_mask(input int d);
  return 8'(1 << d);
endfunction

function automatic bit [7:0] all_dies();
  return 8'((1 << DIES) - 1);
endfunction

task automatic read_faults(output logic [31:0] fault[DIES]);
  for (int d = 0; d < DIES; d++)
    if (die_rst_n[d] === 1'b1) read_reg(d, KVR_REG_FAULT, fault[d]);
    else fault[d] = '0;
endtask

task automatic clear_faults(input bit [7:0] dies);
  logic [31:0] unused;
  for (int d = 0; d < DIES; d++) if (dies[d]) apb(d, 1'b1, KVR_REG_FAULT, FAULT_ALL_BITS, unused);
endtask

function automatic int fault_pick_follower();
  for (int d = DIES - 1; d >= 0; d--) if (d != leader_die && die_state[d] == KVR_ST_RUN) return d;
  return -1;
endfunction

// Waits for the first frame of a type that starts at or after a time.
task automatic wait_frame(input logic [3:0] ftype, input real since, input longint timeout,
                          output frame_t frame, output bit found);
  longint limit;
  limit = g_die[0].cycle + timeout;
  found = 1'b0;
  while (!found && g_die[0].cycle < limit) begin
    foreach (data_frames[i])
    if (!found && data_frames[i].ftype == ftype && data_frames[i].start_cycle >= since) begin
      frame = data_frames[i];
      found = 1'b1;
    end
    if (!found) wait_cycles(16);
  end
endtask

task automatic fault_prepare(input real amps_per_phase, output bit ready);
  logic [31:0] fault[DIES];
  string detail;
  u_plant.connect_load(VREF / (amps_per_phase * PHASES));
  wait_regulating(400000, ready);
  wait_cycles(20000);
  poll_all();
  ready = ready && leader_die >= 0 && fault_pick_follower() >= 0;
  read_faults(fault);
  detail = "";
  for (int d = 0; d < DIES; d++) begin
    if (fault[d] != '0) ready = 1'b0;
    detail = {detail, $sformatf(" die %0d 0x%02h", d, fault[d])};
  end
  check(
      ready, "fault_stack_ready", $sformatf(
      "regulating, leader die %0d, follower die %0d, FAULT%s", leader_die, fault_pick_follower(), detail
      ));
endtask

// OVERVOLTAGE AT ONE DIE
// The die that sees the sample forces its phases low and sends FAULT, and
// every other die forces its own phases low at the frame's delivery.
task automatic fault_overvoltage(input int d, input string name);
  frame_t frame;
  bit found;
  longint since;
  int other, fewest;
  logic [31:0] fault[DIES], stack;
  bit bits_ok;
  string detail;
  read_faults(fault);
  bits_ok = 1'b1;
  detail  = "";
  for (int k = 0; k < DIES; k++) begin
    if (fault[k] != '0) bits_ok = 1'b0;
    detail = {detail, $sformatf(" die %0d 0x%02h", k, fault[k])};
  end
  check(bits_ok, {name, "_no_fault_before"}, {"FAULT before the OV sample:", detail});
  poll_all();
  read_reg(d, KVR_REG_STACK, stack);
  since = g_die[0].cycle;
  $display("tb_stack: OV sample at die %0d at %0.1f us", d, $realtime / 1000.0);
  inject_verr(d, FAULT_OV_SAMPLE);
  wait_cycles(40);
  count_pins_off_code(die_mask(d), KVR_PWM_LOW, 2 * FRAME_CYCLES, other);
  check(other == 0, {name, "_own_phases_low"}, $sformatf(
        "die %0d: %0d phase-cycles not low side on in two frames", d, other));

  wait_frame(KVR_FT_FAULT, since, 8000, frame, found);
  check(
      found && frame.crc_ok && frame.id[7:5] == 3'(die_index[d]) && frame.id[4:0] == stack[14:10] &&
        frame.payload[23:20] == 4'd1,
      {name, "_fault_frame"}, found ? $sformatf(
      "id 0x%02h payload 0x%06h, die index %0d epoch %0d",
      frame.id,
      frame.payload,
      die_index[d],
      stack[14:10]
      ) : "none");
  while (found && g_die[0].cycle < frame.end_cycle + 50) wait_cycles(1);
  count_pins_off_code(running_dies(), KVR_PWM_LOW, 3 * FRAME_CYCLES, other);
  check(other == 0, {name, "_every_die_low"}, $sformatf(
        "%0d phase-cycles not low side on in three frames after the FAULT frame", other));

  read_faults(fault);
  bits_ok = 1'b1;
  detail  = "";
  for (int k = 0; k < DIES; k++) begin
    if (die_rst_n[k] !== 1'b1) continue;
    if (k == d && fault[k][6:4] != 3'b001) bits_ok = 1'b0;
    if (k != d && fault[k][6:4] != 3'b100) bits_ok = 1'b0;
    detail = {detail, $sformatf(" die %0d 0x%02h", k, fault[k])};
  end
  check(bits_ok, {name, "_fault_bits"}, {"OV at the sampling die, REMOTE at the others:", detail
        });

  clear_faults(all_dies());
  read_faults(fault);
  bits_ok = 1'b1;
  for (int k = 0; k < DIES; k++) if (fault[k][6:4] != 3'b000) bits_ok = 1'b0;
  check(bits_ok, {name, "_fault_cleared"}, "OV and REMOTE clear at every die");
  poll_all();
  count_turn_ons(running_dies(), 4 * FRAME_CYCLES, fewest);
  check(fewest > 0, {name, "_switching_resumes"}, $sformatf(
        "fewest turn-ons of a phase in four frames after the clear: %0d,%s", fewest, counted));
endtask

function automatic bit [7:0] running_dies();
  bit [7:0] mask;
  mask = '0;
  for (int d = 0; d < DIES; d++)
  if (die_state[d] == KVR_ST_RUN && die_rst_n[d] === 1'b1) mask[d] = 1'b1;
  return mask;
endfunction

task automatic run_fault_ov();
  bit ready;
  int d;
  fault_prepare(fault_amps, ready);
  if (!ready) return;
  d = fault_pick_follower();
  pins_off();
  fault_overvoltage(d, "ov");
  wait_cycles(20000);
  check_agreement(1'b1);
  observe(40, 1'b0);
endtask

// UNDERVOLTAGE AT ONE DIE
// The die's UV limit is lowered, and its step window raised, so that the
// injected samples count without a load step.
task automatic run_fault_uv();
  bit ready;
  int d, other, fewest;
  logic [31:0] fault[DIES];
  bit bits_ok;
  string detail;
  fault_prepare(fault_amps, ready);
  if (!ready) return;
  d = fault_pick_follower();
  write_reg(d, KVR_REG_STEP_WINDOW, (release_window << 16) | 40);
  write_reg(d, KVR_REG_PROT, (FAULT_UV_LIMIT_TEST << 23) | (KVR_PROT_RESET & 32'h007f_ffff));
  pins_off();

  // one short of the count, then a sample at the limit
  for (int n = 0; n < FAULT_UV_COUNT - 1; n++) inject_verr(d, FAULT_UV_LIMIT_TEST + 5);
  inject_verr(d, FAULT_UV_LIMIT_TEST);
  read_reg(d, KVR_REG_FAULT, fault[d]);
  check(fault[d][5] == 1'b0, "uv_not_latched_short", $sformatf(
        "die %0d FAULT 0x%02h after a run one short of the count", d, fault[d]));

  $display("tb_stack: UV run at die %0d at %0.1f us", d, $realtime / 1000.0);
  for (int n = 0; n < FAULT_UV_COUNT; n++) inject_verr(d, FAULT_UV_LIMIT_TEST + 5);
  wait_cycles(40);
  count_pins_off_code(die_mask(d), KVR_PWM_TRI, 2 * FRAME_CYCLES, other);
  check(other == 0, "uv_die_tristated", $sformatf(
        "die %0d: %0d phase-cycles not tri-state in two frames", d, other));
  count_turn_ons(all_dies() & ~die_mask(d), 3 * FRAME_CYCLES, fewest);
  check(fewest > 0, "uv_others_switch", $sformatf(
        "fewest turn-ons of a phase of the other dies in three frames: %0d", fewest));
  read_faults(fault);
  bits_ok = 1'b1;
  detail  = "";
  for (int k = 0; k < DIES; k++) begin
    if (k == d && fault[k][6:4] != 3'b010) bits_ok = 1'b0;
    if (k != d && fault[k][6:0] != 7'h00) bits_ok = 1'b0;
    detail = {detail, $sformatf(" die %0d 0x%02h", k, fault[k])};
  end
  check(bits_ok, "uv_fault_bits", {"UV at its die alone:", detail});

  write_reg(d, KVR_REG_PROT, KVR_PROT_RESET);
  write_reg(d, KVR_REG_STEP_WINDOW, (release_window << 16) | step_window);
  clear_faults(die_mask(d));
  read_reg(d, KVR_REG_FAULT, fault[d]);
  check(fault[d][5] == 1'b0, "uv_fault_cleared", $sformatf("die %0d FAULT 0x%02h", d, fault[d]));
  count_turn_ons(die_mask(d), 4 * FRAME_CYCLES, fewest);
  check(fewest > 0, "uv_die_resumes", $sformatf(
        "fewest turn-ons of a phase of die %0d in four frames after the clear: %0d", d, fewest));
  wait_cycles(20000);
  check_agreement(1'b1);
  observe(40, 1'b0);
endtask

// OVERCURRENT ON ONE PHASE
// The stage of one phase of a follower reports a code above the OC limit.
// With +reslot the stack must then drop that phase as it drops an absent
// one, and agree on one phase fewer. With +readd the fault is then cleared
// and the phase must come back by a second commit.
localparam int OC_ABSENT = 18'h3ffff;
localparam int OC_F_SPAN = KVR_COMMIT_LEAD + 7;  // frames from a commit's start to its F
localparam int OC_WRITE_CYCLES = 3 + 1152 + 64;  // request, TABLE frame, checksum wait

// Global phase of a local phase, from the live phases of the lower indices
// and the live phases below it on its own die.
function automatic int oc_global_phase(input int d, input int p);
  int g;
  g = 0;
  for (int k = 0; k < DIES; k++)
  if (die_index[k] >= 0 && die_index[k] < die_index[d]) g += $countones(die_live[k]);
  for (int q = 0; q < p; q++) if (die_live[d][q]) g++;
  return g;
endfunction

// The TABLE frame that writes the entry of a phase, from a given cycle on.
task automatic oc_entry_write(input int d, input int p, input int time_code, input longint since,
                              input string name, output frame_t frame, output bit found);
  int g;
  g = oc_global_phase(d, p);
  wait_frame(KVR_FT_TABLE, real'(since), 8 * FRAME_CYCLES, frame, found);
  check(found && frame.crc_ok && frame.id[7:5] == 3'(die_index[d]) &&
        frame.payload[23:19] == 5'(g) && frame.payload[18:1] == 18'(time_code) &&
        frame.payload[0] == 1'b0, name, found ? $sformatf(
        "id 0x%02h payload 0x%06h, expected index %0d phase %0d time 0x%05h",
        frame.id,
        frame.payload,
        die_index[d],
        g,
        time_code
        ) : $sformatf("no TABLE frame of die %0d phase %0d", d, p));
endtask

// Waits until every die runs with N phases, polling every frame, and the
// phase of die d is active or not as asked. The last poll that did not see
// it started at missed_at.
task automatic oc_wait_config(input int n, input int d, input int p, input bit active,
                              input longint timeout, output bit agreed, output longint at,
                              output longint missed_at);
  longint limit, poll_at;
  agreed = 1'b0;
  limit  = g_die[0].cycle + timeout;
  missed_at = g_die[0].cycle;
  while (!agreed && g_die[0].cycle < limit) begin
    wait_cycles(FRAME_CYCLES);
    poll_at = g_die[0].cycle;
    poll_all();
    agreed = 1'b1;
    for (int k = 0; k < DIES; k++)
    if (die_state[k] != KVR_ST_RUN || die_phases[k] != n) agreed = 1'b0;
    if (die_active[d][p] != active) agreed = 1'b0;
    if (!agreed) missed_at = poll_at;
  end
  at = g_die[0].cycle;
  for (int k = 0; k < DIES; k++) $display("tb_stack: %s", die_line(k));
endtask

// Raises the stage code of a phase until its OC fault latches.
task automatic oc_latch(input int d, input int n, output bit latched, output longint at);
  logic [31:0] fault;
  int frames;
  fault_code[d][n] = FAULT_OC_LIMIT + 20;
  $display("tb_stack: OC on die %0d phase %0d from %0.1f us", d, n, $realtime / 1000.0);
  latched = 1'b0;
  frames  = 0;
  while (!latched && frames < 80) begin
    wait_cycles(FRAME_CYCLES);
    frames++;
    read_reg(d, KVR_REG_FAULT, fault);
    latched = fault[n];
  end
  at = g_die[0].cycle;
  report("oc_frames_to_latch", frames);
  check(latched && frames >= FAULT_OC_COUNT, $sformatf("oc_latched_die%0d_phase%0d", d, n),
        $sformatf("FAULT 0x%02h after %0d frames, count %0d", fault, frames, FAULT_OC_COUNT));
endtask

task automatic run_fault_oc();
  bit ready, latched, agreed, found;
  int d, n, other, fewest, frames, charge;
  longint latch_at, switch_at, missed_at;
  logic [31:0] fault[DIES], stack_before, status, local_charge;
  frame_t frame;
  fault_prepare(fault_amps, ready);
  if (!ready) return;
  d = fault_pick_follower();
  n = 0;
  read_reg(d, KVR_REG_STACK, stack_before);
  read_reg(d, KVR_REG_LOCAL_CHARGE0 + 12'(4 * n), local_charge);
  charge = int'(local_charge[17:0]);
  oc_phase_watched[d] = n;
  oc_watch[d] = 1'b1;
  fault_code[d][n] = FAULT_OC_LIMIT + 20;
  $display("tb_stack: OC on die %0d phase %0d from %0.1f us", d, n, $realtime / 1000.0);
  pins_on(1'b0);

  // latch after OC_COUNT frames in a row
  latched = 1'b0;
  frames  = 0;
  while (!latched && frames < 80) begin
    wait_cycles(FRAME_CYCLES);
    frames++;
    read_reg(d, KVR_REG_FAULT, fault[d]);
    latched = fault[d][n];
  end
  latch_at = g_die[0].cycle;
  oc_watch[d] = 1'b0;
  report("oc_frames_to_latch", frames);
  check(latched && frames >= FAULT_OC_COUNT, "oc_latched", $sformatf(
        "die %0d FAULT 0x%02h after %0d frames, count %0d", d, fault[d], frames, FAULT_OC_COUNT));
  check(oc_events[d] > 0 && oc_cut_runs[d] > 0 && oc_late[d] == 0, "oc_cut", $sformatf(
        "%0d OC samples, %0d cut high runs, %0d not ended by the expected edge, worst by %0d",
        oc_events[d],
        oc_cut_runs[d],
        oc_late[d],
        oc_worst_late[d]
        ));
  wait_cycles(40);
  pins_off();
  other = 0;
  repeat (4 * FRAME_CYCLES) begin
    @(negedge g_die[0].clk);
    if (pin_of(d, n) !== KVR_PWM_TRI) other++;
  end
  check(other == 0, "oc_phase_removed", $sformatf(
        "die %0d phase %0d: %0d cycles not tri-state in four frames after the latch", d, n, other
        ));
  count_turn_ons(all_dies() & ~die_mask(d), 3 * FRAME_CYCLES, fewest);
  check(fewest > 0, "oc_others_switch", $sformatf(
        "fewest turn-ons of a phase of the other dies in three frames: %0d", fewest));
  read_faults(fault);
  for (int k = 0; k < DIES; k++)
    check(fault[k][6:0] == ((k == d) ? 7'(1 << n) : 7'h00), $sformatf("oc_fault_bits_die%0d", k),
          $sformatf("FAULT 0x%02h", fault[k]));
  pins_on(1'b0);
  wait_cycles(20 * FRAME_CYCLES);
  pins_off();

  if ($test$plusargs("reslot")) begin
    stack_transient = 1'b1;
    oc_entry_write(d, n, OC_ABSENT, latch_at - 2 * FRAME_CYCLES, "oc_entry_absent", frame, found);
    oc_wait_config(PHASES - 1, d, n, 1'b0, 800000, agreed, switch_at, missed_at);
    check(agreed, "oc_phase_reslot", $sformatf(
          "every die in RUN with N = %0d and the faulted phase inactive", PHASES - 1));
    measure("oc_latch_to_switch_frames", real'(switch_at - latch_at) / FRAME_CYCLES,
            OC_F_SPAN + (OC_WRITE_CYCLES + FRAME_CYCLES - 1) / FRAME_CYCLES + 2);
    stack_transient = 1'b0;
    check_agreement(1'b1);
    observe(40, 1'b1);

    // The cleared phase writes its charge time back and is committed again.
    if ($test$plusargs("readd")) begin
      longint clear_at;
      fault_code[d][n] = -1;
      wait_cycles(4 * FRAME_CYCLES);
      stack_transient = 1'b1;
      clear_at = g_die[0].cycle;
      clear_faults(die_mask(d));
      read_reg(d, KVR_REG_FAULT, fault[d]);
      check(fault[d][n] == 1'b0, "oc_fault_cleared", $sformatf("FAULT 0x%02h", fault[d]));
      oc_entry_write(d, n, charge, clear_at, "oc_entry_readd", frame, found);
      oc_wait_config(PHASES, d, n, 1'b1, 800000, agreed, switch_at, missed_at);
      check(agreed, "oc_phase_readded", $sformatf(
            "every die in RUN with N = %0d and the cleared phase active", PHASES));
      measure("oc_clear_to_switch_frames", real'(switch_at - clear_at) / FRAME_CYCLES,
              OC_F_SPAN + (OC_WRITE_CYCLES + FRAME_CYCLES - 1) / FRAME_CYCLES + 2);
      stack_transient = 1'b0;
      check_agreement(1'b1);
      count_turn_ons(die_mask(d), 4 * FRAME_CYCLES, fewest);
      check(fewest > 0, "oc_readded_switches", $sformatf(
            "fewest turn-ons of a phase of die %0d in four frames: %0d,%s", d, fewest, counted));
      observe(40, 1'b1);
    end
  end
  fault_code[d][n] = -1;
  clear_faults(die_mask(d));
endtask

// OVERCURRENT DURING A RE-SLOT
// A follower's phase latches, and the leader's own phase latches while the
// commit that removes the first is pending. The leader must write its entry
// only after that commit's switch and then commit again, so the stack ends
// with two phases fewer.
task automatic run_fault_oc_pending();
  bit ready, latched, agreed, found, second_found;
  int d, leader, n_leader;
  longint first_at, second_at, switch_at, switch_seen, missed_at;
  frame_t frame, second;
  fault_prepare(fault_amps, ready);
  if (!ready) return;
  d = fault_pick_follower();
  leader = leader_die;
  n_leader = P - 1;
  stack_transient = 1'b1;

  oc_latch(d, 0, latched, first_at);
  if (!latched) return;
  oc_entry_write(d, 0, OC_ABSENT, first_at - 2 * FRAME_CYCLES, "oc_entry_first", frame, found);
  wait_frame(KVR_FT_ACTIVE, real'(frame.end_cycle), 8 * FRAME_CYCLES, frame, found);
  check(found && frame.id[7:5] == 3'(die_index[leader]), "oc_first_commit",
        found ? $sformatf("ACTIVE id 0x%02h payload 0x%06h", frame.id, frame.payload) : "none");

  // second latch while the first commit is pending
  oc_latch(leader, n_leader, latched, second_at);
  if (!latched) return;
  oc_wait_config(PHASES - 1, d, 0, 1'b0, longint'(OC_F_SPAN + 8) * FRAME_CYCLES, agreed,
                 switch_seen, switch_at);
  check(agreed && die_active[leader][n_leader], "oc_first_switch", $sformatf(
        "N = %0d with the first phase out and the leader's phase still in its slot", PHASES - 1));

  // the leader's write follows the first switch
  oc_entry_write(leader, n_leader, OC_ABSENT, second_at, "oc_entry_second", second,
                 second_found);
  check(second_found && second.start_cycle >= switch_at, "oc_second_after_switch", $sformatf(
        "TABLE frame from cycle %0d, first switch between cycles %0d and %0d", second.start_cycle,
        switch_at, switch_seen));
  oc_wait_config(PHASES - 2, leader, n_leader, 1'b0, longint'(OC_F_SPAN + 16) * FRAME_CYCLES,
                 agreed, switch_at, missed_at);
  check(agreed && !die_active[d][0], "oc_second_reslot", $sformatf(
        "every die in RUN with N = %0d and both faulted phases inactive", PHASES - 2));
  measure("oc_pending_latch_to_switch_frames", real'(switch_at - second_at) / FRAME_CYCLES,
          2 * OC_F_SPAN + (OC_WRITE_CYCLES + FRAME_CYCLES - 1) / FRAME_CYCLES + 2);
  stack_transient = 1'b0;
  check_agreement(1'b1);
  observe(40, 1'b1);
  fault_code[d][0] = -1;
  fault_code[leader][n_leader] = -1;
  clear_faults(all_dies());
endtask

// RESET OF ONE DIE IN MID-TRAFFIC
// A follower is reset in the access phase of an APB read while a frame is
// on DATA. The others must keep running and agreeing. It is reset again
// with an APB write set up in its first cycle out of reset. With +rejoin
// it must come back into RUN.
task automatic run_reset_mid_traffic();
  bit ready, back;
  int d, fewest;
  longint limit, fall_wait;
  fault_prepare(fault_amps, ready);
  if (!ready) return;
  d = fault_pick_follower();

  // a frame on DATA
  fall_wait = g_die[0].cycle + 200000;
  while (data_line !== 1'b0 && g_die[0].cycle < fall_wait) @(negedge g_die[0].clk);
  check(data_line === 1'b0, "reset_frame_on_data", "a frame started on DATA");
  wait_cycles(100 + $urandom_range(600));

  stack_transient = 1'b1;
  pins_on(1'b0);
  poll_enable = 1'b0;
  while (apb_busy[d]) #(1);
  apb_busy[d] = 1'b1;
  $display("tb_stack: die %0d reset in an APB read, %0.1f us", d, $realtime / 1000.0);
  fault_request(d, REQ_RESET_IN_ACCESS);
  check(outputs_released[d], "reset_outputs_async", outputs_detail[d]);
  check(!access_in_reset[d], "reset_apb_held", "no transfer completes in reset");
  check(
      access_rdata[d] === KVR_ID_VALUE && access_slverr[d] === 1'b0 &&
        access_wait[d] > FAULT_RESET_CYCLES,
      "reset_apb_completes_after", $sformatf(
      "ID 0x%08h pslverr %b after %0d cycles of access phase",
      access_rdata[d],
      access_slverr[d],
      access_wait[d]
      ));
  apb_busy[d] = 1'b0;
  configure(d);
  poll_enable = 1'b1;
  count_turn_ons(all_dies() & ~die_mask(d), 12 * FRAME_CYCLES, fewest);
  check(fewest > 0, "reset_others_switch", $sformatf(
        "fewest turn-ons of a phase of the other dies in twelve frames: %0d,%s", fewest, counted
        ));
  begin
    logic [31:0] fault[DIES], status;
    read_faults(fault);
    for (int k = 0; k < DIES; k++) begin
      read_reg(k, KVR_REG_STATUS, status);
      $display("tb_stack: die %0d after the reset of die %0d, FAULT 0x%02h STATUS 0x%08h", k, d,
               fault[k], status);
    end
  end
  wait_cycles(40 * FRAME_CYCLES);

  poll_enable = 1'b0;
  while (apb_busy[d]) #(1);
  apb_busy[d] = 1'b1;
  fault_request(d, REQ_RESET_THEN_ACCESS);
  check(access_slverr[d] === 1'b0 && access_wait[d] == 1 && access_rdata[d] === 32'h0000_0123,
        "reset_first_cycle_write", $sformatf(
        "pslverr %b, access phase of %0d cycles, KP read back 0x%08h",
        access_slverr[d],
        access_wait[d],
        access_rdata[d]
        ));
  apb_busy[d] = 1'b0;
  configure(d);
  poll_enable = 1'b1;
  wait_cycles(40 * FRAME_CYCLES);
  pins_off();
  poll_all();
  for (int k = 0; k < DIES; k++) $display("tb_stack: %s", die_line(k));

  if ($test$plusargs("rejoin")) begin
    back  = 1'b0;
    limit = g_die[0].cycle + 900000;
    while (!back && g_die[0].cycle < limit) begin
      wait_cycles(8000);
      poll_all();
      back = 1'b1;
      for (int k = 0; k < DIES; k++) if (die_state[k] != KVR_ST_RUN) back = 1'b0;
    end
    for (int k = 0; k < DIES; k++) $display("tb_stack: %s", die_line(k));
    check(back, "reset_die_rejoined", $sformatf("die %0d back in RUN with the others", d));
    stack_transient = 1'b0;
    if (back) begin
      check_agreement(1'b1);
      observe(40, 1'b1);
    end
  end
endtask

// OVERVOLTAGE IN A COMMIT
// A follower is reset, and the leader's commit that drops it is pending
// when another die samples OV. Every surviving die must still switch into
// one configuration.
task automatic run_fault_ov_commit();
  bit ready, found, settled;
  int d, s, epoch, running;
  frame_t frame;
  longint limit;
  logic [31:0] stack;
  fault_prepare(fault_amps, ready);
  if (!ready) return;
  d = fault_pick_follower();
  s = leader_die;

  poll_enable = 1'b0;
  while (apb_busy[d]) #(1);
  apb_busy[d] = 1'b1;
  stack_transient = 1'b1;
  $display("tb_stack: die %0d reset at %0.1f us", d, $realtime / 1000.0);
  die_rst_n[d] = 1'b0;
  wait_cycles(FAULT_RESET_CYCLES);
  die_rst_n[d] = 1'b1;
  apb_busy[d]  = 1'b0;
  configure(d);
  poll_enable = 1'b1;

  wait_frame(KVR_FT_CONFIG, g_die[0].cycle, 400000, frame, found);
  check(found, "commit_config_seen", found ? $sformatf(
        "CONFIG id 0x%02h payload 0x%06h", frame.id, frame.payload) : "none");
  if (!found) return;
  wait_cycles(20 * FRAME_CYCLES);
  poll_enable = 1'b0;
  fault_overvoltage(s, "ov_commit");
  poll_enable = 1'b1;

  // every survivor through the switch
  settled = 1'b0;
  limit = g_die[0].cycle + 500000;
  while (!settled && g_die[0].cycle < limit) begin
    wait_cycles(8000);
    poll_all();
    settled = 1'b1;
    running = 0;
    epoch   = -1;
    for (int k = 0; k < DIES; k++) begin
      if (k == d) continue;
      read_reg(k, KVR_REG_STACK, stack);
      if (die_state[k] != KVR_ST_RUN || stack[14:10] == 5'd0) settled = 1'b0;
      if (epoch >= 0 && stack[14:10] != 5'(epoch)) settled = 1'b0;
      epoch = stack[14:10];
    end
  end
  for (int k = 0; k < DIES; k++) $display("tb_stack: %s", die_line(k));
  check(settled, "ov_commit_survivors_switched", $sformatf(
        "every die but %0d in RUN at one epoch above 0", d));
  if (settled) begin
    stack_transient = 1'b0;
    check_agreement(1'b0);
    observe(40, 1'b0);
  end
endtask

// NO FAULT WITHOUT A CAUSE
// A stack in steady regulation at light load, with nothing injected, must
// latch no fault bit.
task automatic run_clean_regulation();
  bit ready, clean;
  logic [31:0] fault[DIES];
  string detail;
  fault_prepare(fault_amps, ready);
  observe(periods, 1'b0);
  read_faults(fault);
  clean  = 1'b1;
  detail = "";
  for (int d = 0; d < DIES; d++) begin
    if (fault[d] != '0) clean = 1'b0;
    detail = {detail, $sformatf(" die %0d 0x%02h", d, fault[d])};
  end
  check(clean, "no_fault_in_regulation", $sformatf("after %0d frames, FAULT%s", periods, detail));
endtask

// STACK FIELDS OF THE HEADER
task automatic run_status_fields();
  bit ok;
  logic [31:0] stack, dwell;
  read_header(ok);
  if (!ok) return;
  ok = header.exists("KVR_STACK_LEADER_MASK") && header.exists("KVR_STACK_ACTIVE_COUNT_MASK") &&
      header.exists("KVR_REG_SHED_DWELL") && header.exists("KVR_SHED_DWELL_RESET");
  check(ok, "header_stack_fields",
        "STACK.LEADER, STACK.ACTIVE_COUNT and SHED_DWELL in the header");
  if (!ok) return;
  poll_all();
  for (int d = 0; d < DIES; d++) begin
    if (die_state[d] != KVR_ST_RUN) continue;
    read_reg(d, KVR_REG_STACK, stack);
    read_reg(d, header["KVR_REG_SHED_DWELL"][11:0], dwell);
    check(leader_die >= 0 && header_field("KVR_STACK_LEADER", stack) == die_index[leader_die],
          $sformatf("stack_leader_die%0d", d), $sformatf(
          "STACK 0x%08h, leader die %0d has index %0d", stack, leader_die, die_index[leader_die]
          ));
    // without shedding every live phase is active, which A = 0 also means
    check(header_field("KVR_STACK_ACTIVE_COUNT", stack) == 0 || header_field(
          "KVR_STACK_ACTIVE_COUNT", stack) == die_phases[d], $sformatf(
          "stack_active_count_die%0d", d), $sformatf("STACK 0x%08h, N %0d", stack, die_phases[d]
          ));
    check(dwell == header["KVR_SHED_DWELL_RESET"] && dwell == 32'd256, $sformatf(
          "shed_dwell_reset_die%0d", d), $sformatf("SHED_DWELL 0x%08h", dwell));
  end
endtask

// LEADER RESET UNDER LOAD
// The survivors must elect a new leader, keep every phase switching with the
// output inside the UV limit, and the reset die must rejoin, after which the
// stack agrees on every phase again.
task automatic run_leader_reset();
  int old_leader, leaders, running;
  logic [31:0] stack;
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
  rail_start(all_dies() & ~die_mask(old_leader));
  poll_enable = 1'b0;
  while (apb_busy[old_leader]) #(1);
  apb_busy[old_leader] = 1'b1;
  $display("tb_stack: leader die %0d reset at %0.1f us", old_leader, $realtime / 1000.0);
  stack_transient = 1'b1;
  die_rst_n[old_leader] = 1'b0;
  wait_cycles(FAULT_RESET_CYCLES);
  die_rst_n[old_leader] = 1'b1;
  apb_busy[old_leader]  = 1'b0;
  configure(old_leader);
  poll_enable = 1'b1;

  // new leader and rejoin, two commits with a lead of 672 frames each after
  // three missed heartbeats
  back = 1'b0;
  limit = g_die[0].cycle + 1500000;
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
  running  = 0;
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
  rail_stop("leader_reset");
endtask

// FOLLOWER RESET UNDER LOAD
// The survivors drop the reset follower by a commit, and it must come back
// in a later configuration with its phases slotted. Every phase of the
// survivors keeps switching and the output stays inside the UV limit from
// the reset to the end of the rejoin.
task automatic run_follower_reset();
  int victim, old_epoch, old_n, drop_epoch, running;
  bit reached, done, back;
  longint limit;
  real reset_ns;
  u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
  wait_regulating(400000, reached);
  wait_cycles(20000);
  poll_all();
  victim = pick_follower();
  check(victim >= 0, "reset_victim", "a follower in RUN");
  if (victim < 0) return;
  old_epoch = die_epoch[victim];
  old_n = die_phases[victim];
  pins_off();
  stack_transient = 1'b1;
  near_check = 1'b1;
  die_isolated[victim] = 1'b1;
  rail_start(all_dies() & ~die_mask(victim));
  reset_ns = $realtime;
  reset_die(victim, 1'b0);
  wait_commit(old_epoch, 1200000, done);
  check(done, "drop_commit", "every other die switched to a new epoch");
  check_survivors("survivors_committed", old_n - P);
  drop_epoch = die_epoch[pick_running()];
  report("drop_commit_frames", ($realtime - reset_ns) / (PERIOD_COUNTS * CLK_NS));

  // rejoin
  die_isolated[victim] = 1'b0;
  back = 1'b0;
  limit = g_die[0].cycle + 700000;
  while (!back && g_die[0].cycle < limit) begin
    wait_cycles(8000);
    poll_all();
    running = 0;
    for (int d = 0; d < DIES; d++) if (die_state[d] == KVR_ST_RUN) running++;
    back = running == DIES && die_epoch[victim] != drop_epoch && die_epoch[victim] != old_epoch &&
        die_active[victim] != 0;
  end
  for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
  check(back, "follower_rejoined", $sformatf(
        "die %0d back in RUN with its phases on, in a configuration after epoch %0d",
        victim,
        drop_epoch
        ));
  report("rejoin_frames", ($realtime - reset_ns) / (PERIOD_COUNTS * CLK_NS));
  stack_transient = 1'b0;
  if (back) begin
    check_survivors("rejoined_configuration", old_n);
    check_agreement(1'b1);
    observe(40, 1'b0);
  end
  rail_stop("dropout");
endtask

// SHORT DATA OUTAGE
// A follower's DATA pin opens just after its own SHARE is delivered, for
// +outage_intervals SHARE_INTERVAL (2.5). Its frames no longer read back, so
// it is deaf after two intervals and must be off the rail before the pin
// closes, while the leader, which counts three whole intervals for a drop,
// has not dropped it. Its next SHARE reads back within an interval of the
// close, its re-add ACK makes the leader commit again, and it must switch
// on at that F, 672 to 680 frames after the commit start, allowing 8
// frames for the bus.
task automatic run_data_outage();
  int victim, old_epoch, old_n, first, index, configs;
  real outage, interval_ns, open_ns, close_ns, back_ns;
  bit reached, seen, back, settled, on_leader;
  longint limit, interval_cycles;
  logic [31:0] status;
  outage = 2.5;
  on_leader = $test$plusargs("outage_leader");
  void'($value$plusargs("outage_intervals=%f", outage));
  interval_cycles = 256 * longint'(share_interval);
  interval_ns = interval_cycles * CLK_NS;
  u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
  wait_regulating(400000, reached);
  wait_cycles(20000);
  poll_all();
  // With +outage_leader the leader loses its pin, for longer than its
  // three-interval limit, and must come back through a join under a new
  // leader.
  if (on_leader) victim = leader_die;
  else victim = pick_follower();
  check(victim >= 0, "outage_victim", "a die in RUN");
  if (victim < 0) return;
  old_epoch = die_epoch[victim];
  old_n = die_phases[victim];
  index = die_index[victim];

  // open right after the die's own heartbeat
  first = data_frames.size();
  seen  = 1'b0;
  limit = g_die[0].cycle + 2 * interval_cycles;
  while (!seen && g_die[0].cycle < limit) begin
    @(posedge g_die[0].clk);
    for (int i = first; i < data_frames.size(); i++)
      if (data_frames[i].ftype == KVR_FT_SHARE && data_frames[i].crc_ok &&
        !data_frames[i].flagged && data_frames[i].id[7:5] == index)
        seen = 1'b1;
    first = data_frames.size();
  end
  check(seen, "outage_after_heartbeat", $sformatf("SHARE of index %0d delivered", index));
  stack_transient = 1'b1;
  near_check = 1'b1;
  rail_start(all_dies() & ~die_mask(victim));
  first = data_frames.size();
  open_ns = $realtime;
  data_open[victim] = 1'b1;
  $display("tb_stack: DATA pin of die %0d open at %0.1f us for %0.2f intervals", victim,
           open_ns / 1000.0, outage);
  wait_cycles(longint'(outage * interval_cycles));
  data_open[victim] = 1'b0;
  close_ns = $realtime;
  configs = count_frames(first, KVR_FT_CONFIG);
  $display("tb_stack: DATA pin of die %0d closed at %0.1f us, %0d CONFIG frames meanwhile", victim,
           close_ns / 1000.0, configs);
  report("outage_last_turn_on_intervals", (last_turn_on[victim] - open_ns) / interval_ns);
  check(last_turn_on[victim] < close_ns - PERIOD_COUNTS * CLK_NS, "outage_die_off_rail", $sformatf(
        "last turn-on %0.2f intervals after the open, pin closed after %0.2f",
        (last_turn_on[victim] - open_ns) / interval_ns,
        outage
        ));

  // back onto the rail
  limit = g_die[0].cycle + 3 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES + 24 * interval_cycles;
  while (last_turn_on[victim] <= close_ns && g_die[0].cycle < limit) wait_cycles(256);
  back_ns = last_turn_on[victim];
  back = back_ns > close_ns;
  // A leader joins at its first read-back, within an interval of the close.
  // It is off for the election (six intervals), the drop commit, an interval
  // to its next JOIN, the join frames (a frame and its gap take 51 bit times)
  // and the add commit.
  if (back && on_leader)
    measure("outage_back_frames", (back_ns - close_ns) / (PERIOD_COUNTS * CLK_NS),
            (8.0 * interval_cycles + (PHASES + 5) * 51.0 * bit_cycles) / FRAME_CYCLES +
                2 * (KVR_COMMIT_LEAD + 8) + 8);
  else if (back)
    measure("outage_back_frames", (back_ns - close_ns) / (PERIOD_COUNTS * CLK_NS),
            real'(interval_cycles) / FRAME_CYCLES + KVR_COMMIT_LEAD + 8 + 8);
  settled = 1'b0;
  limit = g_die[0].cycle + 16 * FRAME_CYCLES;
  while (back && !settled && g_die[0].cycle < limit) begin
    wait_cycles(FRAME_CYCLES);
    poll_all();
    settled = die_state[victim] == KVR_ST_RUN && die_active[victim] == die_live[victim] &&
        die_live[victim] != 0;
    for (int d = 0; d < DIES; d++)
      if (die_state[d] != KVR_ST_RUN || die_epoch[d] != die_epoch[victim]) settled = 1'b0;
  end
  back = back && settled;
  for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
  report("outage_configs_during", configs);
  check(back, "outage_die_back", $sformatf(
        "die %0d in RUN with every live phase active and turning on, on the epoch of the others",
        victim));
  stack_transient = 1'b0;
  if (back) begin
    check_survivors("outage_one_configuration", old_n);
    check_agreement(1'b1);
    observe(40, 1'b1);
  end
  rail_stop("outage");
endtask

task automatic run_fault_scenario(output bit handled);
  handled = 1'b1;
  case (scenario)
    "fault_ov": run_fault_ov();
    "fault_uv": run_fault_uv();
    "fault_oc": run_fault_oc();
    "fault_oc_pending": run_fault_oc_pending();
    "reset_mid_traffic": run_reset_mid_traffic();
    "fault_ov_commit": run_fault_ov_commit();
    "status_fields": run_status_fields();
    "clean_regulation": run_clean_regulation();
    "leader_reset": run_leader_reset();
    "follower_reset": run_follower_reset();
    "data_outage": run_data_outage();
    default: handled = 1'b0;
  endcase
endtask
