// START ALIGN NEAR A FRAME START
// A die with one active phase has a trim step of 0, so its pulses last the
// loop on-time wherever the START align lands. The testbench holds DATA low
// from the end bit of the die's CHARGE frame and releases it so that the
// align lands a set number of cycles after a frame start of the free-running
// timer. The first start-up measures the delay from the release to the
// align, with the align in the middle of a frame.
localparam logic signed [8:0] ALIGN_ERROR = 9'sd25;
localparam logic [31:0] ALIGN_KP = 32'h0000_4000;  // 4 counts an LSB, 100 counts at ALIGN_ERROR
localparam int ALIGN_ONTIME = 100;
localparam int ALIGN_WINDOW = 60;  // load-step and release windows above the held error
localparam int ALIGN_HOLD_MIN = 3000;  // DATA held low at least this long
localparam int ALIGN_FRAMES = 30;
localparam int ALIGN_CODE = 100;  // sensed current from before the align, far below the OC limit
localparam int GROUP_CYCLES = 2125;  // four frames of 531.25 counts

longint align_latency = -1;
longint grid_start[4];  // frame starts of the free-running timer, one a frame of a group

// Frame starts of the timer from the last four SYNC pulls or charge pulses
// before a cycle. A pull or turn-on in cycle c marks the frame start in c - 1.
task automatic read_grid(input longint last_cycle, output bit ok);
  longint marks[$];
  foreach (sync_rises[i])
    if (sync_rises[i] > release_cycle && sync_rises[i] < last_cycle) marks.push_back(sync_rises[i]);
  if (marks.size() < 4) begin
    marks.delete();
    foreach (turn_ons[i])
    if (turn_ons[i] > release_cycle && turn_ons[i] < last_cycle) marks.push_back(turn_ons[i]);
  end
  ok = marks.size() >= 4;
  for (int k = 0; ok && k < 4; k++) begin
    grid_start[k] = marks[marks.size()-4+k] - 1;
    if (k > 0 && grid_start[k] - grid_start[k-1] != 531 && grid_start[k] - grid_start[k-1] != 532)
      ok = 1'b0;
  end
  if (ok && grid_start[3] - grid_start[0] != GROUP_CYCLES - 531 &&
      grid_start[3] - grid_start[0] != GROUP_CYCLES - 532)
    ok = 1'b0;
endtask

// Latest frame start of the grid at or before a cycle
function automatic longint grid_before(input longint at);
  longint best;
  best = -1;
  for (int k = 0; k < 4; k++) begin
    longint start;
    start = grid_start[k] + ((at - grid_start[k]) / GROUP_CYCLES) * GROUP_CYCLES;
    if (start <= at && start > best) best = start;
  end
  return best;
endfunction

// First frame start of the grid at or after a cycle
function automatic longint grid_after(input longint at);
  longint best;
  best = -1;
  for (int k = 0; k < 4; k++) begin
    longint start;
    start = grid_start[k] + ((at - grid_start[k] + GROUP_CYCLES - 1) / GROUP_CYCLES) * GROUP_CYCLES;
    if (best < 0 || start < best) best = start;
  end
  return best;
endfunction

