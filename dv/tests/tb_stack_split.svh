  // ONE CONFIGURATION AFTER AN ALL-ON
  // Three dies on the two-end lines of the all-on scenarios, the leader at
  // index 0, die B at index 1 and the third die at index 2. Each scenario
  // ends an all-on next to a frame start at which the dies' views of the
  // shed configuration part. From the frame that holds the start of the
  // all-on to the 24th leader frame start after its end, every die in RUN
  // that turns a phase on outside its all-on must read the same A and N as
  // every other such die. From the eighth frame start after the end every
  // die in RUN must hold the full set (A 0, N of every live phase). A drop
  // that was pending at the all-on with its GO out is overridden or
  // switched before the full switch, so from there every die in RUN must
  // also be in the drop's epoch. From the ninth frame start every live
  // phase must turn on in every frame.
  localparam int SPLIT_FULL_FRAME = 8;  // frame starts after the end of the all-on
  localparam int SPLIT_SWITCH_FRAME = 9;
  localparam int SPLIT_LAST_FRAME = 24;
  localparam int SPLIT_PRINT_FRAME = 10;
  localparam real SPLIT_PLACE_LIMIT = 2.0;  // cycles between a placed edge and its target
  localparam real SPLIT_FORCED_BEFORE = 4.0;  // cycles
  localparam real SPLIT_FORCED_AFTER = 8.0;
  localparam int SPLIT_ERROR_HIGH = 200;  // injected error LSB, beyond the step window
  localparam int SPLIT_ERROR_LOW = 0;
  localparam real SPLIT_MERGE_OVERLAP = 0.25;  // cycles
  localparam int SPLIT_MONITORS = 9;

  int  split_sync_width = -1;  // written at run time when given
  real split_release = -10.0;  // cycles from the frame start of F
  bit  split_rev = 1'b0;  // die B holds the all-on instead of the third die
  real split_reset = -10.0;  // cycles from the leader's frame start of F
  real split_merge = 16.0;  // cycles after the leader's pulse at die B
  real split_first_end = 20.0;  // count of frame D - 1 at die B
  real split_second_fall = -10.0;  // cycles from die B's frame start D
  int  split_second_cycles = 100;  // die B's pull, its STEP_CTRL.LIMIT
  real split_second_amps = 20.0;  // a phase, load step when ALERT reaches the other dies
  real split_second_slew = 0.5;  // A/ns

  int split_leader = -1;
  int split_b = -1;
  int split_c = -1;
  int split_long = -1;  // the die whose ALERT pull ends the all-on

  task automatic split_settings();
    void'($value$plusargs("split_sync_width=%d", split_sync_width));
    void'($value$plusargs("split_release=%f", split_release));
    split_rev = $test$plusargs("split_rev");
    void'($value$plusargs("split_reset=%f", split_reset));
    void'($value$plusargs("split_merge=%f", split_merge));
    void'($value$plusargs("split_first_end=%f", split_first_end));
    void'($value$plusargs("split_second_fall=%f", split_second_fall));
    void'($value$plusargs("split_second_cycles=%d", split_second_cycles));
    void'($value$plusargs("split_second_amps=%f", split_second_amps));
    void'($value$plusargs("split_second_slew=%f", split_second_slew));
    void'($value$plusargs("allon_limit=%d", allon_limit));
    void'($value$plusargs("allon_amps=%f", allon_amps));
    void'($value$plusargs("allon_slew=%f", allon_slew));
  endtask

  task automatic split_budget(input longint frames);
    if (!$test$plusargs("watchdog=")) watchdog_cycles = g_die[0].cycle + frames * FRAME_CYCLES;
  endtask

  // ALL-ON AT EACH DIE
  // A span runs from the die's own pull or the fall of ALERT at its pin,
  // whichever is first, to the rise at its pin.
  real split_span_from[DIES][$];
  real split_span_to[DIES][$];

  // PULSE SKIPPING AT EACH DIE
  // From the testbench's detector of two samples below the release window.
  real split_skip_from[DIES][$];
  real split_skip_to[DIES][$];

  // TURN-ONS OF EVERY PHASE
  bit split_record = 1'b0;
  real split_ons[PHASES][$];
  logic [2*PHASES-1:0] split_pins_last = '0;

  always @(die_pwm) begin
    if (split_record)
      for (int g = 0; g < PHASES; g++)
        if (die_pwm[2*g+:2] === KVR_PWM_HIGH && split_pins_last[2*g+:2] !== KVR_PWM_HIGH)
          split_ons[g].push_back($realtime);
    split_pins_last = die_pwm;
  end

  // MERGED PULSE AT DIE B
  // The die in fallback has its SYNC input cut, while its pull still
  // reaches the line. Die B reads the line of every other pull, and the
  // pull of the die in fallback through a path of its own. The path
  // carries the first pulse after it is armed with the delay that places
  // its fall +split_merge cycles of die B after the leader's pulse of the
  // same frame reaches die B, and every other pulse with the line delay.
  bit split_merge_on = 1'b0;
  bit [DIES-1:0] split_merge_mask = '0;
  int split_merge_reader = -1;
  wire [DIES-1:0] split_others_pull = die_sync_pull & ~split_merge_mask;
  wire split_others_line;
  logic split_merge_line = 1'b1;
  wire split_sync_at_reader = split_others_line & split_merge_line;
  real split_merge_delay = LINE_NS;
  bit split_merge_armed = 1'b0;
  real split_merge_at = 0.0;  // fall of the armed pulse at die B
  real split_merge_ref = -1.0;  // the leader's pull in the frame of the armed pulse
  longint split_merge_frame = -1;
  real split_merge_start = -1.0;
  bit split_merge_missed = 1'b0;
  int split_low_cycles[$];  // SYNC low times at die B, in its cycles
  real split_low_at[$];

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(LINE_NS)
  ) u_split_sync (
      .pull(split_others_pull),
      .line(split_others_line)
  );

  for (genvar sd = 0; sd < DIES; sd++) begin : g_split_die
    wire in_all_on = g_die[sd].alert_in === 1'b0 || die_alert_pull[sd] === 1'b1;
    int low_count = 0;
    real low_from = 0.0;

    always @(g_die[sd].skipping)
      if (g_die[sd].skipping) split_skip_from[sd].push_back($realtime);
      else if (split_skip_from[sd].size() > split_skip_to[sd].size()) split_skip_to[sd].push_back($realtime);

    always @(in_all_on)
      if (in_all_on) split_span_from[sd].push_back($realtime);
      else if (split_span_from[sd].size() > split_span_to[sd].size()) split_span_to[sd].push_back($realtime);

    always @(die_sync_pull[sd])
      if (split_merge_mask[sd]) begin
        if (die_sync_pull[sd] === 1'b1) begin
          split_merge_delay = LINE_NS;
          if (split_merge_armed) begin
            split_merge_armed = 1'b0;
            split_merge_start = $realtime;
            if (leader_rises.size() > 0 && $realtime - leader_rises[$] <= 64.0 * CLK_NS) begin
              split_merge_ref   = leader_rises[$];
              split_merge_frame = leader_frames;
            end else begin
              split_merge_ref   = mark_next_rise($realtime - 64.0 * CLK_NS);
              split_merge_frame = leader_frames + 1;
            end
            split_merge_at = split_merge_ref + LINE_NS +
                (split_merge - SPLIT_MERGE_OVERLAP) * clock_ns[split_merge_reader];
            if (split_merge_at >= $realtime) split_merge_delay = split_merge_at - $realtime;
            else split_merge_missed = 1'b1;
          end
        end
        fork
          automatic logic level = die_sync_pull[sd];
          automatic real delay = split_merge_delay;
          begin
            #(delay);
            split_merge_line = (level === 1'b1) ? 1'b0 : 1'b1;
          end
        join_none
      end

    initial begin
      wait (split_merge_on);
      if (split_merge_mask[sd]) force g_die[sd].sync_in = 1'b1;
      if (sd == split_merge_reader) force g_die[sd].sync_in = split_sync_at_reader;
    end

    always @(posedge g_die[sd].clk)
      if (split_merge_on && sd == split_merge_reader) begin
        if (g_die[sd].sync_in === 1'b0) begin
          if (low_count == 0) low_from = $realtime;
          low_count++;
        end else if (low_count > 0) begin
          split_low_cycles.push_back(low_count);
          split_low_at.push_back(low_from);
          low_count = 0;
        end
      end
  end

  // A die's turn-on is forced when it lies in one of the die's own spans,
  // from a few cycles before it to a few cycles after.
  function automatic bit split_forced(input int d, input real at);
    real tick;
    tick = clock_ns[d];
    for (int k = split_span_from[d].size() - 1; k >= 0; k--) begin
      if (at >= split_span_from[d][k] - SPLIT_FORCED_BEFORE * tick &&
          (k >= split_span_to[d].size() || at <= split_span_to[d][k] + SPLIT_FORCED_AFTER * tick))
        return 1'b1;
      if (k < split_span_to[d].size() && split_span_to[d][k] + SPLIT_FORCED_AFTER * tick < at) break;
    end
    return 1'b0;
  endfunction

  // A die skips pulses in a frame when one of its skip spans, widened by a
  // few cycles, meets the frame.
  function automatic bit split_skipped(input int d, input int i);
    real from, to, half, margin;
    half = PERIOD_COUNTS / allon_live_total / 2.0 * clock_ns[split_leader];
    margin = SPLIT_FORCED_BEFORE * clock_ns[d];
    from = split_starts[i] - half - margin;
    to = split_starts[i+1] - half + margin;
    for (int k = 0; k < split_skip_from[d].size(); k++)
      if (split_skip_from[d][k] <= to && (k >= split_skip_to[d].size() || split_skip_to[d][k] >= from)) return 1'b1;
    return 1'b0;
  endfunction

  // Latest end of an all-on span among the dies not cut off.
  function automatic real split_allon_end();
    real last;
    last = -1.0;
    for (int d = 0; d < DIES; d++)
      if (!die_isolated[d] && split_span_to[d].size() > 0 && split_span_to[d][$] > last) last = split_span_to[d][$];
    return last;
  endfunction

  // FRAME WATCH
  // Every die is read half a frame after each leader frame start. The
  // starts are the leader's SYNC pulls, or without a leader the last ones
  // carried on at their mean length.
  bit split_watch = 1'b0;
  real split_starts[$];
  longint split_numbers[$];
  bit split_predicted[$];
  int split_state[DIES][$];
  int split_count[DIES][$];  // STACK.ACTIVE_COUNT
  int split_phases[DIES][$];
  int split_epoch[DIES][$];
  bit [3:0] split_live[DIES][$];
  bit [3:0] split_active[DIES][$];
  int split_polled = 0;
  longint split_marks[$];  // leader frame of each marked pulse of the leader alone
  int split_read_state[DIES];
  int split_read_count[DIES];
  int split_read_phases[DIES];
  int split_read_epoch[DIES];
  bit [3:0] split_read_live[DIES];
  bit [3:0] split_read_active[DIES];

  function automatic real split_period();
    int n;
    n = split_starts.size();
    if (n >= 17) return (split_starts[n-1] - split_starts[n-17]) / 16.0;
    return PERIOD_COUNTS * clock_ns[(split_leader >= 0) ? split_leader : 0];
  endfunction

  task automatic split_read(input int d);
    logic [31:0] status, stack;
    split_read_state[d] = -1;
    split_read_count[d] = -1;
    split_read_phases[d] = -1;
    split_read_epoch[d] = -1;
    split_read_live[d] = '0;
    split_read_active[d] = '0;
    if (die_rst_n[d] !== 1'b1 || die_isolated[d]) return;
    read_reg(d, KVR_REG_STATUS, status);
    read_reg(d, KVR_REG_STACK, stack);
    split_read_state[d] = status[KVR_STATUS_STATE_LSB+:KVR_STATUS_STATE_W];
    split_read_count[d] = stack[KVR_STACK_ACTIVE_COUNT_LSB+:KVR_STACK_ACTIVE_COUNT_W];
    split_read_phases[d] = stack[KVR_STACK_PHASES_LSB+:KVR_STACK_PHASES_W];
    split_read_epoch[d] = stack[KVR_STACK_EPOCH_LSB+:KVR_STACK_EPOCH_W];
    split_read_live[d] = status[KVR_STATUS_LIVE_LSB+:KVR_STATUS_LIVE_W];
    split_read_active[d] = status[KVR_STATUS_ACTIVE_LSB+:KVR_STATUS_ACTIVE_W];
  endtask

  initial begin
    real period, next, start;
    longint seen, number;
    bit predicted;
    wait (setup_done);
    forever begin
      wait (split_watch);
      while (split_watch) begin
        period = split_period();
        next = (split_starts.size() > 0) ? split_starts[$] + period : -1.0;
        seen = leader_frames;
        if (next < 0.0) wait (leader_frames != seen || !split_watch);
        else
          while (leader_frames == seen && $realtime < next + period / 4.0 && split_watch) wait_cycles(1);
        if (!split_watch) break;
        predicted = !(leader_frames != seen && leader_rises.size() > 0);
        start = predicted ? next : leader_rises[$];
        number = predicted ? split_numbers[$] + 1 : leader_frames;
        split_starts.push_back(start);
        split_numbers.push_back(number);
        split_predicted.push_back(predicted);
        while ($realtime < start + period / 2.0) wait_cycles(1);
        for (int d = 0; d < DIES; d++) begin
          fork
            automatic int dd = d;
            split_read(dd);
          join_none
        end
        wait fork;
        for (int d = 0; d < DIES; d++) begin
          split_state[d].push_back(split_read_state[d]);
          split_count[d].push_back(split_read_count[d]);
          split_phases[d].push_back(split_read_phases[d]);
          split_epoch[d].push_back(split_read_epoch[d]);
          split_live[d].push_back(split_read_live[d]);
          split_active[d].push_back(split_read_active[d]);
        end
        split_polled++;
      end
    end
  end

  always @(sync_marks) if (split_watch) split_marks.push_back(sync_fall_frame);

  task automatic split_watch_on();
    split_starts.delete();
    split_numbers.delete();
    split_predicted.delete();
    for (int d = 0; d < DIES; d++) begin
      split_state[d].delete();
      split_count[d].delete();
      split_phases[d].delete();
      split_epoch[d].delete();
      split_live[d].delete();
      split_active[d].delete();
    end
    for (int g = 0; g < PHASES; g++) split_ons[g].delete();
    split_marks.delete();
    split_polled = 0;
    split_record = 1'b1;
    split_watch  = 1'b1;
  endtask

  // Waits until the frames up to the last checked one after the time given
  // and the one after it are read.
  task automatic split_wait_frames_after(input real end_ns);
    longint limit;
    int after;
    limit = g_die[0].cycle + longint'(SPLIT_LAST_FRAME + 8) * FRAME_CYCLES;
    after = 0;
    while (after < SPLIT_LAST_FRAME + 1 && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES / 4);
      after = 0;
      for (int i = 0; i < split_polled; i++) if (split_starts[i] > end_ns) after++;
    end
  endtask

  // MONITOR COUNTS OVER A RUN
  int split_monitor_from[SPLIT_MONITORS];
  int split_differ_from;
  string split_monitor_names[SPLIT_MONITORS] = '{
      "frame_monitor_configuration",
      "frame_monitor_model",
      "shared_slot",
      "register_agreement",
      "shed_agreement",
      "turn_on_without_slot",
      "two_turn_ons_in_a_slot",
      "slot_timing",
      "slot_permutation"
  };

  function automatic int split_monitor_count(input int k);
    case (k)
      0: return config_errors;
      1: return model_errors;
      2: return near_errors;
      3: return agree_errors;
      4: return shed_agree_errors;
      5: return noslot_errors;
      6: return double_errors;
      7: return slot_errors;
      default: return perm_errors;
    endcase
  endfunction

  task automatic split_monitors_start();
    for (int k = 0; k < SPLIT_MONITORS; k++) split_monitor_from[k] = split_monitor_count(k);
    split_differ_from = run_differ;
  endtask

  task automatic split_monitors_check(input string name);
    int total;
    string detail;
    total  = 0;
    detail = "";
    for (int k = 0; k < SPLIT_MONITORS; k++) begin
      report({name, "_monitor_", split_monitor_names[k]}, split_monitor_count(k) - split_monitor_from[k]);
      total += split_monitor_count(k) - split_monitor_from[k];
      detail = {detail, $sformatf(" %s %0d", split_monitor_names[k], split_monitor_count(k) - split_monitor_from[k])};
    end
    report({name, "_monitor_run_dies_differ_polls"}, run_differ - split_differ_from);
    check(total == 0, {name, "_monitors"}, {"errors over the run:", detail});
  endtask

  // SET-UP
  // The dies by index, the two-end lines with the leader at one end, and a
  // first step that measures the long die's pull after its sample.
  task automatic split_prepare(input bit third_with_leader, input bit long_is_b, output bit ready);
    bit placed, pulled;
    bit [DIES-1:0] far;
    real strobe;
    ready = 1'b0;
    check(DIES == 3, "split_dies", $sformatf("%0d dies", DIES));
    poll_all();
    allon_live_total = 0;
    split_leader = -1;
    split_b = -1;
    split_c = -1;
    for (int d = 0; d < DIES; d++) begin
      allon_live_total += $countones(die_live[d]);
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 0 && die_leader[d]) split_leader = d;
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 1 && !die_leader[d]) split_b = d;
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 2 && !die_leader[d]) split_c = d;
    end
    check(split_leader >= 0 && split_b >= 0 && split_c >= 0, "split_indices", $sformatf(
          "leader at index 0 die %0d, die B %0d, third die %0d", split_leader, split_b, split_c));
    if (split_leader < 0 || split_b < 0 || split_c < 0) return;
    split_long = long_is_b ? split_b : split_c;
    far = '0;
    far[split_leader] = 1'b1;
    if (third_with_leader) far[split_c] = 1'b1;
    allon_place_ends(far, far, placed);
    check(placed, "split_placed", $sformatf(
          "DATA and ALERT ends %b (leader's end 1), leader die %0d, die B %0d, third die %0d, ALERT held by die %0d",
          far, split_leader, split_b, split_c, split_long));
    if (!placed) return;

    near_check = 1'b1;
    shed_start(1'b0);
    mark_setup(0);
    if (split_sync_width >= 0) begin
      logic [31:0] lock;
      lock = KVR_LOCK_RESET;
      lock[KVR_LOCK_SYNC_WIDTH_LSB+:KVR_LOCK_SYNC_WIDTH_W] = 8'(split_sync_width);
      for (int d = 0; d < DIES; d++) write_reg(d, KVR_REG_LOCK, lock);
      mark_low_ns = (split_sync_width + split_sync_width / 2) * CLK_NS;
      sync_width_in_use = split_sync_width;
      $display("split: SYNC_WIDTH %0d on every die", split_sync_width);
    end
    allon_limits(split_long, allon_limit);
    strobe = allon_next_strobe(split_long, 40.0 * clock_ns[split_long]);
    allon_step(strobe + 0.5 * clock_ns[split_long], split_long, pulled);
    check(pulled && allon_pull_rise_ns[split_long] >= 0.0, "split_calibration_step", "the long die pulls ALERT");
    if (!pulled) return;
    allon_latency = allon_pull_rise_ns[split_long] - strobe;
    $display("split: die %0d's pull %0.1f cycles after the sample before the step", split_long,
             allon_latency / clock_ns[split_long]);
    mark_rises.delete();
    mark_rise_frames.delete();
    mark_record = 1'b1;
    wait_cycles(20 * FRAME_CYCLES);
    ready = 1'b1;
  endtask

  // DROP FROM THE FULL SET
  // Shedding is on for one leader frame start, so the leader commits one
  // drop, and off again once its CONFIG is delivered.
  task automatic split_drop(output int epoch, output longint switch_frame, output bit ok);
    int first, config_at, go_at, count, active_epoch, active_count;
    longint limit, go_frame;
    first = data_frames.size();
    corner_wait_leader_pull();
    wait_cycles(40);
    mark_program(1'b1);
    epoch = -1;
    count = 0;
    limit = g_die[0].cycle + 400 * FRAME_CYCLES;
    while (epoch < 0 && g_die[0].cycle < limit) begin
      wait_cycles(16);
      if (allon_active_seen(first, active_epoch, active_count)) begin
        epoch = active_epoch;
        count = active_count;
      end
    end
    config_at = -1;
    switch_frame = -1;
    if (epoch >= 0) allon_wait_config(first, epoch, 400, config_at, switch_frame);
    mark_program(1'b0);
    ok = config_at >= 0 && count == allon_live_total - 1;
    check(ok, "split_drop_commit", (config_at >= 0) ? $sformatf(
          "epoch %0d with count %0d of %0d live, F at leader frame %0d", epoch, count, allon_live_total, switch_frame) :
          "no CONFIG after an ACTIVE with a count");
    if (!ok) return;

    go_at = -1;
    go_frame = -1;
    while (go_at < 0 && leader_frames < switch_frame - 2 && leader_die >= 0) begin
      wait_cycles(FRAME_CYCLES);
      go_at = allon_go_of(config_at, epoch);
      if (go_at >= 0) go_frame = leader_frames;
    end
    check(go_at >= 0 && go_frame <= switch_frame - 16, "split_go_before_f", (go_at >= 0) ? $sformatf(
          "GO of epoch %0d delivered by leader frame %0d, %0d frames before F", epoch, go_frame,
          switch_frame - go_frame) : "no GO before F");
  endtask

  // RELEASE AT EACH PIN
  // Offsets from the frame start given, checked against the target at the
  // long die's end and the line delay more at the other.
  task automatic split_releases(input string name, input real frame_start, input real target, output real from_ns);
    real tick, at, expected;
    bit ok;
    string detail;
    tick = clock_ns[split_leader];
    ok = 1'b1;
    detail = "";
    for (int d = 0; d < DIES; d++) begin
      at = (allon_release_at(d) - frame_start) / tick;
      expected = target + ((allon_alert_far[d] == allon_alert_far[split_long]) ? 0.0 : LINE_NS / tick);
      if (!die_isolated[d] && (at - expected > SPLIT_PLACE_LIMIT || expected - at > SPLIT_PLACE_LIMIT)) ok = 1'b0;
      detail = {detail, $sformatf(" die %0d %0.1f (target %0.1f)%s;", d, at, expected,
                                  die_isolated[d] ? " cut off" : "")};
    end
    check(ok, {name, "_release_placed"}, {"ALERT high at the pins, cycles from the leader's frame start:", detail});
    from_ns = -1.0;
    for (int d = 0; d < DIES; d++)
      if (split_span_from[d].size() > 0 && (from_ns < 0.0 || split_span_from[d][$] < from_ns))
        from_ns = split_span_from[d][$];
  endtask

  // RESULT OF A RUN
  // Rows from the frame that holds the start of the all-on to the 24th frame
  // start after its end. A die switches in a frame when it is in RUN and
  // turns a phase on outside its own all-on in the frame, which is taken
  // from half a slot of the full set before its start to as much before the
  // next one. A live phase may miss a frame only while its die skips
  // pulses on a load release.
  function automatic bit split_switching(input int d, input int i, input int p_only);
    real from, to, half;
    half = PERIOD_COUNTS / allon_live_total / 2.0 * clock_ns[split_leader];
    from = split_starts[i] - half;
    to = split_starts[i+1] - half;
    for (int p = 0; p < P; p++) begin
      if (p_only >= 0 && p != p_only) continue;
      for (int k = 0; k < split_ons[d*P+p].size(); k++)
        if (split_ons[d*P+p][k] >= from && split_ons[d*P+p][k] < to && !split_forced(d, split_ons[d*P+p][k]))
          return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit split_any_on(input int d, input int i);
    real from, to, half;
    half = PERIOD_COUNTS / allon_live_total / 2.0 * clock_ns[split_leader];
    from = split_starts[i] - half;
    to = split_starts[i+1] - half;
    for (int p = 0; p < P; p++)
      for (int k = 0; k < split_ons[d*P+p].size(); k++)
        if (split_ons[d*P+p][k] >= from && split_ons[d*P+p][k] < to) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string split_label(input longint number, input longint reference, input string name);
    longint k;
    k = number - reference;
    return $sformatf("%s%s%0d", name, (k < 0) ? "-" : "+", (k < 0) ? -k : k);
  endfunction

  task automatic split_evaluate(input string name, input real from_ns, input real end_ns, input longint reference,
                                input string reference_name, input int drop_epoch);
    int first, after, last, split_frames, full_frames, drop_frames, quiet, skipped, switching_rows, a, n;
    int epoch_frames;
    bit switching[DIES], differ, on_drop, ok;
    string row, split_list, full_list, drop_list, quiet_list, epoch_list;
    first = 0;
    after = -1;
    for (int i = 0; i < split_polled; i++) begin
      if (split_starts[i] <= from_ns) first = i;
      if (after < 0 && split_starts[i] > end_ns) after = i;
    end
    last = after + SPLIT_LAST_FRAME - 1;
    check(after >= 0 && last + 1 < split_polled, {name, "_frames_read"}, $sformatf(
          "%0d frames read, the first after the all-on at %0d", split_polled, after));
    if (after < 0 || last + 1 >= split_polled) return;
    $display("split: all-on from %0.3f us to %0.3f us, frame start 1 after its end is leader frame %0d (%s)",
             from_ns / 1000.0, end_ns / 1000.0, split_numbers[after],
             split_label(split_numbers[after], reference, reference_name));

    split_frames = 0;
    full_frames = 0;
    drop_frames = 0;
    epoch_frames = 0;
    epoch_list = "";
    quiet = 0;
    skipped = 0;
    switching_rows = 0;
    split_list = "";
    full_list = "";
    drop_list = "";
    quiet_list = "";
    for (int i = first; i <= last; i++) begin
      differ = 1'b0;
      on_drop = 1'b0;
      a = -1;
      n = -1;
      row = "";
      for (int d = 0; d < DIES; d++) begin
        switching[d] = split_state[d][i] == KVR_ST_RUN && split_switching(d, i, -1);
        if (switching[d]) begin
          switching_rows++;
          if (a < 0) begin
            a = split_count[d][i];
            n = split_phases[d][i];
          end else if (split_count[d][i] != a || split_phases[d][i] != n) differ = 1'b1;
        end
        if (drop_epoch >= 0 && split_state[d][i] == KVR_ST_RUN && split_epoch[d][i] == drop_epoch) on_drop = 1'b1;
        if (split_state[d][i] < 0) row = {row, $sformatf(" | die %0d cut off", d)};
        else
          row = {
            row,
            $sformatf(
                " | die %0d %s A %0d N %0d epoch %0d active %b %s",
                d,
                (split_state[d][i] == KVR_ST_RUN) ? "RUN" : $sformatf("state %0d", split_state[d][i]),
                split_count[d][i],
                split_phases[d][i],
                split_epoch[d][i],
                split_active[d][i],
                switching[d] ? "switching" : split_any_on(d, i) ? "all-on only" : "off"
            )
          };
      end
      if (differ) begin
        split_frames++;
        split_list = {split_list, " ", split_label(split_numbers[i], reference, reference_name)};
      end
      if (on_drop) begin
        drop_frames++;
        drop_list = {drop_list, " ", split_label(split_numbers[i], reference, reference_name)};
      end

      // the full set from the eighth frame start, in the drop's epoch if one
      // was pending, and every live phase on from the ninth
      if (i >= after + SPLIT_FULL_FRAME - 1) begin
        ok = 1'b1;
        for (int d = 0; d < DIES; d++)
          if (!die_isolated[d] && (split_state[d][i] != KVR_ST_RUN || split_count[d][i] != 0 ||
                                   split_phases[d][i] != allon_live_total))
            ok = 1'b0;
        if (!ok) begin
          full_frames++;
          full_list = {full_list, " ", split_label(split_numbers[i], reference, reference_name)};
        end
        ok = 1'b1;
        for (int d = 0; d < DIES; d++)
          if (drop_epoch >= 0 && split_state[d][i] == KVR_ST_RUN && split_epoch[d][i] != drop_epoch) ok = 1'b0;
        if (!ok) begin
          epoch_frames++;
          epoch_list = {epoch_list, " ", split_label(split_numbers[i], reference, reference_name)};
        end
      end
      if (i >= after + SPLIT_SWITCH_FRAME - 1)
        for (int d = 0; d < DIES; d++)
          for (int p = 0; p < P; p++)
            if (!die_isolated[d] && split_live[d][i][p] && !split_switching(d, i, p) && split_skipped(d, i)) begin
              skipped++;
            end else if (!die_isolated[d] && split_live[d][i][p] && !split_switching(d, i, p)) begin
              quiet++;
              quiet_list = {quiet_list, $sformatf(" %s:%0d.%0d", split_label(split_numbers[i], reference,
                                                                              reference_name), d, p)};
            end
      if (i <= after + SPLIT_PRINT_FRAME - 1)
        $display("split: leader frame %0d (%s, %s)%s%s%s%s", split_numbers[i],
                 split_label(split_numbers[i], reference, reference_name),
                 (i < after) ? "before the end of the all-on" : $sformatf("frame start %0d after the end", i - after + 1),
                 split_predicted[i] ? " (start carried on, no leader)" : "", row, differ ? " | SPLIT" : "",
                 on_drop ? " | DROP IN FORCE" : "");
    end
    report({name, "_frames_checked"}, last - first + 1);
    report({name, "_switching_die_frames"}, switching_rows);
    report({name, "_phase_frames_skipped_on_release"}, skipped);
    check(split_frames == 0, {name, "_one_configuration"}, $sformatf(
          "%0d of %0d frames with dies switching on different A or N:%s", split_frames, last - first + 1, split_list));
    check(full_frames == 0, {name, "_full_set"}, $sformatf(
          "%0d frames from frame start %0d to %0d after the all-on with a die not in RUN at A 0 and N %0d:%s",
          full_frames, SPLIT_FULL_FRAME, SPLIT_LAST_FRAME, allon_live_total, full_list));
    if (drop_epoch >= 0) begin
      report({name, "_frames_on_drop_epoch"}, drop_frames);
      check(epoch_frames == 0, {name, "_drop_overridden"}, $sformatf(
            "%0d frames from frame start %0d to %0d after the all-on with a die in RUN off the drop's epoch %0d:%s",
            epoch_frames, SPLIT_FULL_FRAME, SPLIT_LAST_FRAME, drop_epoch, epoch_list));
    end
    check(quiet == 0, {name, "_phases_switch"}, $sformatf(
          "%0d frames of a live phase with no turn-on, from frame start %0d to %0d after the all-on (frame:die.phase):%s",
          quiet, SPLIT_SWITCH_FRAME, SPLIT_LAST_FRAME, quiet_list));
  endtask

  // The end of the run: the frames after the all-on, their result and the
  // monitors.
  task automatic split_close(input string name, input real from_ns, input longint reference,
                             input string reference_name, input int drop_epoch, input int pulls_before,
                             input int all_ons);
    real end_ns;
    end_ns = split_allon_end();
    split_wait_frames_after(end_ns);
    split_watch  = 1'b0;
    split_record = 1'b0;
    split_evaluate(name, from_ns, end_ns, reference, reference_name, drop_epoch);
    if (all_ons >= 0)
      check(alert_pulls - pulls_before == all_ons, {name, "_all_ons"}, $sformatf(
            "%0d ALERT pulls from the first step, %0d expected", alert_pulls - pulls_before, all_ons));
    else report({name, "_alert_pulls"}, alert_pulls - pulls_before);
    split_monitors_check(name);
    mark_record = 1'b0;
  endtask

  // DROP WITH THE END OF THE ALL-ON NEXT TO F
  // The leader cannot mark (allon_nomark) or is held in reset at its frame
  // start of F (allon_leader_gone). The release reaches the dies at the
  // long die's end +split_release cycles from their frame start of F, and
  // the others a line delay later.
  task automatic run_allon_nomark();
    string name;
    bit gone, ready, ok, pulled, first_ok;
    int epoch, limit_c, pulls;
    longint switch_frame;
    real tick, rise_f, frame_f, target, reset_ns, reset_at, from_ns, first_pull, step_ns;
    gone = scenario == "allon_leader_gone";
    name = gone ? "split_leader_gone" : "split_nomark";
    split_settings();
    split_budget(2 * KVR_COMMIT_LEAD + 800);
    split_prepare(1'b1, split_rev, ready);
    if (!ready) begin
      shed_finish();
      return;
    end
    split_drop(epoch, switch_frame, ok);
    if (!ok) begin
      shed_finish();
      return;
    end

    shed_wait_leader_frame(switch_frame - 3);
    split_monitors_start();
    split_watch_on();
    shed_wait_leader_frame(switch_frame - 1);
    check(leader_frames == switch_frame - 1, {name, "_before_f"}, $sformatf(
          "leader frame %0d reached for F at %0d", leader_frames, switch_frame));
    if (leader_frames != switch_frame - 1) begin
      shed_finish();
      return;
    end
    tick = clock_ns[split_leader];
    rise_f = mark_next_rise(leader_rises[$] + tick);
    frame_f = rise_f - tick;
    target = frame_f + split_release * tick;
    reset_ns = frame_f + split_reset * tick;
    reset_at = -1.0;
    pulls = alert_pulls;
    step_ns = $realtime;
    fork
      allon_step_to(0, target - ALLON_NEAR_NS, split_long, limit_c, pulled);
      if (gone) begin
        if (reset_ns > $realtime) #(reset_ns - $realtime);
        stack_transient = 1'b1;
        reset_die(split_leader, 1'b1);
        reset_at = $realtime;
      end
    join
    first_pull = -1.0;
    for (int d = 0; d < DIES; d++)
      if (allon_pull_rise_ns[d] >= 0.0 && (first_pull < 0.0 || allon_pull_rise_ns[d] < first_pull))
        first_pull = allon_pull_rise_ns[d];
    first_ok = pulled && first_pull >= 0.0 && first_pull <= allon_pull_fall_ns[split_long];
    split_releases(name, frame_f, split_release, from_ns);
    if (gone)
      check(reset_at >= 0.0 && (reset_at - reset_ns) / tick <= 1.0, {name, "_leader_reset_placed"}, $sformatf(
            "leader die %0d held in reset %0.1f cycles from its frame start of F", split_leader,
            (reset_at - frame_f) / tick));
    $display("split: drop of epoch %0d, F at leader frame %0d, long die %0d LIMIT %0d, leader %s", epoch,
             switch_frame, split_long, limit_c, gone ? "held in reset" : $sformatf(
             "at SYNC_WIDTH %0d", sync_width_in_use));
    // Without a leader the followers hold from D to D + 6 while the drop
    // is pending or in force, and the load steps that the hold makes can
    // pull ALERT again, so only the first pull is checked.
    if (gone)
      check(first_ok, {name, "_first_pull"}, $sformatf(
            "the first ALERT pull of the run %0.1f cycles after the step was armed, before die %0d's release",
            (first_pull - step_ns) / tick, split_long));
    split_close(name, from_ns, switch_frame, "F", epoch, pulls, gone ? -1 : 1);
    shed_finish();
  endtask

  // MERGED FALLBACK PULSE IN A TAKE FRAME
  // Every setting at reset, die B and the third die at one end. The third
  // die's SYNC input is cut, so it enters fallback and pulls SYNC at its own
  // frame starts. It holds the all-on, which ends at die B +split_release
  // cycles from its frame start of F. A die in fallback leaves it at the
  // switch of F and sends no pulse there, so its first pulse after F is the
  // one that reaches die B +split_merge cycles after the leader's, less a
  // quarter cycle so that the two overlap.
  task automatic run_allon_merge();
    string name;
    bit ready, ok, pulled;
    int epoch, limit_c, pulls, measured;
    longint switch_frame, limit;
    real tick, rise_f, frame_f, target, from_ns, merged_at;
    logic [31:0] status;
    name = "split_merge";
    split_settings();
    split_budget(2 * KVR_COMMIT_LEAD + 800);
    split_prepare(1'b0, 1'b0, ready);
    if (!ready) begin
      shed_finish();
      return;
    end

    // the third die in fallback, its pull still on the line
    split_merge_mask = '0;
    split_merge_mask[split_c] = 1'b1;
    split_merge_reader = split_b;
    split_merge_on = 1'b1;
    status = '0;
    limit = g_die[0].cycle + 40 * FRAME_CYCLES;
    while (!status[KVR_STATUS_FALLBACK] && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      read_reg(split_c, KVR_REG_STATUS, status);
    end
    check(status[KVR_STATUS_FALLBACK], {name, "_fallback"}, $sformatf(
          "die %0d with its SYNC input cut, STATUS 0x%08h", split_c, status));
    // A die in fallback reads no pulse in a flagged frame, so it holds its
    // phases off from D to D + 6 while it needs the switch.
    shed_hold_allowed[split_c] = 1'b1;
    wait_cycles(16 * FRAME_CYCLES);

    split_drop(epoch, switch_frame, ok);
    if (!ok) begin
      shed_finish();
      return;
    end
    shed_wait_leader_frame(switch_frame - 3);
    split_monitors_start();
    split_watch_on();
    shed_wait_leader_frame(switch_frame - 1);
    check(leader_frames == switch_frame - 1, {name, "_before_f"}, $sformatf(
          "leader frame %0d reached for F at %0d", leader_frames, switch_frame));
    if (leader_frames != switch_frame - 1) begin
      shed_finish();
      return;
    end
    tick = clock_ns[split_leader];
    rise_f = mark_next_rise(leader_rises[$] + tick);
    frame_f = rise_f - tick;
    target = frame_f + split_release * tick;
    pulls = alert_pulls;
    allon_step_to(0, target - ALLON_NEAR_NS, split_long, limit_c, pulled);
    split_releases(name, frame_f, split_release, from_ns);

    // the merged pulse
    shed_wait_leader_frame(switch_frame);
    wait_cycles(FRAME_CYCLES / 2);
    split_merge_missed = 1'b0;
    split_merge_start = -1.0;
    split_merge_ref = -1.0;
    split_merge_armed = 1'b1;
    limit = g_die[0].cycle + 8 * FRAME_CYCLES;
    while (split_merge_armed && g_die[0].cycle < limit) wait_cycles(4);
    wait_cycles(FRAME_CYCLES);
    measured = -1;
    merged_at = -1.0;
    foreach (split_low_at[i])
      if (split_merge_ref >= 0.0 && split_low_at[i] >= split_merge_ref + LINE_NS - 4.0 * tick &&
          split_low_at[i] <= split_merge_ref + LINE_NS + 4.0 * tick) begin
        measured = split_low_cycles[i];
        merged_at = split_low_at[i];
      end
    check(split_merge_start >= 0.0 && !split_merge_missed, {name, "_merge_placed"}, (split_merge_start >= 0.0) ?
          $sformatf("first pulse of die %0d after F at leader frame %0d (%s), %0.1f cycles from the leader's pull%s",
                    split_c, split_merge_frame, split_label(split_merge_frame, switch_frame, "F"),
                    (split_merge_start - split_merge_ref) / tick,
                    split_merge_missed ? ", too late to reach die B at the time" : "") :
          $sformatf("no pulse of die %0d in 8 frames from F", split_c));
    check(measured >= 2 * sync_width_in_use - 1 && measured <= 2 * sync_width_in_use + 1, {name, "_merged_low_time"},
          $sformatf("SYNC low for %0d cycles of die B from %0.1f cycles after the leader's pull of leader frame %0d",
                    measured, (merged_at - split_merge_ref) / tick, split_merge_frame));
    read_reg(split_c, KVR_REG_STATUS, status);
    check(status[KVR_STATUS_FALLBACK], {name, "_still_fallback"}, $sformatf("die %0d STATUS 0x%08h", split_c, status));
    $display("split: drop of epoch %0d, F at leader frame %0d, long die %0d LIMIT %0d, merged pulse at leader frame %0d",
             epoch, switch_frame, split_long, limit_c, split_merge_frame);
    split_close(name, from_ns, switch_frame, "F", epoch, pulls, 1);
    shed_hold_allowed[split_c] = 1'b0;
    shed_finish();
  endtask

  // SECOND ALL-ON AT THE LEADER'S MARK FRAME
  // With A 10 in force die B holds the first all-on, which ends at count
  // +split_first_end of frame D - 1 at its pin, so every die is due and the
  // leader marks at its first frame start after its own end of the all-on. Die B then starts a second all-on of its own from
  // injected error samples, one inside the window that arms its detector
  // and the next ones beyond it, +split_second_fall cycles from its frame
  // start D, and holds ALERT for +split_second_cycles. The other dies sense
  // no step before ALERT reaches them a line delay later, when a load step
  // of +split_second_amps a phase comes on to take up the current that the
  // all-on adds. Frame D is chosen so that die B's sample grid puts its pull
  // at that time.
  // Die B's all-on need only cover count 48 of its frame D (capture window
  // and 16), so that frame is not due. An all-on of 1,200 cycles, every
  // phase forced on for 2.8 us, latched OV and UV on every die of this
  // plant, so the lines hold it for 100 cycles.
  task automatic run_allon_second();
    string name;
    bit ready, reached, pulled;
    int limit_c, pulls, best_k, shed_target;
    longint frame_d, limit, mark_first, mark_last;
    real release_l;
    real tick, tick_b, latency_b, at, best_error, error, sample, frame_start, target, from_ns, pull_at;
    real strobe_period, second_start;
    bit counts_ok;
    string detail;
    name = (split_second_fall > 0.0) ? "split_second_late" : "split_second";
    split_settings();
    split_budget(5 * KVR_COMMIT_LEAD + 1200);
    split_prepare(1'b1, 1'b1, ready);
    if (!ready) begin
      shed_finish();
      return;
    end
    latency_b = allon_latency;
    shed_target = allon_live_total - 2;
    corner_shed_to(shed_target, reached);
    shed_wait_frames(16);
    counts_ok = 1'b1;
    detail = "";
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] != KVR_ST_RUN || shed_count[d] != shed_target) counts_ok = 1'b0;
      detail = {detail, $sformatf(" die %0d A %0d N %0d;", d, shed_count[d], die_phases[d])};
    end
    check(reached && counts_ok, {name, "_shed_in_force"}, {$sformatf("A %0d expected:", shed_target), detail});
    if (!reached || !counts_ok) begin
      shed_finish();
      return;
    end

    // frame D: die B's pull, a sample period after the two injected samples
    // beyond the window, at the fall given
    tick = clock_ns[split_leader];
    tick_b = clock_ns[split_b];
    strobe_period = ALLON_STROBE_CYCLES * tick_b;
    best_k = -1;
    best_error = 1.0e9;
    // Frame lengths repeat with the 16 frames of the dither cycle.
    at = mark_rises[$];
    for (int k = 1; k <= 70; k++) begin
      at += mark_rises[mark_rises.size()-16+(k-1)%16] - mark_rises[mark_rises.size()-17+(k-1)%16];
      if (k < 8) continue;
      target = at - tick + split_second_fall * tick - ALLON_NEAR_NS - latency_b;
      sample = allon_strobe_ns[split_b] + $floor((target - allon_strobe_ns[split_b]) / strobe_period + 0.5) *
          strobe_period;
      error = (sample - target) / tick_b;
      if ((error < 0.0 ? -error : error) < (best_error < 0.0 ? -best_error : best_error)) begin
        best_error = error;
        best_k = k;
      end
    end
    frame_d = mark_rise_frames[$] + best_k;
    $display("split: frame D is leader frame %0d, die B's sample grid %0.2f cycles from the fall's target", frame_d,
             best_error);

    shed_wait_leader_frame(frame_d - 4);
    split_monitors_start();
    split_watch_on();
    shed_wait_leader_frame(frame_d - 2);
    check(leader_frames == frame_d - 2, {name, "_before_d"}, $sformatf(
          "leader frame %0d reached for D at %0d", leader_frames, frame_d));
    if (leader_frames != frame_d - 2) begin
      shed_finish();
      return;
    end

    // first all-on
    at = mark_next_rise(leader_rises[$] + tick);
    frame_start = at - tick;
    pulls = alert_pulls;
    allon_step_to(0, frame_start + split_first_end * tick - ALLON_NEAR_NS, split_b, limit_c, pulled);
    split_releases({name, "_first"}, frame_start, split_first_end, from_ns);
    release_l = -1.0;
    foreach (split_span_to[split_leader][k])
      if (release_l < 0.0 && split_span_to[split_leader][k] > from_ns) release_l = split_span_to[split_leader][k];
    write_reg(split_b, KVR_REG_STEP_CTRL, (32'h400 << 16) | split_second_cycles);

    // second all-on
    shed_wait_leader_frame(frame_d - 1);
    frame_start = mark_next_rise(leader_rises[$] + tick) - tick;
    target = frame_start + split_second_fall * tick - ALLON_NEAR_NS - latency_b;
    sample = allon_strobe_ns[split_b];
    while (sample < target - 0.5 * strobe_period) sample += strobe_period;
    while ($realtime < sample - strobe_period + 4.0 * tick_b) wait_cycles(1);
    second_start = $realtime;
    fork
      begin
        inject_verr(split_b, SPLIT_ERROR_LOW);
        inject_verr(split_b, SPLIT_ERROR_HIGH);
        inject_verr(split_b, SPLIT_ERROR_HIGH);
        limit = g_die[0].cycle + split_second_cycles + 64;
        while (!(allon_pull_rise_ns[split_b] > second_start && allon_pull_fall_ns[split_b] > allon_pull_rise_ns[split_b])
               && g_die[0].cycle < limit)
          inject_verr(split_b, SPLIT_ERROR_HIGH);
      end
      if (split_second_amps > 0.0) begin
        while ($realtime < frame_start + (split_second_fall + LINE_NS / tick) * tick) wait_cycles(1);
        u_plant.set_load_current(split_second_amps * PHASES, split_second_slew);
      end
    join
    if (split_second_amps > 0.0) u_plant.set_load_current(0.0, allon_slew);
    limit = g_die[0].cycle + 8 * FRAME_CYCLES;
    while ((alert_low || allon_alert_at_far !== 1'b1 || allon_alert_at_near !== 1'b1) && g_die[0].cycle < limit)
      wait_cycles(1);
    pull_at = (allon_pull_rise_ns[split_b] - frame_start) / tick;
    check(pull_at - (split_second_fall - ALLON_NEAR_NS / tick) <= SPLIT_PLACE_LIMIT &&
          (split_second_fall - ALLON_NEAR_NS / tick) - pull_at <= SPLIT_PLACE_LIMIT, {name, "_second_fall_placed"},
          $sformatf(
          "die B pulled ALERT %0.1f cycles from the leader's frame start D for %0.1f cycles, target %0.1f; others see it %0.1f cycles later",
          pull_at, (allon_pull_fall_ns[split_b] - allon_pull_rise_ns[split_b]) / tick_b, split_second_fall,
          LINE_NS / tick));
    allon_frame_after(release_l, 0.0, ALLON_DUE_AFTER * tick, mark_first, mark_last);
    check(split_marks.size() > 0 && split_marks[0] >= mark_first && split_marks[0] <= mark_last,
          {name, "_mark_when_due"}, $sformatf(
          "%0d marked SYNC pulses of the leader alone, the first at leader frame %0d (%s), expected at the first frame start after the leader's first end of an all-on from the step, %0d to %0d (%s to %s)",
          split_marks.size(), (split_marks.size() > 0) ? split_marks[0] : -1,
          split_label((split_marks.size() > 0) ? split_marks[0] : -1, frame_d, "D"), mark_first, mark_last,
          split_label(mark_first, frame_d, "D"), split_label(mark_last, frame_d, "D")));
    $display("split: A %0d in force, D at leader frame %0d, first all-on LIMIT %0d, second all-on %0d cycles",
             shed_target, frame_d, limit_c, split_second_cycles);
    split_close(name, from_ns, frame_d, "D", -1, pulls, 2);
    shed_finish();
  endtask

  // DISPATCH
  task automatic run_split_scenario(output bit handled);
    handled = 1'b1;
    case (scenario)
      "allon_nomark", "allon_leader_gone": run_allon_nomark();
      "allon_merge": run_allon_merge();
      "allon_second": run_allon_second();
      default: handled = 1'b0;
    endcase
  endtask
