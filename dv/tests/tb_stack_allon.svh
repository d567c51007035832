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
      force g_die[ad].u_dut.alert_i = alert_at;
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
  // no die sees an edge that its own end did not carry.
  task automatic allon_place(input int leader, input int die_b, input int die_c, output bit placed);
    longint limit;
    allon_data_far = '0;
    allon_alert_far = '0;
    allon_data_far[leader] = 1'b1;
    allon_alert_far[leader] = 1'b1;
    if (allon_rev) begin
      allon_data_far[die_b] = 1'b1;
      allon_alert_far[die_c] = 1'b1;
    end
    limit  = g_die[0].cycle + 20 * FRAME_CYCLES;
    placed = 1'b0;
    while (!placed && g_die[0].cycle < limit) begin
      wait_cycles(1);
      if (die_data_pull == '0 && die_alert_pull == '0 && data_line === 1'b1 && alert_line === 1'b1 &&
          u_data_decoder.bit_index < 0 && $realtime - allon_data_rise_ns > 4.0 * bit_cycles * CLK_NS) begin
        allon_placed = 1'b1;
        placed = 1'b1;
      end
    end
    $display("allon: DATA ends %b, ALERT ends %b (leader's end 1), leader die %0d, die B %0d, third die %0d",
             allon_data_far, allon_alert_far, leader, die_b, die_c);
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

  // Every die may count a wait for the mark after the all-on and hold its
  // phases off for the frame at its D + 5.
  task automatic allon_hold(input bit allowed);
    for (int d = 0; d < DIES; d++) shed_hold_allowed[d] = allowed;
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
  int allon_cancelled = 0;
  int allon_switched = 0;
  int allon_split = 0;
  int allon_mark_errors = 0;
  int allon_order_errors = 0;
  int allon_before_runs = 0;  // leader's read-back before its end of the all-on
  int allon_after_runs = 0;
  int allon_quiet_runs = 0;  // read back before, and no mark
  int allon_release_errors = 0;
  int allon_pull_errors = 0;  // runs with another all-on before F
  string allon_pull_list = "";
  string allon_split_list = "";
  string allon_mark_list = "";
  string allon_order_list = "";
  string allon_quiet_list = "";
  real allon_latency = -1.0;  // from the sample before the step to the third die's pull

  // ONE DROP
  task automatic allon_run(input int run, input real offset, input int leader, input int die_b, input int die_c,
                           output bit go_on);
    int first, live, epoch, drop_count, switch_distance, marks_before, config_at, go_at, limit_c, settle_from;
    int differ_before, config_before, model_before, pulls_before;
    longint limit, switch_frame;
    real tick, tick_c, start_at, wend_b, wend_l, target, fall_target, strobe, rise, release_b, release_l;
    real offset_b, offset_l;
    bit found, pulled, switched[DIES], cancelled[DIES], all_switched, all_cancelled, settled;
    bit held_l, free_l;
    string outcome, detail, leader_order;
    go_on = 1'b0;
    tick = clock_ns[leader];
    tick_c = clock_ns[die_c];
    live = 0;
    for (int d = 0; d < DIES; d++) live += $countones(die_live[d]);
    first = data_frames.size();
    marks_before = sync_marks;
    differ_before = run_differ;
    pulls_before = alert_pulls;
    config_before = config_errors;
    model_before = model_errors;

    // drop asked at the next leader frame start
    corner_wait_leader_pull();
    wait_cycles(40);
    mark_program(1'b1);

    // the drop's ACTIVE, then its CONFIG under way on DATA
    epoch = -1;
    drop_count = 0;
    found = 1'b0;
    limit = g_die[0].cycle + 24 * FRAME_CYCLES;
    while (!found && g_die[0].cycle < limit) begin
      wait_cycles(2);
      if (epoch < 0)
        for (int i = first; i < data_frames.size(); i++)
        if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_ACTIVE &&
            data_frames[i].payload[KVR_PL_ACTIVE_COUNT_LSB+:6] != 0 && epoch < 0) begin
          epoch = data_frames[i].id[4:0];
          drop_count = data_frames[i].payload[KVR_PL_ACTIVE_COUNT_LSB+:6];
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
    fall_target = target - allon_alert_delay(die_c, die_b);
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
    allon_hold(1'b1);
    allon_step(strobe + 0.5 * tick_c, die_c, pulled);
    fork
      begin
        shed_wait_leader_frame(leader_frames + 10);
        allon_hold(1'b0);
      end
    join_none
    check(pulled, $sformatf("allon_run%0d_all_on", run), "ALERT pulled after the load step");
    rise = allon_pull_rise_ns[die_c];
    if (rise >= 0.0) allon_latency = rise - strobe;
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
    config_at = -1;
    limit = g_die[0].cycle + 8 * FRAME_CYCLES;
    while (config_at < 0 && g_die[0].cycle < limit) begin
      wait_cycles(16);
      for (int i = first; i < data_frames.size() && config_at < 0; i++)
      if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_CONFIG &&
          data_frames[i].id[4:0] == epoch && !data_frames[i].payload[KVR_PL_CONFIG_GO]) begin
        config_at = i;
        switch_distance = (int'({data_frames[i].payload[KVR_PL_CONFIG_FRAME_LSB+:7], 3'b000}) - shed_ref_number) & 1023;
        switch_frame = shed_ref_leader + switch_distance;
      end
    end
    check(config_at >= 0 && data_frames[config_at].id[7:5] == die_index[leader] &&
          mark_decoder_ns(data_frames[config_at].start_cycle) <= allon_frame_fall_ns + 2.0 * clock_ns[0],
          $sformatf("allon_run%0d_config", run), (config_at >= 0) ? $sformatf(
          "CONFIG of epoch %0d from index %0d", epoch, data_frames[config_at].id[7:5]) : "no CONFIG delivered");
    if (config_at < 0) return;
    mark_program(1'b0);

    // expected order at the leader and die B
    held_l = offset_l >= ALLON_BEFORE;
    free_l = offset_l <= ALLON_AFTER;
    leader_order = held_l ? "read back before its end" : free_l ? "read back after its end" : "order not known at the pins";
    if (held_l) allon_before_runs++;
    if (free_l) allon_after_runs++;
    $display(
        "allon run %0d: target %0.1f, ALERT high at die B's pin %0.1f cycles and at the leader's %0.1f cycles from the CONFIG's window end there; third die LIMIT %0d, pull %0.1f cycles after its sample; leader %s",
        run, offset, offset_b, offset_l, limit_c, allon_latency / tick_c, leader_order);

    // the drop at F, on every die or on none
    shed_wait_leader_frame(switch_frame + 2);
    wait_cycles(FRAME_CYCLES / 2);
    detail = "";
    all_switched = 1'b1;
    all_cancelled = 1'b1;
    for (int d = 0; d < DIES; d++) begin
      switched[d] = die_state[d] == KVR_ST_RUN && shed_epoch[d] == epoch && shed_count[d] == drop_count;
      cancelled[d] = die_state[d] == KVR_ST_RUN && shed_epoch[d] != epoch && shed_count[d] == 0 &&
          die_phases[d] == live;
      all_switched &= switched[d];
      all_cancelled &= cancelled[d];
      detail = {
        detail, $sformatf(" die %0d epoch %0d count %0d N %0d;", d, shed_epoch[d], shed_count[d], die_phases[d])
      };
    end
    if (all_switched) begin
      outcome = "switched on every die";
      allon_switched++;
    end else if (all_cancelled) begin
      outcome = "cancelled on every die";
      allon_cancelled++;
    end else begin
      outcome = "split";
      allon_split++;
      allon_split_list = {allon_split_list, $sformatf(" %0d", run)};
    end
    $display("allon run %0d: drop of epoch %0d, F at leader frame %0d, %0d marked pulses, %0d ALERT pulls;%s %s", run,
             epoch, switch_frame, sync_marks - marks_before, alert_pulls - pulls_before, detail, outcome);
    if (alert_pulls - pulls_before != 1) begin
      allon_pull_errors++;
      allon_pull_list = {allon_pull_list, $sformatf(" %0d", run)};
    end

    // outcome against the mark, and the mark against the order
    if ((sync_marks != marks_before && !all_cancelled) || (sync_marks == marks_before && !all_switched)) begin
      allon_mark_errors++;
      allon_mark_list = {allon_mark_list, $sformatf(" %0d", run)};
    end
    // A leader that is due cannot mark while its commit waits for GO.
    if (free_l && sync_marks != marks_before) begin
      allon_order_errors++;
      allon_order_list = {allon_order_list, $sformatf(" %0d", run)};
    end
    if (held_l && sync_marks == marks_before) begin
      allon_quiet_runs++;
      allon_quiet_list = {allon_quiet_list, $sformatf(" %0d", run)};
    end
    check(run_differ == differ_before && config_errors == config_before && model_errors == model_before,
          $sformatf("allon_run%0d_monitor", run), $sformatf(
          "%0d polls with dies in RUN on different epochs or N, %0d with switching dies apart or sharing a slot, %0d off the stack model",
          run_differ - differ_before,
          config_errors - config_before,
          model_errors - model_before
          ));
    if (outcome == "split") return;

    // the commit of the full set that follows
    go_at = -1;
    for (int i = config_at; i < data_frames.size(); i++)
    if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_CONFIG &&
        data_frames[i].id[4:0] == epoch && data_frames[i].payload[KVR_PL_CONFIG_GO])
      go_at = i;
    settle_from = (go_at >= 0) ? go_at + 1 : data_frames.size();
    mark_wait_settled(settle_from, longint'(KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES, settled);
    check(settled, $sformatf("allon_run%0d_full_set", run), $sformatf(
          "every die on the epoch of a later commit at the full count after the drop of epoch %0d", epoch));
    go_on = settled;
    allon_runs++;
  endtask

  task automatic run_allon_config();
    int leader, die_b, die_c, run, planned;
    real strobe;
    bit placed, pulled, go_on;
    string list;
    void'($value$plusargs("allon_limit=%d", allon_limit));
    void'($value$plusargs("allon_amps=%f", allon_amps));
    void'($value$plusargs("allon_slew=%f", allon_slew));
    allon_rev = $test$plusargs("allon_rev");
    list = "";
    void'($value$plusargs("allon_offsets=%s", list));
    allon_offsets.delete();
    for (int from = 0, to = 0; to <= list.len(); to++)
      if (to == list.len() || list[to] == ",") begin
        if (to > from) allon_offsets.push_back(list.substr(from, to - 1).atoreal());
        from = to + 1;
      end
    planned = allon_offsets.size();
    check(planned > 0, "allon_offsets_given", list);
    if (!$test$plusargs("watchdog="))
      watchdog_cycles = g_die[0].cycle + longint'(planned + 1) *
          (2 * KVR_COMMIT_LEAD + 12 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    check(DIES == 3 && bit_cycles == KVR_BIT_CYCLES_DEFAULT && share_interval == SHARE_INTERVAL_RESET,
          "allon_settings", $sformatf("%0d dies, BIT_CYCLES %0d, SHARE_INTERVAL %0d", DIES, bit_cycles,
                                      share_interval));

    // dies by index
    poll_all();
    leader = -1;
    die_b  = -1;
    die_c  = -1;
    for (int d = 0; d < DIES; d++) begin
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

    // The first step calibrates the pull's delay after the sample.
    allon_limits(die_c, allon_limit);
    strobe = allon_next_strobe(die_c, 40.0 * clock_ns[die_c]);
    allon_step(strobe + 0.5 * clock_ns[die_c], die_c, pulled);
    check(pulled && allon_pull_rise_ns[die_c] >= 0.0, "allon_calibration_step", "the third die pulls ALERT");
    allon_latency = allon_pull_rise_ns[die_c] - strobe;
    $display("allon: third die's pull %0.1f cycles after the sample before the step", allon_latency / clock_ns[die_c]);
    wait_cycles(20 * FRAME_CYCLES);

    run   = 0;
    go_on = 1'b1;
    while (run < planned && go_on) begin
      allon_run(run, allon_offsets[run], leader, die_b, die_c, go_on);
      run++;
    end
    report("allon_runs_planned", planned);
    report("allon_runs_ended", allon_runs);
    report("allon_runs_cancelled", allon_cancelled);
    report("allon_runs_switched", allon_switched);
    report("allon_runs_released_by_another_die", allon_release_errors);
    report("allon_runs_read_back_before_without_mark", allon_quiet_runs);
    if (allon_quiet_runs > 0) $display("allon: read back before the end and no mark in runs%s", allon_quiet_list);
    check(allon_before_runs > 0 && allon_after_runs > 0, "allon_order_crossed", $sformatf(
          "%0d runs with the leader's read-back before its end of the all-on, %0d after", allon_before_runs,
          allon_after_runs));
    check(allon_pull_errors == 0 && allon_release_errors == 0, "allon_one_all_on", $sformatf(
          "%0d runs with more than one ALERT pull before F%s, %0d released last by another die than the third",
          allon_pull_errors, allon_pull_list, allon_release_errors));
    check(allon_cancelled > 0 && allon_switched > 0, "allon_both_outcomes", $sformatf(
          "%0d drops cancelled by a mark, %0d switched at F", allon_cancelled, allon_switched));
    check(allon_split == 0, "allon_drop_on_every_die_or_none", $sformatf(
          "%0d runs with the drop in force on some dies only%s", allon_split, allon_split_list));
    check(allon_mark_errors == 0, "allon_outcome_follows_mark", $sformatf(
          "%0d runs in which a marked pulse did not cancel the drop on every die, or none did and it was not switched on every die%s",
          allon_mark_errors,
          allon_mark_list
          ));
    check(allon_order_errors == 0, "allon_mark_follows_order", $sformatf(
          "%0d runs with a mark where the leader read the CONFIG back after its end of the all-on%s",
          allon_order_errors,
          allon_order_list
          ));
    check(run == planned && go_on, "allon_sweep_complete", $sformatf("%0d of %0d runs", run, planned));
    shed_finish();
  endtask

  // DISPATCH
  task automatic run_allon_scenario(output bit handled);
    handled = 1'b1;
    case (scenario)
      "allon_config": run_allon_config();
      default: handled = 1'b0;
    endcase
  endtask