task automatic start_align_round(input int offset);
  string name;
  longint now, release_at, target, align, rise, frame_before;
  bit ok, found, reached;
  longint at;
  int widths, wrong;
  logic [31:0] ontime;
  frame_t frame;
  name = (offset < 0) ? "align_mid" : $sformatf("align_%0d", offset);
  write_reg(KVR_REG_KP, ALIGN_KP);
  write_reg(KVR_REG_KI, 32'h0);
  write_reg(KVR_REG_KD, 32'h0);
  write_reg(KVR_REG_STEP_WINDOW, (ALIGN_WINDOW << 16) | ALIGN_WINDOW);
  run_listen();
  run_contend();
  run_ring();

  // DATA held from the end bit of the CHARGE frame, which the frame checker
  // reads as a low in the window
  while (!(u_data_decoder.bit_index == FRAME_BITS && u_data_decoder.type_seen == KVR_FT_CHARGE))
    @(negedge clk);
  repeat (2 * bit_cycles + 4) @(negedge clk);
  now = cycle;
  read_grid(now, ok);
  check(ok, {name, "_grid"}, $sformatf(
        "frame starts %0d %0d %0d %0d", grid_start[0], grid_start[1], grid_start[2], grid_start[3]
        ));
  if (!ok) return;
  if (offset < 0) begin
    release_at = now + ALIGN_HOLD_MIN;
  end else begin
    target = grid_after(now + ALIGN_HOLD_MIN + align_latency - offset);
    release_at = target + offset - align_latency;
  end
  $display("%s: DATA held from %0d to %0d", name, now, release_at);
  forced_code[0] = ALIGN_CODE;
  u_dut.u_frame_checker.line_errors_expected = 1'b1;
  u_encoder.flag(int'(release_at - now));
  u_dut.u_frame_checker.line_errors_expected = 1'b0;

  // the align, seen as a SYNC pull off the grid
  find_frame(KVR_FT_START, release_at, 4000, frame, found);
  check(found && frame.start_cycle <= release_at + (IDLE_BITS + 2) * bit_cycles, {
        name, "_start_sent"}, found ? $sformatf(
        "START from %0d, DATA released at %0d", frame.start_cycle, release_at) : "none");
  if (!found) return;
  hold_error(ALIGN_ERROR);
  wait_cycles(2 * FRAME_CYCLES);
  rise = -1;
  foreach (sync_rises[i])
    if (rise < 0 && sync_rises[i] > frame.start_cycle && grid_before(
            sync_rises[i] - 1
        ) != sync_rises[i] - 1)
      rise = sync_rises[i];
  align = rise - 2;
  frame_before = grid_before(align);
  $display("%s: align in cycle %0d, %0d cycles after the frame start in %0d", name, align,
           align - frame_before, frame_before);
  if (offset < 0) align_latency = align - release_at;
  check(rise >= 0 && (offset < 0 || align - frame_before == offset), {name, "_placed"}, $sformatf(
        "align %0d cycles after a frame start, %0d wanted", align - frame_before, offset));

  // pulses at the loop on-time
  wait_status(32'h0000_0800, 32'h0000_0800, 100000, reached, at);
  check(reached, {name, "_regulating"}, "soft-start done");
  wait_cycles(2 * FRAME_CYCLES);
  read_reg(KVR_REG_ONTIME, ontime);
  check(ontime[17:0] == 18'(ALIGN_ONTIME << 8), {name, "_ontime"}, $sformatf(
        "ONTIME 0x%05h", ontime[17:0]));
  now = cycle;
  wait_cycles(ALIGN_FRAMES * FRAME_CYCLES);
  widths = 0;
  wrong  = 0;
  foreach (turn_ons[i])
    if (turn_ons[i] > now)
      foreach (turn_offs[j])
        if (turn_offs[j] > turn_ons[i] && (i + 1 == turn_ons.size() || turn_offs[j] < turn_ons[i+1])) begin
          widths++;
          if (turn_offs[j] - turn_ons[i] != ontime[17:8]) begin
            wrong++;
            if (wrong <= 3)
              $display(
                  "%s: pulse from %0d is %0d cycles", name, turn_ons[i], turn_offs[j] - turn_ons[i]
              );
          end
          break;
        end
  check(widths >= ALIGN_FRAMES - 2 && wrong == 0, {name, "_pulse_width"}, $sformatf(
        "%0d pulses, %0d not %0d cycles, so the trim is not 0", widths, wrong, ontime[17:8]));
endtask

task automatic run_start_align();
  int offsets[2] = '{17, 18};
  start_align_round(-1);
  foreach (offsets[k]) begin
    if (align_latency < 0) return;
    apply_reset(20, ACCESS_READ_HELD);
    forced_code[0] = -1;
    discharge_output();
    release_error();
    configure();
    start_align_round(offsets[k]);
  end
endtask

// SHARE ERROR OF A DIE ALONE
// In each SHARE frame of the die one more phase goes over the OC limit for
// 200 cycles and latches, so every later SHARE carries one active phase
// less than the one before. A die alone on the stack has a share error of
// 0, so with KP and KD at 0 and an error of 0 the loop on-time must not
// move. The die takes its share error at error samples only, and the
// count sent and the table's totals can disagree for a cycle or two near
// the frame's delivery, so the ADC is moved once in each frame to put its
// samples 1,123 cycles after the start bit, then one cycle earlier and one
// later. A sweep of every sample phase on one version of the design found
// the disagreement at the first of these only.
localparam int DROP_CODE = 400;
localparam int DROP_OTHER_CODE = 100;
localparam int DROP_OC_CODE = 1000;
localparam int DROP_OC_CYCLES = 200;
localparam logic signed [8:0] DROP_WIND_ERROR = 9'sd8;  // winds the integrator to a mid-range on-time
localparam int DROP_WIND_CYCLES = 12000;
localparam logic [15:0] DROP_SHARE_INTERVAL = 16'd16;
localparam int DROP_SAMPLE_POINTS[3] = '{1123, 1122, 1124};  // cycles after the start bit

task automatic wait_share_start(input longint timeout, output longint start, output bit found);
  longint limit;
  logic   pull_before;
  limit = cycle + timeout;
  found = 1'b0;
  pull_before = 1'b1;
  while (!found && cycle < limit) begin
    @(negedge clk);
    if (data_pull === 1'b1 && !pull_before) begin
      start = cycle;
      while (u_data_decoder.bit_index < 0 && cycle < start + 20) @(negedge clk);
      while (u_data_decoder.bit_index >= 0 && u_data_decoder.bit_index < 5) @(negedge clk);
      found = (u_data_decoder.bit_index >= 5 && u_data_decoder.type_seen == KVR_FT_SHARE);
    end
    pull_before = (data_pull === 1'b1);
  end
endtask

// The next error sample comes at the given clock edge, and every 16 cycles
// after it. Called at a falling edge.
task automatic adc_sample_at(input longint at);
  u_adc.phase = int'((longint'(u_adc.count) + at - cycle - 1) % 16);
endtask

task automatic run_share_own_drop();
  longint start, limit, sample_at;
  bit found;
  logic [31:0] ontime, value, fault;
  int moved;
  frame_t frame;
  monitor_enable = 1'b0;
  write_reg(KVR_REG_KP, 32'h0);
  write_reg(KVR_REG_KD, 32'h0);
  write_reg(KVR_REG_BUS, {DROP_SHARE_INTERVAL, KVR_BUS_RESET[15:0]});
  write_reg(KVR_REG_PROT_COUNT, (KVR_PROT_COUNT_RESET & 32'h0000_ff00) | 32'd1);
  run_listen();
  run_contend();
  run_ring();
  run_charge();
  run_charge_table();
  run_start();
  for (int p = 0; p < P; p++)
    forced_code[p] = DROP_OTHER_CODE + p * (DROP_CODE - DROP_OTHER_CODE) / (P - 1);
  hold_error(DROP_WIND_ERROR);
  wait_cycles(DROP_WIND_CYCLES);
  hold_error(9'sd0);
  wait_cycles(200);

  for (int k = 0; k < P; k++) begin
    wait_share_start(2 * int'(DROP_SHARE_INTERVAL) * 256, start, found);
    check(found, $sformatf("drop_share_frame%0d", k), "a SHARE frame of the die starts");
    if (!found) return;
    sample_at = -1;
    if (k > 0) begin
      sample_at = start + DROP_SAMPLE_POINTS[(k-1)%3];
      adc_sample_at(sample_at);
    end

    // OC over the first 200 cycles of the frame, latched at the next frame start
    if (k < P - 1) begin
      forced_code[P-1-k] = DROP_OC_CODE;
      while (cycle < start + DROP_OC_CYCLES) @(negedge clk);
      forced_code[P-1-k] = DROP_CODE;
    end
    read_reg(KVR_REG_ONTIME, ontime);
    if (k == 0)
      check(ontime[17:0] > 18'h100, "drop_ontime_set", $sformatf("ONTIME 0x%05h", ontime[17:0]));

    // ONTIME read back to back to the end of the frame
    moved = 0;
    limit = start + 52 * 24 + 400;
    while (cycle < limit) begin
      read_reg(KVR_REG_ONTIME, value);
      if (value[17:0] != ontime[17:0]) begin
        if (moved == 0)
          $display("ONTIME 0x%05h at %0d, 0x%05h before", value[17:0], cycle, ontime[17:0]);
        moved++;
      end
    end
    find_frame(KVR_FT_SHARE, start - 4, 1, frame, found);
    read_fault(fault);
    $display("SHARE from %0d payload 0x%06h, error sample at %0d, FAULT 0x%08h", start,
             found ? frame.payload : 24'h0, sample_at, fault);
    check(
        found && frame.payload[11:9] == 3'(P - k) && fault[3:0] == 4'((1 << P) - (1 << (P - 1 - ((k < P - 1) ? k : P - 2)))),
        $sformatf("drop_active_count%0d", k), $sformatf(
        "SHARE payload 0x%06h, FAULT 0x%08h", found ? frame.payload : 24'h0, fault));
    check(moved == 0, $sformatf("drop_ontime_kept%0d", k), $sformatf(
          "ONTIME 0x%05h through the SHARE frame, %0d reads differed", ontime[17:0], moved));
  end
endtask
