  // DROP COMMIT PENDING ACROSS THE END OF AN ALL-ON
  // Three dies with the leader at one end of DATA and ALERT and the other
  // two at the far end. The leader starts a drop from the full set, and a
  // load step makes the third die hold ALERT until its STEP_CTRL.LIMIT
  // ends, so that the release reaches the dies at a chosen offset from the
  // delivery of the drop's CONFIG. Offsets are in cycles, from the end of
  // the CONFIG's error window at die B's pin to the release at that pin,
  // one drop for each offset of the list.
  // With +allon_rev the leader and die B share the DATA end, and the
  // leader and the third die the ALERT end, so the release reaches die B
  // after the leader while the CONFIG reaches both together.
  localparam real ALLON_NEAR_NS = 0.5;  // between dies at one end
  localparam int ALLON_OTHER_LIMIT = 16;  // STEP_CTRL.LIMIT of the leader and die B
  localparam int ALLON_STROBE_CYCLES = 16;  // error sample period
  // The order of a die's end of the all-on and its delivery of the CONFIG
  // is taken as known only outside this band of the release offset at its
  // pin. The band covers the synchronizers of both lines, the all-on
  // register, the receiver's timing of the error window and the clock phase.
  localparam real ALLON_BEFORE = 6.0;  // release this late or later: CONFIG held at the end
  localparam real ALLON_AFTER = -4.0;  // this early or earlier: not held

  real allon_offsets[$];  // +allon_offsets=A,B,...
  int  allon_limit = 48;  // least STEP_CTRL.LIMIT of the third die
  real allon_amps = 20.0;  // a phase, added by the load step
  real allon_slew = 0.05;  // A/ns, back to the light load from the third die's release
  bit  allon_rev = 1'b0;

  // LINE PLACEMENT
  bit allon_placed = 1'b0;
  bit [DIES-1:0] allon_data_far = '0;  // at the leader's end of DATA
  bit [DIES-1:0] allon_alert_far = '0;

  wire [DIES-1:0] allon_data_pull_far = allon_placed ? die_data_pull & allon_data_far : '0;
  wire [DIES-1:0] allon_data_pull_near = allon_placed ? die_data_pull & ~allon_data_far : '0;
  wire [DIES-1:0] allon_alert_pull_far = allon_placed ? die_alert_pull & allon_alert_far : '0;
  wire [DIES-1:0] allon_alert_pull_near = allon_placed ? die_alert_pull & ~allon_alert_far : '0;
  wire allon_data_ff, allon_data_fn, allon_data_nn, allon_data_nf;
  wire allon_alert_ff, allon_alert_fn, allon_alert_nn, allon_alert_nf;

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(ALLON_NEAR_NS)
  ) u_allon_data_ff (
      .pull(allon_data_pull_far),
      .line(allon_data_ff)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(DATA_LINE_NS)
  ) u_allon_data_fn (
      .pull(allon_data_pull_far),
      .line(allon_data_fn)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(ALLON_NEAR_NS)
  ) u_allon_data_nn (
      .pull(allon_data_pull_near),
      .line(allon_data_nn)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(DATA_LINE_NS)
  ) u_allon_data_nf (
      .pull(allon_data_pull_near),
      .line(allon_data_nf)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(ALLON_NEAR_NS)
  ) u_allon_alert_ff (
      .pull(allon_alert_pull_far),
      .line(allon_alert_ff)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(LINE_NS)
  ) u_allon_alert_fn (
      .pull(allon_alert_pull_far),
      .line(allon_alert_fn)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(ALLON_NEAR_NS)
  ) u_allon_alert_nn (
      .pull(allon_alert_pull_near),
      .line(allon_alert_nn)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(LINE_NS)
  ) u_allon_alert_nf (
      .pull(allon_alert_pull_near),
      .line(allon_alert_nf)
  );

  wire allon_data_at_far = allon_data_ff & allon_data_nf;
  wire allon_data_at_near = allon_data_nn & allon_data_fn;
  wire allon_alert_at_far = allon_alert_ff & allon_alert_nf;
  wire allon_alert_at_near = allon_alert_nn & allon_alert_fn;

  // PINS AND EDGES
  // The testbench's own DATA and ALERT lines keep every die a line delay
  // from every puller, and its monitors keep reading them. Once placed, a
  // die's inputs are forced to the view at its end.
  real allon_strobe_ns[DIES];  // last error sample of each die
  real allon_pull_rise_ns[DIES];  // ALERT pull edges of the current all-on
  real allon_pull_fall_ns[DIES];

  for (genvar ad = 0; ad < DIES; ad++) begin : g_allon_pin
    wire data_at = allon_data_far[ad] ? allon_data_at_far : allon_data_at_near;
    wire alert_at = allon_alert_far[ad] ? allon_alert_at_far : allon_alert_at_near;

    initial begin
      wait (allon_placed);
      force g_die[ad].data_in = data_at;
      force g_die[ad].alert_in = alert_at;
    end

    always @(posedge g_die[ad].verr_valid) allon_strobe_ns[ad] = $realtime;
    always @(posedge die_alert_pull[ad]) allon_pull_rise_ns[ad] = $realtime;
    always @(negedge die_alert_pull[ad]) allon_pull_fall_ns[ad] = $realtime;
  end

  // Start fall of the latest frame on the testbench's DATA line.
  real allon_data_rise_ns = 0.0;
  real allon_frame_fall_ns = -1.0;

  always @(posedge data_line) allon_data_rise_ns = $realtime;
  always @(negedge data_line)
    if ($realtime - allon_data_rise_ns >= 2.0 * bit_cycles * CLK_NS) allon_frame_fall_ns = $realtime;

  function automatic real allon_data_delay(input int from, input int to);
    return (allon_data_far[from] == allon_data_far[to]) ? ALLON_NEAR_NS : DATA_LINE_NS;
  endfunction

  function automatic real allon_alert_delay(input int from, input int to);
    return (allon_alert_far[from] == allon_alert_far[to]) ? ALLON_NEAR_NS : LINE_NS;
  endfunction

  // ALERT high again at a die's pin, from the pull edges of the all-on.
  function automatic real allon_release_at(input int d);
    real at;
    at = -1.0;
    for (int e = 0; e < DIES; e++)
      if (allon_pull_fall_ns[e] >= 0.0 && allon_pull_fall_ns[e] + allon_alert_delay(e, d) > at)
        at = allon_pull_fall_ns[e] + allon_alert_delay(e, d);
    return at;
  endfunction

  // PLACEMENT
  // The inputs move over while DATA and ALERT are idle at every view, so
  // no die sees an edge that its own end did not carry. A drop of the near
  // line can move them again between drops.
  task automatic allon_place(input int leader, input int die_b, input int die_c, output bit placed);
    bit [DIES-1:0] data_far, alert_far;
    data_far = '0;
    alert_far = '0;
    data_far[leader] = 1'b1;
    alert_far[leader] = 1'b1;
    if (allon_rev) begin
      data_far[die_b]  = 1'b1;
      alert_far[die_c] = 1'b1;
    end
    allon_place_ends(data_far, alert_far, placed);
    $display("allon: DATA ends %b, ALERT ends %b (leader's end 1), leader die %0d, die B %0d, third die %0d",
             allon_data_far, allon_alert_far, leader, die_b, die_c);
  endtask

  task automatic allon_place_ends(input bit [DIES-1:0] data_far, input bit [DIES-1:0] alert_far, output bit placed);
    longint limit;
    limit  = g_die[0].cycle + 20 * FRAME_CYCLES;
    placed = 1'b0;
    while (!placed && g_die[0].cycle < limit) begin
      wait_cycles(1);
      if (die_data_pull == '0 && die_alert_pull == '0 && data_line === 1'b1 && alert_line === 1'b1 &&
          u_data_decoder.bit_index < 0 && $realtime - allon_data_rise_ns > 4.0 * bit_cycles * CLK_NS) begin
        allon_data_far = data_far;
        allon_alert_far = alert_far;
        allon_placed = 1'b1;
        placed = 1'b1;
      end
    end
  endtask

  task automatic allon_limits(input int die_c, input int limit);
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        write_reg(dd, KVR_REG_STEP_CTRL, (32'h400 << 16) | ((dd == die_c) ? limit : ALLON_OTHER_LIMIT));
      join_none
    end
    wait fork;
  endtask

  // LOAD STEP
  // The step comes half a cycle after an error sample of the third die, so
  // its pull rises a fixed time later. The step stays until the third die
  // releases ALERT and then ramps back to light.
  task automatic allon_step(input real at, input int die_c, output bit pulled);
    longint limit;
    for (int d = 0; d < DIES; d++) begin
      allon_pull_rise_ns[d] = -1.0;
      allon_pull_fall_ns[d] = -1.0;
    end
    if (at > $realtime) #(at - $realtime);
    u_plant.set_load_current(allon_amps * PHASES);
    limit = g_die[0].cycle + 4000;
    while (!alert_low && g_die[0].cycle < limit) wait_cycles(1);
    pulled = alert_low;
    limit  = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (allon_pull_fall_ns[die_c] < 0.0 && g_die[0].cycle < limit) wait_cycles(1);
    u_plant.set_load_current(0.0, allon_slew);
    while ((alert_low || allon_alert_at_far !== 1'b1 || allon_alert_at_near !== 1'b1) &&
           g_die[0].cycle < limit)
      wait_cycles(1);
  endtask

  // The first error sample of a die at least a margin from now.
  function automatic real allon_next_strobe(input int d, input real margin);
    real at, period;
    period = ALLON_STROBE_CYCLES * clock_ns[d];
    at = allon_strobe_ns[d];
    while (at < $realtime + margin) at += period;
    return at;
  endfunction

  // RESULTS OF THE SWEEP
  int allon_runs = 0;
  int allon_before_runs = 0;  // leader's order known to be before, from its pin
  int allon_after_runs = 0;
  int allon_mixed_runs[2];  // by the other die's nominal side of F, 1 after with the leader before
  int allon_release_errors = 0;
  int allon_pull_errors = 0;  // runs with more than one ALERT pull
  bit allon_held_run = 1'b0;  // no mark, so every die holds a frame at D + 5
  int allon_held_runs = 0;
  int allon_held_pulls = 0;  // of those, runs with more than one ALERT pull
  string allon_pull_list = "";
  real allon_latency = -1.0;  // from the sample before the step to the third die's pull

  // WATCH OF ONE DROP
  // With the full set in force every live phase of a die in RUN is active,
  // so a die that holds its phases off after a wait shows fewer.
  bit allon_watch = 1'b0;
  int allon_live_total = 0;
  int allon_hold_polls = 0;
  longint allon_hold_frames[$];  // leader frame of each poll with a die held
  longint allon_mark_frames[$];  // leader frame of each marked pulse

  always @(shed_polls)
    if (allon_watch)
      for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN && shed_count[d] == 0 && die_phases[d] == allon_live_total &&
          die_active[d] != die_live[d]) begin
        allon_hold_polls++;
        allon_hold_frames.push_back(leader_frames);
        if (allon_hold_polls <= REPORT_LIMIT)
          $display("allon: die %0d active %b of live %b with the full set in force, leader frame %0d", d,
                   die_active[d], die_live[d], leader_frames);
        break;
      end

  always @(sync_marks) if (allon_watch) allon_mark_frames.push_back(sync_fall_frame);

  // Every die in RUN on the epoch (any one epoch if negative), with the
  // shed count and N given.
  function automatic bit allon_every_die(input int epoch, input int count, input int n, output string detail);
    bit ok;
    int first_epoch;
    ok = 1'b1;
    first_epoch = epoch;
    detail = "";
    for (int d = 0; d < DIES; d++) begin
      if (first_epoch < 0) first_epoch = shed_epoch[d];
      if (die_state[d] != KVR_ST_RUN || shed_epoch[d] != first_epoch || shed_count[d] != count ||
          die_phases[d] != n)
        ok = 1'b0;
      detail = {
        detail, $sformatf(" die %0d epoch %0d count %0d N %0d;", d, shed_epoch[d], shed_count[d], die_phases[d])
      };
    end
    return ok;
  endfunction

  // The drop's CONFIG as delivered, and its F as a leader frame count.
  task automatic allon_wait_config(input int first, input int epoch, input int frames, output int config_at,
                                   output longint switch_frame);
    longint limit;
    int distance;
    config_at = -1;
    switch_frame = -1;
    limit = g_die[0].cycle + frames * FRAME_CYCLES;
    while (config_at < 0 && g_die[0].cycle < limit) begin
      wait_cycles(16);
      for (int i = first; i < data_frames.size() && config_at < 0; i++)
      if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_CONFIG &&
          data_frames[i].id[4:0] == epoch && !data_frames[i].payload[KVR_PL_CONFIG_GO]) begin
        config_at = i;
        distance = (int'({data_frames[i].payload[KVR_PL_CONFIG_FRAME_LSB+:7], 3'b000}) - shed_ref_number) & 1023;
        switch_frame = shed_ref_leader + distance;
      end
    end
  endtask

  // The drop's ACTIVE from the frame given, with its epoch and count.
  function automatic bit allon_active_seen(input int first, output int epoch, output int count);
    for (int i = first; i < data_frames.size(); i++)
    if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_ACTIVE &&
        data_frames[i].payload[KVR_PL_ACTIVE_COUNT_LSB+:6] != 0) begin
      epoch = data_frames[i].id[4:0];
      count = data_frames[i].payload[KVR_PL_ACTIVE_COUNT_LSB+:6];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The GO of the epoch after the frame given, or -1.
  function automatic int allon_go_of(input int first, input int epoch);
    for (int i = first; i < data_frames.size(); i++)
    if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_CONFIG &&
        data_frames[i].id[4:0] == epoch && data_frames[i].payload[KVR_PL_CONFIG_GO])
      return i;
    return -1;
  endfunction

  // Step and STEP_CTRL.LIMIT that put the third die's pull fall at the
  // time given.
  task automatic allon_step_to(input int run, input real fall_target, input int die_c, output int limit_c,
                               output bit pulled);
    real tick_c, strobe;
    tick_c = clock_ns[die_c];
    pulled = 1'b0;
    strobe = allon_next_strobe(die_c, 40.0 * tick_c);
    while (fall_target - (strobe + allon_latency) >= (allon_limit + ALLON_STROBE_CYCLES) * tick_c)
      strobe += ALLON_STROBE_CYCLES * tick_c;
    limit_c = $rtoi((fall_target - (strobe + allon_latency)) / tick_c + 0.5);
    if (limit_c < allon_limit) begin
      check(1'b0, $sformatf("allon_run%0d_target_reached", run), $sformatf(
            "STEP_CTRL.LIMIT of %0d needed, below %0d", limit_c, allon_limit));
      return;
    end
    allon_limits(die_c, limit_c);
    allon_step(strobe + 0.5 * tick_c, die_c, pulled);
    check(pulled, $sformatf("allon_run%0d_all_on", run), "ALERT pulled after the load step");
    if (allon_pull_rise_ns[die_c] >= 0.0) allon_latency = allon_pull_rise_ns[die_c] - strobe;
  endtask

  // Monitor counts at the start of a drop.
  int allon_differ_before, allon_config_before, allon_model_before, allon_pulls_before, allon_marks_before;
  int allon_holds_before;

  task automatic allon_counts_start();
    allon_differ_before = run_differ;
    allon_config_before = config_errors;
    allon_model_before = model_errors;
    allon_pulls_before = alert_pulls;
    allon_marks_before = sync_marks;
    allon_holds_before = allon_hold_polls;
    allon_hold_frames.delete();
    allon_mark_frames.delete();
    allon_held_run = 1'b0;
    allon_watch = 1'b1;
  endtask

  task automatic allon_monitor_check(input int run);
    check(run_differ == allon_differ_before && config_errors == allon_config_before &&
          model_errors == allon_model_before, $sformatf("allon_run%0d_monitor", run), $sformatf(
          "%0d polls with dies in RUN on different epochs or N, %0d with switching dies apart or sharing a slot, %0d off the stack model",
          run_differ - allon_differ_before,
          config_errors - allon_config_before,
          model_errors - allon_model_before
          ));
    if (alert_pulls - allon_pulls_before != 1 && !allon_held_run) begin
      allon_pull_errors++;
      allon_pull_list = {allon_pull_list, $sformatf(" %0d", run)};
    end
    if (allon_held_run) begin
      allon_held_runs++;
      if (alert_pulls - allon_pulls_before != 1) allon_held_pulls++;
    end
  endtask

  // Polls with a die holding live phases off under the full set are
  // allowed only in the leader frames given (none if from is above to).
  task automatic allon_hold_check(input int run, input longint from, input longint to);
    int outside;
    string frames;
    outside = 0;
    frames  = "";
    foreach (allon_hold_frames[i]) begin
      frames = {frames, $sformatf(" %0d", allon_hold_frames[i])};
      if (allon_hold_frames[i] < from || allon_hold_frames[i] > to) outside++;
    end
    report($sformatf("allon_run%0d_hold_polls", run), allon_hold_polls - allon_holds_before);
    check(outside == 0, $sformatf("allon_run%0d_hold", run), (from <= to) ? $sformatf(
          "%0d of %0d polls with a die holding live phases off outside leader frames %0d to %0d, at leader frames%s",
          outside, allon_hold_polls - allon_holds_before, from, to, frames) : $sformatf(
          "%0d polls with a die holding live phases off after a mark, at leader frames%s", outside, frames));
  endtask

  // D of the leader for an end of the all-on at the time given: the first
  // frame start after it, or the second when it lies after count
  // capture_window + line_delay + 16 of the leader's frame.
  function automatic longint allon_d_of(input real at, input int window);
    real tick;
    longint d;
    tick = clock_ns[leader_die >= 0 ? leader_die : 0];
    d = -1;
    for (int i = mark_rises.size() - 1; i >= 0 && d < 0; i--)
      if (mark_rises[i] - tick <= at)
        d = mark_rise_frames[i] + (((at - (mark_rises[i] - tick)) / tick > window) ? 2 : 1);
    return d;
  endfunction

  // First and last leader frame whose start may follow the time given,
  // with a band of uncertainty either side of it.
  function automatic void allon_frame_after(input real at, input real early, input real late, output longint first,
                                            output longint last);
    real tick;
    tick  = clock_ns[leader_die >= 0 ? leader_die : 0];
    first = -1;
    last  = -1;
    foreach (mark_rises[i]) begin
      if (first < 0 && mark_rises[i] - tick > at - early) first = mark_rise_frames[i];
      if (last < 0 && mark_rises[i] - tick > at + late) last = mark_rise_frames[i];
    end
  endfunction

  // ONE DROP WITH F FAR FROM THE ALL-ON
  // The full set is in force at the end of the all-on and F is a commit lead
  // later. Every die is due and needs the switch from the drop's CONFIG, so
  // the leader marks at its first frame start after its end of the all-on
  // at which the drop's GO has gone out, if that is before its D + 5.
  // Otherwise no mark comes, and the dies hold at D + 5 and switch at D + 6.
  // Either way the drop is overridden, so at F every die takes its epoch at
  // A 0 with the full set, and the leader then commits the full set.
  localparam real ALLON_DUE_AFTER = 8.0;  // cycles from the release at the leader's pin to its due flag
  localparam real ALLON_GO_BAND = 4.0;  // bits either side of the GO's end at the decoder
  task automatic allon_run(input int run, input real offset, input int leader, input int die_b, input int die_c,
                           output bit go_on);
    int first, live, epoch, drop_count, config_at, go_at, limit_c, full_epoch, marks, active_epoch, active_count;
    longint limit, switch_frame, switched_at, due_first, due_last, go_first, go_last, mark_first, mark_last;
    longint mark_frame, d_first, d_last;
    int window;
    logic [31:0] lock;
    real tick, start_at, wend_b, wend_l, target, release_b, release_l, offset_b, offset_l, go_ns;
    bit found, pulled, ok, settled, held_l, free_l;
    string detail, leader_order;
    go_on = 1'b0;
    tick = clock_ns[leader];
    live = allon_live_total;
    first = data_frames.size();
    full_epoch = shed_epoch[leader];
    allon_counts_start();
    mark_rises.delete();
    mark_rise_frames.delete();
    mark_record = 1'b1;

    // drop asked at the next leader frame start
    corner_wait_leader_pull();
    wait_cycles(40);
    mark_program(1'b1);

    // the drop's ACTIVE, then its CONFIG under way on DATA
    epoch = -1;
    found = 1'b0;
    limit = g_die[0].cycle + 24 * FRAME_CYCLES;
    while (!found && g_die[0].cycle < limit) begin
      wait_cycles(2);
      if (epoch < 0 && allon_active_seen(first, active_epoch, active_count)) begin
        epoch = active_epoch;
        drop_count = active_count;
      end
      found = epoch >= 0 && u_data_decoder.bit_index >= 6 && u_data_decoder.bit_index < 12 &&
          u_data_decoder.type_seen == KVR_FT_CONFIG;
    end
    check(found && drop_count == live - 1, $sformatf("allon_run%0d_drop_commit", run), found ? $sformatf(
          "ACTIVE of epoch %0d with count %0d, CONFIG under way", epoch, drop_count) : "no CONFIG after an ACTIVE with a count");
    if (!found) return;
    start_at = allon_frame_fall_ns - DATA_LINE_NS;  // the leader's pull
    wend_l = start_at + allon_data_delay(leader, leader) + (KVR_FRAME_BITS + KVR_ERR_WINDOW_BITS) * bit_cycles * tick;
    wend_b = start_at + allon_data_delay(leader, die_b) + (KVR_FRAME_BITS + KVR_ERR_WINDOW_BITS) * bit_cycles * tick;

    // step and limit, so that the third die's pull falls at the target
    target = wend_b + offset * tick;
    allon_step_to(run, target - allon_alert_delay(die_c, die_b), die_c, limit_c, pulled);
    if (!pulled) return;
    release_b = allon_release_at(die_b);
    release_l = allon_release_at(leader);
    offset_b = (release_b - wend_b) / tick;
    offset_l = (release_l - wend_l) / tick;
    if (release_b != allon_pull_fall_ns[die_c] + allon_alert_delay(die_c, die_b) ||
        release_l != allon_pull_fall_ns[die_c] + allon_alert_delay(die_c, leader)) begin
      allon_release_errors++;
      $display("allon run %0d: ALERT released last by another die than the third", run);
    end

    // the CONFIG as delivered, and its F
    allon_wait_config(first, epoch, 8, config_at, switch_frame);
    check(config_at >= 0 && data_frames[config_at].id[7:5] == die_index[leader] &&
          mark_decoder_ns(data_frames[config_at].start_cycle) <= allon_frame_fall_ns + 2.0 * clock_ns[0],
          $sformatf("allon_run%0d_config", run), (config_at >= 0) ? $sformatf(
          "CONFIG of epoch %0d from index %0d", epoch, data_frames[config_at].id[7:5]) : "no CONFIG delivered");
    if (config_at < 0) return;
    mark_program(1'b0);

    // order at the leader, for the coverage of both sides
    held_l = offset_l >= ALLON_BEFORE;
    free_l = offset_l <= ALLON_AFTER;
    leader_order = held_l ? "read back before its end" : free_l ? "read back after its end" : "order not known at the pins";
    if (held_l) allon_before_runs++;
    if (free_l) allon_after_runs++;
    $display(
        "allon run %0d: target %0.1f, ALERT high at die B's pin %0.1f cycles and at the leader's %0.1f cycles from the CONFIG's window end there; third die LIMIT %0d, pull %0.1f cycles after its sample; leader %s",
        run, offset, offset_b, offset_l, limit_c, allon_latency / clock_ns[die_c], leader_order);

    // the mark, or the hold at D + 5 without one
    go_at = -1;
    limit = g_die[0].cycle + 16 * FRAME_CYCLES;
    while (go_at < 0 && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES / 4);
      go_at = allon_go_of(config_at, epoch);
    end
    go_ns = (go_at >= 0) ? data_frame_ns[go_at] : $realtime;
    wait_cycles(10 * FRAME_CYCLES);
    allon_frame_after(release_l, 0.0, ALLON_DUE_AFTER * tick, due_first, due_last);
    read_reg(leader, KVR_REG_LOCK, lock);
    window = lock[KVR_LOCK_CAPTURE_LSB+:KVR_LOCK_CAPTURE_W] + ((line_delay >= 0) ? line_delay : LINE_DELAY_RESET) + 16;
    d_first = allon_d_of(release_l, window);
    d_last = allon_d_of(release_l + ALLON_DUE_AFTER * tick, window);
    allon_frame_after(go_ns, ALLON_GO_BAND * bit_cycles * tick + DATA_LINE_NS,
                      ALLON_GO_BAND * bit_cycles * tick + DATA_LINE_NS, go_first, go_last);
    mark_first = (go_first > due_first) ? go_first : due_first;
    mark_last = (go_last > due_last) ? go_last : due_last;
    marks = sync_marks - allon_marks_before;
    mark_frame = (allon_mark_frames.size() > 0) ? allon_mark_frames[0] : -1;
    if (marks > 0)
      ok = marks == 1 && mark_frame >= mark_first && mark_frame <= mark_last && mark_frame <= d_last + 4;
    else ok = go_at >= 0 && mark_first > d_first + 4;
    allon_held_run = marks == 0;
    check(ok, $sformatf("allon_run%0d_mark", run), $sformatf(
          "%0d marked SYNC pulses, the first at leader frame %0d; first frame start after the end of the all-on at the leader %0d to %0d, D %0d to %0d, after the GO (frame %0d) %0d to %0d, so a mark at %0d to %0d if not after D + 4",
          marks, mark_frame, due_first, due_last, d_first, d_last, go_at, go_first, go_last, mark_first, mark_last));

    // the full set up to F, then the drop's epoch at A 0 and the full set
    // on every die from F
    shed_wait_leader_frame(switch_frame - 1);
    wait_cycles(FRAME_CYCLES / 2);
    ok = allon_every_die(full_epoch, 0, live, detail);
    check(ok, $sformatf("allon_run%0d_full_set_before_f", run), $sformatf(
          "leader frame %0d, one before F:%s", switch_frame - 1, detail));
    shed_wait_leader_frame(switch_frame);
    wait_cycles(FRAME_CYCLES / 2);
    ok = allon_every_die(epoch, 0, live, detail);
    switched_at = shed_switched_at(epoch);
    check(ok && switched_at == switch_frame, $sformatf("allon_run%0d_drop_overridden", run), $sformatf(
          "drop of epoch %0d to N %0d, expected at A 0 and N %0d on every die from F at leader frame %0d, epoch in force from leader frame %0d:%s",
          epoch, live - 1, live, switch_frame, switched_at, detail));
    if (!ok) begin
      allon_monitor_check(run);
      mark_record = 1'b0;
      return;
    end

    // the commit of the full set that follows
    mark_wait_settled(data_frames.size(), longint'(KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES,
                      settled);
    check(settled, $sformatf("allon_run%0d_full_set", run), $sformatf(
          "every die on the epoch of a later commit at the full count after the drop of epoch %0d", epoch));
    allon_monitor_check(run);
    if (marks > 0) allon_hold_check(run, 1, 0);
    else allon_hold_check(run, d_first + 5, d_last + 6);
    allon_watch = 1'b0;
    mark_record = 1'b0;
    go_on = settled;
    allon_runs++;
  endtask

  // ONE DROP WITH F NEXT TO THE END OF THE ALL-ON
  // The step is placed from the leader frame start before F, so that the
  // release reaches the leader's pin at the offset from its SYNC pull at F.
  // The drop's GO is long out, and a pending drop needs the switch as much
  // as one in force, so the leader marks at its first frame start after its
  // end of the all-on, F or the one after. The drop therefore switches at F
  // on every die, every die switches the full set in the drop's epoch at
  // the frame start after the mark, no die holds, and the leader confirms
  // the full set by a commit.
  localparam real ALLON_F_AFTER = 2.0;  // release this late or later at the leader's pin: ends after F
  localparam real ALLON_F_BEFORE = -7.0;  // this early or earlier: ends before F
  localparam real ALLON_END_NOMINAL = 3.0;  // cycles from the release at a pin to the die's end, for the report
  localparam int ALLON_MARK_FRAMES = 5;  // leader frames after F in which the mark may come

  task automatic allon_near_run(input int run, input real offset, input bit reversed, input int leader,
                                input int die_b, input int die_c, output bit go_on);
    int first, live, epoch, drop_count, config_at, limit_c, marks, switch_first, active_epoch, active_count;
    longint limit, switch_frame, mark_frame;
    real tick, f_ns, target, release_ns[DIES], offset_at[DIES];
    bit found, placed, pulled, ok, ok_before, settled, after_l, before_l, nominal_after[DIES];
    string detail, detail_before, order;
    go_on = 1'b0;
    tick = clock_ns[leader];
    live = allon_live_total;
    if (reversed != allon_rev) begin
      allon_rev = reversed;
      allon_place(leader, die_b, die_c, placed);
      check(placed, $sformatf("allon_run%0d_placed", run), "inputs moved while both lines were idle");
      if (!placed) return;
    end
    first = data_frames.size();
    allon_counts_start();
    mark_rises.delete();
    mark_rise_frames.delete();
    mark_record = 1'b1;

    // drop asked at the next leader frame start, and its CONFIG
    corner_wait_leader_pull();
    wait_cycles(40);
    mark_program(1'b1);
    epoch = -1;
    limit = g_die[0].cycle + 24 * FRAME_CYCLES;
    while (epoch < 0 && g_die[0].cycle < limit) begin
      wait_cycles(16);
      if (allon_active_seen(first, active_epoch, active_count)) begin
        epoch = active_epoch;
        drop_count = active_count;
      end
    end
    config_at = -1;
    if (epoch >= 0) allon_wait_config(first, epoch, 24, config_at, switch_frame);
    check(config_at >= 0 && drop_count == live - 1, $sformatf("allon_run%0d_drop_commit", run), (config_at >= 0) ?
          $sformatf("epoch %0d with count %0d, F at leader frame %0d", epoch, drop_count, switch_frame) :
          "no CONFIG after an ACTIVE with a count");
    if (config_at < 0) begin
      mark_record = 1'b0;
      return;
    end
    mark_program(1'b0);

    // step timed from the leader frame start before F
    shed_wait_leader_frame(switch_frame - 1);
    check(leader_frames == switch_frame - 1, $sformatf("allon_run%0d_before_f", run), $sformatf(
          "leader frame %0d reached for F at %0d", leader_frames, switch_frame));
    if (leader_frames != switch_frame - 1) begin
      mark_record = 1'b0;
      return;
    end
    target = leader_rises[$] + PERIOD_COUNTS * tick + offset * tick;
    allon_step_to(run, target - allon_alert_delay(die_c, leader), die_c, limit_c, pulled);
    if (!pulled) begin
      mark_record = 1'b0;
      return;
    end

    // offsets from the leader's SYNC pull at F
    shed_wait_leader_frame(switch_frame);
    f_ns = mark_rise_of(switch_frame);
    check(f_ns >= 0.0, $sformatf("allon_run%0d_f_seen", run), $sformatf("leader's SYNC pull at leader frame %0d",
                                                                          switch_frame));
    order = "";
    for (int d = 0; d < DIES; d++) begin
      release_ns[d] = allon_release_at(d);
      offset_at[d] = (release_ns[d] - f_ns) / tick;
      nominal_after[d] = offset_at[d] + ALLON_END_NOMINAL > 0.0;
      order = {order, $sformatf(" die %0d %0.1f%s;", d, offset_at[d], (d == leader) ? " (leader)" : "")};
    end
    if (release_ns[die_c] != allon_pull_fall_ns[die_c] + allon_alert_delay(die_c, die_c)) begin
      allon_release_errors++;
      $display("allon run %0d: ALERT released last by another die than the third", run);
    end
    after_l = offset_at[leader] >= ALLON_F_AFTER;
    before_l = offset_at[leader] <= ALLON_F_BEFORE;
    if (after_l) allon_after_runs++;
    if (before_l) allon_before_runs++;
    for (int d = 0; d < DIES; d++)
      if (d != leader && nominal_after[d] != nominal_after[leader]) begin
        allon_mixed_runs[nominal_after[d]]++;
        break;
      end
    $display(
        "allon run %0d: target %0.1f, ALERT high at the pins, cycles from the leader's SYNC pull at F (leader frame %0d):%s third die LIMIT %0d; leader's end %s",
        run, offset, switch_frame, order, limit_c, after_l ? "after F" : before_l ? "before F" : "not known at the pins");

    // the drop on every die at F
    wait_cycles(FRAME_CYCLES / 2);
    ok_before = allon_every_die(epoch, drop_count, live - 1, detail_before);
    check(ok_before, $sformatf("allon_run%0d_drop_at_f", run), $sformatf(
          "drop of epoch %0d to N %0d at leader frame %0d:%s", epoch, live - 1, switch_frame, detail_before));

    // one mark, then the full set at the next frame start
    shed_wait_leader_frame(switch_frame + ALLON_MARK_FRAMES + 2);
    marks = sync_marks - allon_marks_before;
    mark_frame = (allon_mark_frames.size() > 0) ? allon_mark_frames[0] : -1;
    check(marks == 1 && mark_frame >= (after_l ? switch_frame + 1 : switch_frame) &&
          mark_frame <= (before_l ? switch_frame : switch_frame + 1), $sformatf("allon_run%0d_mark", run), $sformatf(
          "%0d marked SYNC pulses, the first at leader frame %0d, F at %0d, expected at %s", marks, mark_frame,
          switch_frame, before_l ? "F" : after_l ? "F + 1" : "F or F + 1"));
    switch_first = -1;
    if (mark_frame >= 0) switch_first = int'(shed_switched_at(epoch));
    ok = 1'b0;
    detail = "";
    if (mark_frame >= 0) begin
      for (int i = shed_history.size() - 1; i >= 0; i--)
      if (shed_history[i].epoch == epoch && shed_history[i].count == 0) begin
        ok = shed_history[i].leader_frame == mark_frame + 1 && i > 0 && shed_history[i-1].epoch == epoch &&
            shed_history[i-1].count == drop_count;
        detail = $sformatf(", full set in the drop's epoch from leader frame %0d", shed_history[i].leader_frame);
        break;
      end
    end
    check(ok && switch_first == switch_frame, $sformatf("allon_run%0d_full_switch", run), $sformatf(
          "mark at leader frame %0d, drop in force from %0d%s", mark_frame, switch_first, detail));

    // the leader's commit of the full set
    mark_wait_settled(data_frames.size(), longint'(KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES,
                      settled);
    check(settled, $sformatf("allon_run%0d_full_set", run), $sformatf(
          "every die on the epoch of a commit after the mark at the full count, drop of epoch %0d", epoch));
    allon_monitor_check(run);
    allon_hold_check(run, 1, 0);
    allon_watch = 1'b0;
    mark_record = 1'b0;
    go_on = settled;
    allon_runs++;
  endtask

  // SET-UP OF A SWEEP
  // The dies by index, the two-end lines, and a first step that measures
  // the third die's pull after its sample.
  task automatic allon_prepare(output int leader, output int die_b, output int die_c, output bit ready);
    bit placed, pulled;
    real strobe;
    ready = 1'b0;
    void'($value$plusargs("allon_limit=%d", allon_limit));
    void'($value$plusargs("allon_amps=%f", allon_amps));
    void'($value$plusargs("allon_slew=%f", allon_slew));
    check(DIES == 3 && bit_cycles == KVR_BIT_CYCLES_DEFAULT && share_interval == SHARE_INTERVAL_RESET,
          "allon_settings", $sformatf("%0d dies, BIT_CYCLES %0d, SHARE_INTERVAL %0d", DIES, bit_cycles,
                                      share_interval));
    poll_all();
    leader = -1;
    die_b  = -1;
    die_c  = -1;
    allon_live_total = 0;
    for (int d = 0; d < DIES; d++) begin
      allon_live_total += $countones(die_live[d]);
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 0 && die_leader[d]) leader = d;
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 1 && !die_leader[d]) die_b = d;
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 2 && !die_leader[d]) die_c = d;
    end
    check(leader >= 0 && die_b >= 0 && die_c >= 0, "allon_indices", $sformatf(
          "leader at index 0 die %0d, index 1 die %0d, index 2 die %0d", leader, die_b, die_c));
    if (leader < 0 || die_b < 0 || die_c < 0) return;
    allon_place(leader, die_b, die_c, placed);
    check(placed, "allon_placed", "inputs moved to the two-end lines while both were idle");
    if (!placed) return;

    near_check = 1'b1;
    shed_start(1'b0);
    mark_setup(0);
    allon_limits(die_c, allon_limit);
    strobe = allon_next_strobe(die_c, 40.0 * clock_ns[die_c]);
    allon_step(strobe + 0.5 * clock_ns[die_c], die_c, pulled);
    check(pulled && allon_pull_rise_ns[die_c] >= 0.0, "allon_calibration_step", "the third die pulls ALERT");
    allon_latency = allon_pull_rise_ns[die_c] - strobe;
    $display("allon: third die's pull %0.1f cycles after the sample before the step", allon_latency / clock_ns[die_c]);
    wait_cycles(20 * FRAME_CYCLES);
    ready = pulled;
  endtask

  // Offsets of a list, with an r after those of the reversed placement.
  function automatic void allon_parse(input string list, ref real offsets[$], ref bit reversed[$]);
    string item;
    offsets.delete();
    reversed.delete();
    for (int from = 0, to = 0; to <= list.len(); to++)
      if (to == list.len() || list[to] == ",") begin
        if (to > from) begin
          item = list.substr(from, to - 1);
          reversed.push_back(item[item.len()-1] == "r");
          if (reversed[$]) item = item.substr(0, item.len() - 2);
          offsets.push_back(item.atoreal());
        end
        from = to + 1;
      end
  endfunction

  task automatic allon_sweep_report(input int planned);
    report("allon_runs_planned", planned);
    report("allon_runs_ended", allon_runs);
    report("allon_runs_released_by_another_die", allon_release_errors);
    report("allon_runs_held_without_mark", allon_held_runs);
    report("allon_runs_held_with_another_pull", allon_held_pulls);
    check(allon_pull_errors == 0 && allon_release_errors == 0, "allon_one_all_on", $sformatf(
          "%0d runs with a mark and more than one ALERT pull%s, %0d released last by another die than the third",
          allon_pull_errors, allon_pull_list, allon_release_errors));
  endtask

  task automatic run_allon_config();
    int leader, die_b, die_c, run, planned;
    bit ready, go_on;
    bit reversed[$];
    string list;
    allon_rev = $test$plusargs("allon_rev");
    list = "";
    void'($value$plusargs("allon_offsets=%s", list));
    allon_parse(list, allon_offsets, reversed);
    planned = allon_offsets.size();
    check(planned > 0, "allon_offsets_given", list);
    if (!$test$plusargs("watchdog="))
      watchdog_cycles = g_die[0].cycle + longint'(planned + 1) *
          (2 * KVR_COMMIT_LEAD + 12 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    allon_prepare(leader, die_b, die_c, ready);
    if (!ready) return;

    run   = 0;
    go_on = 1'b1;
    while (run < planned && go_on) begin
      allon_run(run, allon_offsets[run], leader, die_b, die_c, go_on);
      run++;
    end
    allon_sweep_report(planned);
    check(allon_before_runs > 0 && allon_after_runs > 0, "allon_order_crossed", $sformatf(
          "%0d runs with the leader's read-back before its end of the all-on, %0d after", allon_before_runs,
          allon_after_runs));
    check(run == planned && go_on, "allon_sweep_complete", $sformatf("%0d of %0d runs", run, planned));
    shed_finish();
  endtask

  task automatic run_allon_near_f();
    int leader, die_b, die_c, run, planned;
    bit ready, go_on;
    bit reversed[$];
    string list;
    list = "";
    void'($value$plusargs("allon_offsets=%s", list));
    allon_parse(list, allon_offsets, reversed);
    planned = allon_offsets.size();
    check(planned > 0, "allon_offsets_given", list);
    allon_rev = planned > 0 && reversed[0];
    if (!$test$plusargs("watchdog="))
      watchdog_cycles = g_die[0].cycle + longint'(planned + 1) *
          (2 * KVR_COMMIT_LEAD + 12 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    allon_prepare(leader, die_b, die_c, ready);
    if (!ready) return;

    run   = 0;
    go_on = 1'b1;
    while (run < planned && go_on) begin
      allon_near_run(run, allon_offsets[run], reversed[run], leader, die_b, die_c, go_on);
      run++;
    end
    allon_sweep_report(planned);
    report("allon_runs_leader_before_other_after", allon_mixed_runs[1]);
    report("allon_runs_leader_after_other_before", allon_mixed_runs[0]);
    check(allon_before_runs > 0 && allon_after_runs > 0, "allon_order_crossed", $sformatf(
          "%0d runs with the leader's end of the all-on before F, %0d after", allon_before_runs, allon_after_runs));
    check(run == planned && go_on, "allon_sweep_complete", $sformatf("%0d of %0d runs", run, planned));
    shed_finish();
  endtask

  // DISPATCH
  task automatic run_allon_scenario(output bit handled);
    handled = 1'b1;
    case (scenario)
      "allon_config": run_allon_config();
      "allon_near_f": run_allon_near_f();
      default: handled = 1'b0;
    endcase
  endtask
