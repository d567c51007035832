// Unit testbench of the current-share unit.
module tb_share;
  parameter PHASES_PER_DIE = 4;
  parameter MAX_DIES = 8;

  localparam P = PHASES_PER_DIE;
  localparam ISENSE_W = 10;
  localparam TRIM_W = 12;
  localparam FT_SHARE = 4'd12;
  localparam INTERVAL = 4;  // x 256 cycles, unless +interval= sets it
  localparam FIRST_CYCLES = 2048;  // first request after RUN rises
  localparam FIRST_INTERVAL_MIN = 8;
  localparam QUIET = 96;  // cycles for a change to pass the share error and its step
  localparam FRACTION = 16;  // share difference in 2^-4 code
  localparam DIFF_LIMIT = 4095;
  localparam INTEGRAL_DIVISOR = 512;  // GAIN x KI / 32 per code
  localparam REPORT_LAG = 40;  // cycles from a frame start to its die report
  localparam AVG_LAG = 17;  // cycles from a frame start to its averages
  localparam SAMPLES_MIN = 8;
  localparam SAMPLES_MAX = 31;
  localparam TRIM_LEAD = 64;  // proportional term in frames of the integral term
  localparam TRIM_SHIFT = 8;
  localparam ALONE_LAG = 32;  // cycles from a table write to the error, with margin

  logic clk;
  logic rst_n;
  logic [7:0] share_gain;
  logic [15:0] ki;
  logic [7:0] trim_gain;
  logic [TRIM_W-1:0] trim_limit;
  logic [15:0] share_interval;
  logic [P*ISENSE_W-1:0] isense;
  logic [P-1:0] isense_valid;
  logic frame_start;
  logic run;
  logic [2:0] index;
  logic [4:0] epoch;
  logic [P-1:0] active;
  logic [P-1:0] live;
  logic [MAX_DIES-1:0] members;
  wire shed_req;
  wire [5:0] shed_count;
  logic rx_valid;
  logic [3:0] rx_type;
  logic [7:0] rx_id;
  logic [23:0] rx_payload;
  wire tx_req;
  wire [3:0] tx_type;
  wire [7:0] tx_id;
  wire [23:0] tx_payload;
  logic tx_done;
  wire [P-1:0] absent;
  wire [P*ISENSE_W-1:0] phase_avg;
  wire signed [15:0] share_err;
  wire [P*TRIM_W-1:0] trim;
  wire heartbeat;

  int errors;
  int checks;
  longint edge_count;

  kvr_share #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .share_gain_i       (share_gain),
      .ki_i               (ki),
      .trim_gain_i        (trim_gain),
      .trim_limit_i       (trim_limit),
      .share_interval_i   (share_interval),
      .shed_drop_i        (12'd0),
      .shed_add_i         (12'd0),
      .shed_dwell_i       (16'd256),
      .isense_i           (isense),
      .isense_valid_i     (isense_valid),
      .dpwm_frame_start_i (frame_start),
      .enum_run_i         (run),
      .enum_index_i       (index),
      .enum_epoch_i       (epoch),
      .active_mask_i      (active),
      .live_mask_i        (live),
      .enum_leader_i      (1'b1),
      .enum_members_i     (members),
      .enum_commit_busy_i (1'b0),
      .enum_active_count_i(6'd0),
      .vloop_all_on_i     (1'b0),
      .lock_timed_i       (1'b1),
      .link_bus_clear_i   (1'b1),
      .rx_valid_i         (rx_valid),
      .rx_type_i          (rx_type),
      .rx_id_i            (rx_id),
      .rx_payload_i       (rx_payload),
      .tx_req_o           (tx_req),
      .tx_type_o          (tx_type),
      .tx_id_o            (tx_id),
      .tx_payload_o       (tx_payload),
      .tx_done_i          (tx_done),
      .share_absent_o     (absent),
      .share_phase_avg_o  (phase_avg),
      .share_err_o        (share_err),
      .share_trim_o       (trim),
      .share_heartbeat_o  (heartbeat),
      .share_shed_req_o   (shed_req),
      .share_shed_count_o (shed_count),
      .lock_mark_ready_i  (1'b0),
      .lock_full_switch_i (1'b0),
      .lock_due_end_i     (1'b0),
      .share_shed_full_o  ()
  );

  always begin
    clk = 1'b0;
    #1;
    clk = 1'b1;
    #1;
  end

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
  endtask

  // STIMULUS SOURCES
  // Samples come every 32 cycles, phases staggered by 8; frames last 283 to 708 cycles.
  int current[P];
  bit absent_mode[P];
  int frame_left;
  bit stimulus_on;
  bit noise_on = 1'b1;

  // An align starts the run with a frame start this many cycles after the
  // next frame start, as a START delivered just after a frame start does.
  int align_gap = -1;
  int align_left = -1;
  logic [P-1:0] align_mask;
  longint run_edge;
  bit req_first;
  bit own_done;  // the die's own SHARE done since RUN rose
  longint quiet_edge;

  always @(negedge clk) begin
    isense_valid = '0;
    frame_start  = 1'b0;
    if (align_left > 0) align_left--;
    if (stimulus_on) begin
      for (int phase = 0; phase < P; phase++) begin
        if ((edge_count + phase * 8) % 32 == 0) begin
          isense_valid[phase] = 1'b1;
          isense[phase*ISENSE_W+:ISENSE_W] = absent_mode[phase] && $urandom_range(0, 3) != 0 ?
              10'd1023 : ISENSE_W'(current[phase] + (noise_on ? $urandom_range(0, 40) - 20 : 0));
        end
      end
      if (align_left == 0) begin
        frame_start = 1'b1;
        frame_left = $urandom_range(283, 708) - 1;
        align_left = -1;
        active = align_mask;
        run = 1'b1;
        run_edge = edge_count;
        req_first = 1'b1;
        own_done = 1'b0;
        quiet_edge = edge_count;
      end else if (frame_left == 0) begin
        frame_start = 1'b1;
        frame_left  = $urandom_range(283, 708) - 1;
        if (align_gap > 0) begin
          align_left = align_gap;
          align_gap  = -1;
        end
      end else begin
        frame_left--;
      end
    end
  end

  // LINK STAND-IN
  // Serves the request after a random delay and echoes the frame back as a receive.
  int link_wait;
  bit link_busy;
  longint last_done_edge;
  logic [23:0] sent_payload;
  bit force_rx;
  logic [7:0] force_id;
  logic [3:0] force_type;
  logic [23:0] force_payload;

  always @(negedge clk) begin
    tx_done  = 1'b0;
    rx_valid = 1'b0;
    if (!rst_n) begin
      link_busy = 1'b0;
    end else if (tx_req && !link_busy) begin
      link_busy = 1'b1;
      link_wait = $urandom_range(1, 900);
    end else if (link_busy) begin
      // a request dropped while its frame is on the line gets no done
      if (link_wait == 0) begin
        tx_done = tx_req;
        link_busy = 1'b0;
        rx_valid = 1'b1;
        rx_type = tx_type;
        rx_id = tx_id;
        rx_payload = tx_payload;
      end else begin
        link_wait--;
      end
    end
    if (force_rx && !rx_valid) begin
      rx_valid = 1'b1;
      rx_type = force_type;
      rx_id = force_id;
      rx_payload = force_payload;
      force_rx = 1'b0;
    end
  end

  // REFERENCE MODEL
  int acc_sum[P];
  int acc_count[P];
  int published[P];
  int latest_absent[P];
  int step[P];
  int trims[P];
  int trim_diff[P];  // 2^-4 code, 0 for a phase inactive in its frame
  logic [P-1:0] trim_mask;  // active phases of the previous report
  int table_sum[8];
  int table_count[8];
  longint frame_edge;
  int report_sum;
  int report_count;
  int last_report_sum;
  int last_report_count;
  bit trim_due;
  bit step_due;
  int step_mean;
  int step_avg[P];
  longint others_edge;  // last edge at which the table held another die's active phases

  function automatic int sat16(input longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic longint floor_div(input longint value);
    return (value >= 0) ? value / INTEGRAL_DIVISOR : -((-value + INTEGRAL_DIVISOR - 1) / INTEGRAL_DIVISOR);
  endfunction

  // share difference in 2^-4 code after the limit, and whether the error is on
  task automatic model_difference(output bit on, output int diff);
    int total_sum;
    int total_count;
    total_sum   = 0;
    total_count = 0;
    for (int die = 0; die < 8; die++) begin
      total_sum += table_sum[die];
      total_count += table_count[die];
    end
    on   = run && active != 0 && total_count > table_count[index] && report_count != 0;
    diff = 0;
    if (on) diff = (total_sum * FRACTION) / total_count - (report_sum * FRACTION) / report_count;
    if (diff > DIFF_LIMIT) diff = DIFF_LIMIT;
    if (diff < -DIFF_LIMIT - 1) diff = -DIFF_LIMIT;
  endtask

  function automatic int clamp_trim(input int value);
    int limit;
    limit = trim_limit > 2047 ? 2047 : int'(trim_limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  task automatic model_reset();
    for (int phase = 0; phase < P; phase++) begin
      acc_sum[phase] = 0;
      acc_count[phase] = 0;
      published[phase] = 0;
      latest_absent[phase] = 0;
      step[phase] = 0;
      trims[phase] = 0;
      trim_diff[phase] = 0;
      trim_mask = '0;
    end
    for (int die = 0; die < 8; die++) begin
      table_sum[die]   = 0;
      table_count[die] = 0;
    end
    report_sum = 0;
    report_count = 0;
    last_report_sum = 0;
    last_report_count = 0;
    trim_due = 1'b0;
  endtask

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (rst_n) begin
      if (frame_start) begin
        int mean_fx;
        // trims from the previous frame's step
        for (int phase = 0; phase < P; phase++)
        trims[phase] = (run && active[phase]) ? clamp_trim(trims[phase] + step[phase]) : 0;
        // publish, then the die report and the next step
        for (int phase = 0; phase < P; phase++)
        if (acc_count[phase] >= SAMPLES_MIN) published[phase] = acc_sum[phase] / acc_count[phase];
        last_report_sum = report_sum;
        last_report_count = report_count;
        report_sum = 0;
        report_count = 0;
        for (int phase = 0; phase < P; phase++)
        if (active[phase]) begin
          report_sum += published[phase];
          report_count++;
        end
        mean_fx = report_count == 0 ? 0 : report_sum * FRACTION / report_count;
        for (int phase = 0; phase < P; phase++) begin
          int diff;
          longint blend;
          diff = active[phase] ? mean_fx - published[phase] * FRACTION : 0;
          blend = diff + ((active == trim_mask) ? TRIM_LEAD * (diff - trim_diff[phase]) : 0);
          step[phase] = int'((blend * int'(trim_gain) + (1 << (TRIM_SHIFT - 1))) >>> TRIM_SHIFT);
          trim_diff[phase] = diff;
        end
        trim_mask  = active;
        frame_edge = edge_count;
        quiet_edge = edge_count;
        trim_due   = 1'b1;
        for (int phase = 0; phase < P; phase++) begin
          acc_sum[phase]   = 0;
          acc_count[phase] = 0;
        end
      end
      if (!run) for (int phase = 0; phase < P; phase++) trims[phase] = 0;
      for (int phase = 0; phase < P; phase++) begin
        if (isense_valid[phase]) begin
          int value;
          value = isense[phase*ISENSE_W+:ISENSE_W];
          latest_absent[phase] = (value == 1023);
          if (value != 1023 && acc_count[phase] < SAMPLES_MAX) begin
            acc_sum[phase] += value;
            acc_count[phase]++;
          end
        end
      end
      for (int die = 0; die < MAX_DIES; die++) begin
        if (!members[die]) begin
          table_sum[die]   = 0;
          table_count[die] = 0;
        end
      end
      if (rx_valid && rx_type == FT_SHARE && rx_id[7:5] < MAX_DIES && members[rx_id[7:5]]) begin
        table_sum[rx_id[7:5]] = rx_payload[23:12];
        table_count[rx_id[7:5]] = rx_payload[11:9];
        quiet_edge = edge_count;
      end
      if (tx_done) begin
        own_done   = 1'b1;
        quiet_edge = edge_count;
      end
      for (int die = 0; die < 8; die++)
      if (die != index && table_count[die] != 0) others_edge = edge_count;
    end
  end

  // The live count in a request is the mask two edges before it is seen.
  logic [P-1:0] live_last;
  logic [P-1:0] live_before;

  always @(posedge clk) begin
    live_before <= live_last;
    live_last   <= live;
  end

  // CHECKS
  int first_requests;
  longint req_rise_edge;
  bit req_seen;
  int integral_checks;
  int alone_checks;  // error samples of a die alone on the stack
  int step_cycles;
  int early_checks;  // non-zero share error before the die's own first frame

  always @(negedge clk) begin
    if (rst_n && stimulus_on) begin
      for (int phase = 0; phase < P; phase++) begin
        checks++;
        if (absent[phase] !== latest_absent[phase][0])
          fail($sformatf("phase %0d absent flag %b", phase, absent[phase]));
        if (edge_count - frame_edge == AVG_LAG &&
            phase_avg[phase*ISENSE_W+:ISENSE_W] !== published[phase])
          fail($sformatf(
               "phase %0d average %0d, expected %0d",
               phase,
               phase_avg[phase*ISENSE_W+:ISENSE_W],
               published[phase]
               ));
        if (edge_count - frame_edge == 3 && $signed(
                trim[phase*TRIM_W+:TRIM_W]
            ) !== TRIM_W'(trims[phase]))
          fail($sformatf(
               "phase %0d trim %0d, expected %0d",
               phase,
               $signed(
                   trim[phase*TRIM_W+:TRIM_W]
               ),
               trims[phase]
               ));
      end

      // Once the inputs have been quiet, the share error is the integral term,
      // floor((d * gain * ki + dither) / 512) for a dither from 0 to 511, or 0
      // when off. Before that, the proportional step may add to it.
      begin
        int diff;
        int low;
        int high;
        bit on;
        model_difference(on, diff);
        low  = sat16(floor_div(longint'(diff) * share_gain * ki));
        high = sat16(floor_div(longint'(diff) * share_gain * ki + INTEGRAL_DIVISOR - 1));
        if (edge_count - quiet_edge > QUIET) begin
          checks++;
          if (on && low != 0) integral_checks++;
          if (on && !own_done && $signed(share_err) != 0) early_checks++;
          if ($signed(share_err) < low || $signed(share_err) > high)
            fail($sformatf(
                 "share error %0d, expected %0d to %0d (difference %0d, report %0d/%0d)",
                 share_err,
                 low,
                 high,
                 diff,
                 report_sum,
                 report_count
                 ));
        end else if ($signed(share_err) < low || $signed(share_err) > high) begin
          step_cycles++;
        end
      end

      // A die alone on the stack has a share error of 0 in every cycle, once
      // the last entry of another die has left the error's pipeline.
      if (edge_count - others_edge > ALONE_LAG) begin
        alone_checks++;
        if ($signed(share_err) != 0)
          fail($sformatf(
               "share error %0d alone on the stack (report %0d/%0d)",
               share_err,
               report_sum,
               report_count
               ));
      end

      // frame cadence and fields
      if (tx_req && !req_seen) begin
        longint spacing;
        // The die leads, and its timed point and a clear bus are held high, so
        // each request comes one cycle after its interval ends, timed. The
        // first comes FIRST_CYCLES into the run unless the interval is shorter.
        spacing = edge_count - (req_first ? run_edge + 1 : req_rise_edge);
        checks++;
        if (spacing != ((req_first && share_interval >= FIRST_INTERVAL_MIN) ?
                        FIRST_CYCLES : longint'(share_interval) * 256))
          fail($sformatf("SHARE request after %0d cycles, first %0d", spacing, req_first));
        if (req_first) first_requests++;
        if (tx_type !== FT_SHARE || tx_id !== {index, epoch} || tx_payload[5:0] !== 6'b100000)
          fail("SHARE type or id wrong");
        if (tx_payload[8:6] !== 3'($countones(live_before)))
          fail($sformatf("SHARE live count %0d, live mask %b", tx_payload[8:6], live_before));
        if (!(tx_payload[23:9] === {12'(report_sum), 3'(report_count)} ||
              (edge_count - frame_edge <= REPORT_LAG &&
               tx_payload[23:9] === {12'(last_report_sum), 3'(last_report_count)})))
          fail($sformatf("SHARE payload %h, report %0d/%0d", tx_payload, report_sum, report_count));
        req_rise_edge = edge_count;
        req_first = 1'b0;
      end
      if (heartbeat !== (edge_count - 1 == last_done_edge))
        fail("heartbeat not one cycle after done");
      if (shed_req !== 1'b0) fail("shed request with the thresholds at 0");
    end
    req_seen = tx_req;
    if (tx_done) last_done_edge = edge_count;
  end

  // TEST SECTIONS
  task automatic start_run();
    @(negedge clk);
    run = 1'b1;
    run_edge = edge_count;
    req_first = 1'b1;
    own_done = 1'b0;
    quiet_edge = edge_count;
  endtask

  task automatic inject(input int die, input int sum, input int count, input logic [3:0] kind);
    @(negedge clk);
    while (force_rx) @(negedge clk);
    force_type = kind;
    force_id = {3'(die), 5'($urandom)};
    force_payload = {12'(sum), 3'(count), 3'($urandom_range(0, P)), 6'($urandom)};
    force_rx = 1'b1;
  endtask

  task automatic new_currents();
    for (int phase = 0; phase < P; phase++) current[phase] = $urandom_range(60, 900);
  endtask

  task automatic change_mask(input logic [P-1:0] mask);
    // masks change mid-frame only, as enumeration commits them at a frame start
    @(negedge clk);
    while (frame_left < 100) @(negedge clk);
    active = mask;
    quiet_edge = edge_count;
  endtask

  task automatic change_members(input logic [MAX_DIES-1:0] map);
    @(negedge clk);
    members = map;
    quiet_edge = edge_count;
  endtask

  // One SHARE frame of another die moves the difference by a few codes with
  // steady currents of 400 codes, small enough that the step does not
  // saturate. The error must carry the proportional step, 128 x GAIN per
  // code, on top of the new integral term for exactly 16 cycles.
  task automatic check_step(input int sum, input int count);
    bit on;
    int diff_before;
    int diff_after;
    int step;
    int low;
    int high;
    int hits;
    int late;
    noise_on = 1'b0;
    for (int phase = 0; phase < P; phase++) current[phase] = 400;
    repeat (int'(share_interval) * 256 * 3) @(negedge clk);
    model_difference(on, diff_before);
    inject(index ^ 3'd1, sum, count, FT_SHARE);
    @(negedge clk);
    model_difference(on, diff_after);
    step = 8 * int'(share_gain) * (diff_after - diff_before);
    low  = sat16(floor_div(longint'(diff_after) * share_gain * ki) + step);
    high = sat16(floor_div(longint'(diff_after) * share_gain * ki + INTEGRAL_DIVISOR - 1) + step);
    hits = 0;
    late = 0;
    for (int cycle = 0; cycle < 200; cycle++) begin
      @(negedge clk);
      if ($signed(share_err) >= low && $signed(share_err) <= high) begin
        hits++;
        if (cycle > 60) late++;
      end
    end
    checks++;
    if (!on || step == 0 || hits != 16 || late != 0)
      fail($sformatf(
           "step of the share difference %0d to %0d: %0d cycles in %0d to %0d, %0d late",
           diff_before,
           diff_after,
           hits,
           low,
           high,
           late
           ));
    noise_on = 1'b1;
  endtask

  // TRIMS ON A FRACTIONAL DIE MEAN
  // With steady currents whose die mean has a fraction, a phase just below
  // or above the mean must keep its trim, so no trim creeps toward a limit.
  // A step of one phase then moves its trim by the proportional term in one
  // frame, the opposite way to the step.
  int trim_hold_checks;

  task automatic trim_frames(input int count);
    repeat (count) begin
      @(posedge frame_start);
      repeat (4) @(negedge clk);
    end
  endtask

  // TRIM_GAIN and the limit change well after a frame start, once its step is formed
  task automatic trim_settings(input logic [7:0] gain, input logic [TRIM_W-1:0] limit);
    @(posedge frame_start);
    repeat (100) @(negedge clk);
    trim_gain  = gain;
    trim_limit = limit;
  endtask

  task automatic check_trim_hold();
    int held[P];
    int start_trim;
    int sign;
    logic [7:0] gain_setting;
    logic [TRIM_W-1:0] limit_setting;
    if (P < 2) return;
    gain_setting  = trim_gain;
    limit_setting = trim_limit;
    change_mask('1);
    noise_on = 1'b0;
    trim_settings(8'd4, 12'd2047);
    for (int phase = 0; phase < P; phase++) current[phase] = (phase == P - 1) ? 401 : 400;
    trim_frames(6);
    for (int phase = 0; phase < P; phase++) held[phase] = trims[phase];
    trim_frames(40);
    for (int phase = 0; phase < P; phase++) begin
      trim_hold_checks++;
      if (trims[phase] != held[phase] || $signed(trim[phase*TRIM_W+:TRIM_W]) != held[phase])
        fail($sformatf(
             "phase %0d trim moved from %0d to %0d on a fractional mean",
             phase,
             held[phase],
             $signed(
                 trim[phase*TRIM_W+:TRIM_W]
             )
             ));
    end
    // step away from the nearer limit
    start_trim = $signed(trim[(P-1)*TRIM_W+:TRIM_W]);
    sign = (start_trim < 0) ? -1 : 1;
    current[P-1] = 401 + sign * 16;
    trim_frames(2);
    trim_hold_checks++;
    if (sign * ($signed(trim[(P-1)*TRIM_W+:TRIM_W]) - start_trim) > -3 * 4 * 16 * (P - 1) / P)
      fail($sformatf(
           "phase %0d trim %0d after a step of %0d codes, from %0d",
           P - 1,
           $signed(
               trim[(P-1)*TRIM_W+:TRIM_W]
           ),
           sign * 16,
           start_trim
           ));
    // A smaller limit clamps only at the next frame start, so the run stops
    // while the limit goes back.
    @(negedge clk);
    run = 1'b0;
    trim_settings(gain_setting, limit_setting);
    noise_on = 1'b1;
    start_run();
  endtask

  // ALIGN NEAR A FRAME START
  // The run starts with an align a few cycles after a frame start, while
  // the report of that frame start, taken with no phase active, is still
  // being formed. One active phase, or phases with equal currents, must
  // keep every trim at 0.
  int align_checks;

  task automatic check_align_trims();
    int gaps[] = '{1, 8, 16, 17, 18, 19, 24, 34, 35, 36, 40};
    logic [7:0] gain_setting;
    gain_setting = trim_gain;
    noise_on = 1'b0;
    trim_settings(8'd32, trim_limit);
    for (int round = 0; round < 2 * gaps.size(); round++) begin
      logic [P-1:0] mask;
      mask = (round % 2 == 0) ? P'(1) << $urandom_range(0, P - 1) : '1;
      for (int phase = 0; phase < P; phase++) current[phase] = 300 + 40 * (round % 3);
      @(negedge clk);
      run = 1'b0;
      active = '0;
      trim_frames(2);
      align_mask = mask;
      align_gap  = gaps[round/2];
      while (!run) @(negedge clk);
      trim_frames(4);
      for (int phase = 0; phase < P; phase++) begin
        align_checks++;
        if ($signed(trim[phase*TRIM_W+:TRIM_W]) != 0)
          fail($sformatf(
               "phase %0d trim %0d after an align %0d cycles from a frame start, active %b",
               phase,
               $signed(
                   trim[phase*TRIM_W+:TRIM_W]
               ),
               gaps[round/2],
               mask
               ));
      end
    end
    trim_settings(gain_setting, trim_limit);
    noise_on = 1'b1;
  endtask

  // ALONE WITH ONE PHASE LESS
  // A lone die sends SHARE with one active phase less than its last, while
  // its old entry still holds the stack average. Its share error stays 0
  // while the new entry reaches the totals (the check of every cycle above).
  int alone_drops;

  task automatic check_alone_drop();
    if (P < 2) return;
    @(negedge clk);
    run = 1'b0;
    change_mask('1);
    for (int phase = 0; phase < P; phase++) current[phase] = (phase == 0) ? 700 : 100;
    start_run();
    for (int frame = 0; frame < 2; frame++) begin
      @(negedge clk);
      while (!tx_done) @(negedge clk);
    end
    change_mask(~P'(1));
    for (int frame = 0; frame < 4 && alone_drops == 0; frame++) begin
      @(negedge clk);
      while (!tx_done) @(negedge clk);
      if (tx_payload[11:9] == 3'(P - 1)) alone_drops++;
    end
    repeat (200) @(negedge clk);
    change_mask('1);
    new_currents();
  endtask

  int seed;
  int interval_setting;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    stimulus_on = 1'b0;
    share_gain = 8'($urandom_range(1, 64));
    ki = 16'($urandom_range(1, 128));
    trim_gain = 8'($urandom_range(1, 32));
    trim_limit = 12'($urandom_range(64, 1500));
    share_interval = 16'(INTERVAL);
    if ($value$plusargs("interval=%d", interval_setting)) share_interval = 16'(interval_setting);
    isense = '0;
    run = 1'b0;
    index = 3'($urandom_range(0, MAX_DIES - 1));
    epoch = 5'($urandom);
    active = '1;
    live = '1;
    members = '1;
    rx_type = '0;
    rx_id = '0;
    rx_payload = '0;
    force_rx = 1'b0;
    frame_left = 10;
    last_done_edge = -10;
    quiet_edge = 0;
    others_edge = 0;
    req_first = 1'b1;
    model_reset();
    for (int phase = 0; phase < P; phase++) absent_mode[phase] = 1'b0;
    new_currents();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    stimulus_on = 1'b1;

    // averages and trims while stopped, then the run with SHARE frames
    repeat (3000) @(negedge clk);
    start_run();
    repeat (6000) @(negedge clk);

    // Another die's frame starts the share error before the die's own first
    // frame, which comes one interval or FIRST_CYCLES into the run.
    @(negedge clk);
    run = 1'b0;
    repeat (100) @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (800) @(negedge clk);
    start_run();
    inject(index ^ 3'd1, P * ($urandom_range(100, 300)), P, FT_SHARE);
    repeat (FIRST_CYCLES + 3000) @(negedge clk);

    check_trim_hold();

    // proportional steps both ways
    check_step(P * 410, P);
    check_step(P * 396, P);

    // other dies, other frame types, table entries overwritten
    for (int round = 0; round < 40; round++) begin
      int die;
      die = $urandom_range(0, 7);
      inject(die, $urandom_range(0, 3600), $urandom_range(0, 4), ($urandom_range(0, 4
             ) == 0) ? 4'($urandom_range(0, 11)) : FT_SHARE);
      repeat ($urandom_range(20, 800)) @(negedge clk);
      if (round % 8 == 7) new_currents();
    end

    // active masks and absent stages
    for (int round = 0; round < 12; round++) begin
      change_mask(P'($urandom));
      absent_mode[$urandom_range(0, P-1)] = $urandom_range(0, 1);
      repeat ($urandom_range(500, 3000)) @(negedge clk);
    end
    for (int phase = 0; phase < P; phase++) absent_mode[phase] = 1'b0;
    change_mask('1);

    // members leave and return; a die outside the map leaves the stack average
    for (int round = 0; round < 10; round++) begin
      change_members(MAX_DIES'($urandom) | (MAX_DIES'(1) << index));
      live = P'($urandom);
      repeat ($urandom_range(100, 600)) @(negedge clk);
      for (int frame = 0; frame < 3; frame++) begin
        inject($urandom_range(0, MAX_DIES - 1), $urandom_range(0, 3600), $urandom_range(0, 4),
               FT_SHARE);
        repeat ($urandom_range(60, 400)) @(negedge clk);
      end
    end
    change_members('1);
    live = '1;

    // KI takes part in the integral term
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      ki = 16'($urandom_range(1, 4096));
      quiet_edge = edge_count;
      inject($urandom_range(0, MAX_DIES - 1), $urandom_range(0, 3600), $urandom_range(1, 4),
             FT_SHARE);
      repeat ($urandom_range(300, 900)) @(negedge clk);
    end
    ki = 16'($urandom_range(1, 128));
    quiet_edge = edge_count;

    // large currents saturate the share error and clamp the trims
    @(negedge clk);
    share_gain = 8'd255;
    quiet_edge = edge_count;
    inject(index ^ 3'd1, 4000, 1, FT_SHARE);
    for (int phase = 0; phase < P; phase++) current[phase] = (phase == 0) ? 950 : 40;
    repeat (5000) @(negedge clk);

    // a single active phase gives no trim and, alone on the stack, no share error
    for (int die = 0; die < 8; die++) if (die != index) inject(die, 0, 0, FT_SHARE);
    @(negedge clk);
    run = 1'b0;
    change_mask(P'(1));
    repeat (1000) @(negedge clk);
    start_run();
    repeat (6000) @(negedge clk);
    for (int phase = 0; phase < P; phase++)
    if (trims[phase] != 0) fail("trim with one active phase");
    if (share_err !== 16'd0) fail("share error alone on the stack with one phase");

    check_align_trims();
    check_alone_drop();

    // stop and reset in mid-operation, with a request pending
    @(negedge clk);
    run = 1'b0;
    repeat (1000) @(negedge clk);
    change_mask('1);
    start_run();
    for (int round = 0; round < 3; round++) begin
      repeat ($urandom_range(share_interval * 256, share_interval * 256 + 700)) @(negedge clk);
      rst_n = 1'b0;
      model_reset();
      run = 1'b0;
      repeat ($urandom_range(1, 20)) @(negedge clk);
      rst_n = 1'b1;
      start_run();
      repeat (3000) @(negedge clk);
    end

    if (integral_checks == 0) fail("no non-zero integral term was checked");
    if (step_cycles == 0) fail("no proportional step was seen");
    if (early_checks == 0) fail("no share error before the die's own first frame");
    if (first_requests < 5) fail($sformatf("%0d first requests checked", first_requests));
    if (P > 1 && trim_hold_checks != P + 1)
      fail($sformatf("%0d trim hold checks", trim_hold_checks));
    if (align_checks == 0) fail("no trim was checked after an align");
    if (alone_checks == 0) fail("no error sample was checked alone on the stack");
    if (P > 1 && alone_drops != 1) fail("no SHARE with one active phase less was sent alone");
    $display(
        "%0d checks, %0d errors, %0d integral terms checked, %0d step cycles, %0d early, %0d trim holds, %0d align trims, %0d alone",
        checks, errors, integral_checks, step_cycles, early_checks, trim_hold_checks, align_checks,
        alone_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #3000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
