  // SHED COMMIT ACROSS THE END OF AN ALL-ON
  // The stack runs at the full count with shedding off. Each run turns
  // shedding on (DROP 4094, ADD 4095, dwell 1) just after a leader SYNC
  // pull, so the leader asks for a drop at its next frame start, the
  // request frame. A load step of +mark_amps a phase follows at an offset
  // from the request frame's SYNC pull that moves from +mark_from to
  // +mark_to counts in steps of +mark_by (negative to step down), one
  // offset a run, and the load ramps back to light once ALERT rises.
  // Shedding is turned off once the drop's CONFIG is on DATA, and the next
  // run starts once the commit of the full set that follows the drop (its
  // cancel or its switch) is in force on every die.
  int  mark_from = 1568;  // counts from the request frame's SYNC pull
  int  mark_to = 848;
  int  mark_by = -48;
  real mark_amps = 20.0;  // a phase, added by the load step
  real mark_slew_down = 0.002;  // A/ns, back to the light load
  localparam int MARK_DROP = 4094;
  localparam int MARK_ADD = 4095;

  // Leader frame starts while a run is recorded, with their frame counts.
  bit mark_record = 1'b0;
  real mark_rises[$];
  longint mark_rise_frames[$];

  always @(leader_frames)
    if (mark_record && leader_rises.size() > 0) begin
      mark_rises.push_back(leader_rises[$]);
      mark_rise_frames.push_back(leader_frames);
    end

  function automatic real mark_rise_of(input longint frame);
    foreach (mark_rise_frames[i]) if (mark_rise_frames[i] == frame) return mark_rises[i];
    return -1.0;
  endfunction

  function automatic longint mark_first_rise_after(input real at);
    foreach (mark_rises[i]) if (mark_rises[i] > at) return mark_rise_frames[i];
    return -1;
  endfunction

  // Time of a cycle of the frame decoder, which runs on die 0's clock.
  function automatic real mark_decoder_ns(input longint cycle);
    return $realtime - (u_data_decoder.cycle - cycle) * clock_ns[0];
  endfunction

  // The dwell of 1 is written once, so turning shedding on takes one write.
  task automatic mark_program(input bit enable);
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        write_reg(dd, KVR_REG_SHED, enable ? ((MARK_ADD << 16) | MARK_DROP) : 32'h0);
      join_none
    end
    wait fork;
  endtask

  task automatic mark_setup(input int limit);
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        begin
          write_reg(dd, KVR_REG_SHED_DWELL, 32'h1);
          if (limit > 0) write_reg(dd, KVR_REG_STEP_CTRL, (32'h400 << 16) | limit);
        end
      join_none
    end
    wait fork;
  endtask

  // Every die in RUN on one epoch with the full count, the epoch of the
  // last CONFIG on DATA from the frame given.
  function automatic bit mark_settled(input int first_frame, output int epoch);
    int latest, running;
    latest = -1;
    for (int i = first_frame; i < data_frames.size(); i++)
    if (data_frames[i].ftype == KVR_FT_CONFIG && data_frames[i].crc_ok && !data_frames[i].flagged)
      latest = data_frames[i].id[4:0];
    epoch   = -1;
    running = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] != KVR_ST_RUN) return 1'b0;
      running++;
      if (epoch < 0) epoch = shed_epoch[d];
      if (shed_epoch[d] != epoch || shed_count[d] != 0) return 1'b0;
    end
    return running == DIES && latest == epoch;
  endfunction

  task automatic mark_wait_settled(input int first_frame, input longint timeout, output bit settled);
    longint limit;
    int epoch;
    limit   = g_die[0].cycle + timeout;
    settled = 1'b0;
    while (!settled && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      settled = mark_settled(first_frame, epoch);
    end
  endtask

  // RESULTS OF THE SWEEP
  int mark_runs = 0;
  int mark_late_runs = 0;
  int mark_split_runs = 0;
  int mark_full_errors = 0;
  int mark_cancelled_runs = 0;
  int mark_switched_runs = 0;
  string mark_late_list = "";
  string mark_split_list = "";
  string mark_full_list = "";

  // ONE RUN
  task automatic mark_run(input int run, input int offset, output bit go_on);
    int first, live, epoch, drop_count, switch_distance, marks_before;
    int active_at, config_at, go_at;
    longint request_frame, limit, after_frame, switch_frame;
    real request_ns, tick, alert_end, active_start, config_end, go_end, after_ns;
    bit commit_before, config_after, late_config, full_ok, switched[DIES], all_switched, any_switched, settled;
    string timing, outcome, detail;
    go_on = 1'b0;
    tick  = clock_ns[(leader_die >= 0) ? leader_die : 0];
    live  = 0;
    for (int d = 0; d < DIES; d++) live += $countones(die_live[d]);
    first = data_frames.size();
    marks_before = sync_marks;
    mark_rises.delete();
    mark_rise_frames.delete();
    mark_record = 1'b1;

    // shedding on just after a leader pull, so the request frame is the next
    corner_wait_leader_pull();
    wait_cycles(40);
    request_frame = leader_frames + 1;
    mark_program(1'b1);
    check(leader_frames < request_frame, $sformatf("mark_run%0d_enabled_in_frame", run), $sformatf(
          "SHED written before leader frame %0d", request_frame));
    while (leader_frames < request_frame && leader_die >= 0) wait_cycles(1);
    request_ns = leader_rises[$];

    // load step and all-on
    wait_cycles(offset);
    u_plant.set_load_current(mark_amps * PHASES);
    limit = g_die[0].cycle + 4000;
    while (!alert_low && g_die[0].cycle < limit) wait_cycles(1);
    check(alert_low, $sformatf("mark_run%0d_all_on", run), "ALERT pulled after the load step");
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (alert_low && g_die[0].cycle < limit) wait_cycles(1);
    alert_end = alert_ends.size() > 0 ? alert_ends[$] : $realtime;
    u_plant.set_load_current(0.0, mark_slew_down);

    // frames of the drop
    active_at = -1;
    config_at = -1;
    go_at = -1;
    epoch = -1;
    limit = g_die[0].cycle + 24 * FRAME_CYCLES;
    while (go_at < 0 && g_die[0].cycle < limit) begin
      wait_cycles(16);
      for (int i = first; i < data_frames.size(); i++) begin
        frame_t frame;
        frame = data_frames[i];
        if (!frame.crc_ok || frame.flagged) continue;
        if (active_at < 0 && frame.ftype == KVR_FT_ACTIVE && frame.payload[KVR_PL_ACTIVE_COUNT_LSB+:6] != 0) begin
          active_at = i;
          epoch = frame.id[4:0];
          drop_count = frame.payload[KVR_PL_ACTIVE_COUNT_LSB+:6];
          active_start = mark_decoder_ns(frame.start_cycle);
        end
        if (active_at >= 0 && frame.ftype == KVR_FT_CONFIG && frame.id[4:0] == epoch) begin
          if (config_at < 0 && !frame.payload[KVR_PL_CONFIG_GO]) begin
            config_at = i;
            config_end = mark_decoder_ns(frame.end_cycle);
            // F is counted from the leader's FRAME_NUM of the last poll
            switch_distance = (int'({frame.payload[KVR_PL_CONFIG_FRAME_LSB+:7], 3'b000}) - shed_ref_number) & 1023;
            switch_frame = shed_ref_leader + switch_distance;
          end
          if (go_at < 0 && frame.payload[KVR_PL_CONFIG_GO]) begin
            go_at  = i;
            go_end = mark_decoder_ns(frame.end_cycle);
          end
        end
      end
    end
    check(active_at >= 0 && config_at >= 0 && go_at >= 0 && drop_count == live - 1, $sformatf(
          "mark_run%0d_drop_commit", run), (active_at >= 0) ? $sformatf(
          "ACTIVE of epoch %0d with count %0d, CONFIG %s, GO %s",
          epoch,
          drop_count,
          config_at >= 0 ? "seen" : "missing",
          go_at >= 0 ? "seen" : "missing"
          ) : "no ACTIVE with a count");
    if (config_at < 0) begin
      mark_record = 1'b0;
      return;
    end
    // Shedding off while the drop is pending, so that its end asks for the
    // full set and for no second drop.
    mark_program(1'b0);

    // The full set is due at the end of an all-on only with a shed count
    // in force or a shed commit held, and a die holds the drop only once
    // its CONFIG is delivered. When the CONFIG comes after the all-on, no
    // die counts a wait for the mark, and the stack model's full switch at
    // the end of that wait is taken back.
    if (config_end > alert_end) wait_switch_ns = -1.0;

    // The dies' all-ons end a few cycles after the line rises, so a frame
    // start is taken as after the all-on from 8 cycles after the rise.
    // A follower's frame starts lie within the slot limit of the leader's.
    after_frame = mark_first_rise_after(alert_end + 8 * tick);
    after_ns = mark_rise_of(after_frame);
    commit_before = active_start < alert_end;
    config_after = after_frame >= 0 && config_end > after_ns;
    late_config = commit_before && config_after;
    if (late_config) timing = "drop pending at the all-on end, CONFIG after the first frame start after it";
    else if (!commit_before) timing = "drop asked after the all-on";
    else timing = "CONFIG before the first frame start after the all-on";
    $display("mark run %0d: step at %0d counts from the request frame's SYNC pull (leader frame %0d)", run, offset,
             request_frame);
    $display(
        "mark run %0d: ALERT high at %0.1f, ACTIVE start %0.1f, CONFIG end %0.1f, GO end %0.1f, first frame start after the all-on %0.1f (leader frame %0d), counts from the request frame's SYNC pull",
        run, (alert_end - request_ns) / tick, (active_start - request_ns) / tick, (config_end - request_ns) / tick,
        (go_end - request_ns) / tick, (after_ns - request_ns) / tick, after_frame);
    $display("mark run %0d: CONFIG end %0.1f counts after the first frame start after the all-on; %s", run,
             (config_end - after_ns) / tick, timing);
    if (late_config) begin
      mark_late_runs++;
      mark_late_list = {mark_late_list, $sformatf(" %0d", run)};
    end

    // full set in force on every die once the wait for the mark is over
    shed_wait_leader_frame(after_frame + 8);
    wait_cycles(FRAME_CYCLES / 2);
    full_ok = 1'b1;
    detail  = "";
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] != KVR_ST_RUN || shed_count[d] != 0 || die_phases[d] != live) full_ok = 1'b0;
      detail = {
        detail, $sformatf(" die %0d epoch %0d count %0d N %0d;", d, shed_epoch[d], shed_count[d], die_phases[d])
      };
    end
    if (!full_ok) begin
      mark_full_errors++;
      mark_full_list = {mark_full_list, $sformatf(" %0d", run)};
    end
    if (full_ok) $display("mark run %0d: leader frame %0d,%s full set in force", run, after_frame + 8, detail);
    else $display("mark run %0d: leader frame %0d,%s full set not in force", run, after_frame + 8, detail);

    // the drop at F, on every die or on none
    shed_wait_leader_frame(switch_frame + 2);
    wait_cycles(FRAME_CYCLES / 2);
    detail = "";
    for (int d = 0; d < DIES; d++) begin
      switched[d] = die_state[d] == KVR_ST_RUN && shed_epoch[d] == epoch && shed_count[d] == drop_count;
      detail = {
        detail, $sformatf(" die %0d epoch %0d count %0d N %0d;", d, shed_epoch[d], shed_count[d], die_phases[d])
      };
    end
    outcome = "split";
    all_switched = 1'b1;
    any_switched = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      all_switched &= switched[d];
      any_switched |= switched[d];
    end
    if (all_switched) begin
      outcome = "switched on every die";
      mark_switched_runs++;
    end else if (!any_switched) begin
      outcome = "cancelled on every die";
      mark_cancelled_runs++;
    end else begin
      mark_split_runs++;
      mark_split_list = {mark_split_list, $sformatf(" %0d", run)};
    end
    $display("mark run %0d: drop of epoch %0d, F at leader frame %0d, %0d marked pulses;%s %s", run, epoch,
             switch_frame, sync_marks - marks_before, detail, outcome);
    mark_record = 1'b0;
    if (outcome == "split") return;

    // the commit of the full set that follows, then the next run
    mark_wait_settled(go_at + 1, longint'(KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES, settled);
    check(settled, $sformatf("mark_run%0d_settled", run), $sformatf(
          "every die on one epoch at the full count after the drop of epoch %0d", epoch));
    go_on = settled;
    mark_runs++;
  endtask

  task automatic run_mark_sweep();
    bit go_on;
    int run, planned;
    void'($value$plusargs("mark_from=%d", mark_from));
    void'($value$plusargs("mark_to=%d", mark_to));
    void'($value$plusargs("mark_by=%d", mark_by));
    void'($value$plusargs("mark_amps=%f", mark_amps));
    planned = (mark_to - mark_from) / mark_by + 1;
    if (!$test$plusargs("watchdog="))
      watchdog_cycles = g_die[0].cycle + longint'(planned + 1) *
          (2 * KVR_COMMIT_LEAD + 12 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    near_check = 1'b1;
    shed_start(1'b0);
    check(bit_cycles == 16, "mark_bit_time", $sformatf("BIT_CYCLES %0d", bit_cycles));
    mark_setup(0);

    run   = 0;
    go_on = 1'b1;
    for (
        int offset = mark_from; (mark_by > 0 ? offset <= mark_to : offset >= mark_to) && go_on; offset += mark_by
    ) begin
      mark_run(run, offset, go_on);
      run++;
    end
    report("mark_runs_planned", planned);
    report("mark_runs_ended", mark_runs);
    report("mark_runs_cancelled", mark_cancelled_runs);
    report("mark_runs_switched", mark_switched_runs);
    check(mark_late_runs > 0, "mark_timing_reached", mark_late_runs > 0 ? $sformatf(
          "%0d runs (%s) with the drop pending at the all-on end and its CONFIG after the first frame start after it",
          mark_late_runs,
          mark_late_list
          ) : "no run");
    check(mark_full_errors == 0, "mark_full_set_after_all_on", $sformatf(
          "%0d runs without the full set on every die 8 frames after the all-on%s", mark_full_errors, mark_full_list));
    check(mark_split_runs == 0, "mark_drop_on_every_die_or_none", $sformatf(
          "%0d runs with the drop in force on some dies only%s", mark_split_runs, mark_split_list));
    check(run == planned && go_on, "mark_sweep_complete", $sformatf("%0d of %0d runs", run, planned));
    shed_finish();
  endtask

  // DROP ASKED AS AN ALL-ON ENDS
  // As above, but shedding is turned on inside the all-on, so the leader
  // asks for the drop at the first frame start after it. STEP_CTRL.LIMIT
  // ends each die's all-on +mark_limit cycles after its ALERT pull starts,
  // well before the error returns into the window, so the rise of ALERT is
  // known once both dies pull. Load steps are repeated without shedding
  // until the predicted rise falls at the target offset from a leader SYNC
  // pull, within 0.75 counts, and only that all-on turns shedding on. The
  // target moves from +mark_first to +mark_last counts, one count a run.
  // The offset of the first probe's actual rise from its prediction
  // corrects the later ones. The steps are 20 frames apart, 10,625 cycles
  // or one more than a multiple of the 16-cycle error sample period, so
  // with equal clocks the rise moves by about one count a step and meets
  // every target within 16 steps. Clock offsets between the dies blur that.
  int mark_limit = 32;  // cycles
  int mark_first = -6;  // ALERT rise from the leader's SYNC pull, counts
  int mark_last = 2;
  int mark_probes = 24;  // load steps a target at most
  int mark_shift = 400;  // step from a leader SYNC pull, cycles
  bit mark_shift_set = 1'b0;
  localparam int MARK_PROBE_FRAMES = 20;
  localparam real MARK_PROBE_SLEW = 0.01;  // A/ns, light again within 7 frames
  int mark_missed = 0;
  string mark_missed_list = "";
  real mark_pull_ns[DIES];

  for (genvar md = 0; md < DIES; md++) begin : g_mark_pull
    always @(posedge die_alert_pull[md]) mark_pull_ns[md] = $realtime;
  end

  // The next leader SYNC pull after a time, from the frame lengths one
  // dither cycle of 16 frames back.
  function automatic real mark_next_rise(input real after);
    int  n;
    real at;
    n = mark_rises.size();
    if (n < 17) return -1.0;
    at = mark_rises[n-1];
    for (int k = 0; k < 16 && at <= after; k++) at += mark_rises[n-16+k] - mark_rises[n-17+k];
    return at;
  endfunction

  // One load step, which turns shedding on when the predicted rise of
  // ALERT is at the target.
  task automatic mark_probe(input int shift, input int target, input real correction, output real predicted,
                            output real actual, output real rise, output real written, output bit enabled);
    real tick, last_pull, limit_ns;
    longint limit;
    tick = clock_ns[(leader_die >= 0) ? leader_die : 0];
    enabled = 1'b0;
    predicted = -1.0e9;
    written = -1.0;
    corner_wait_leader_pull();
    wait_cycles(shift);
    for (int d = 0; d < DIES; d++) mark_pull_ns[d] = -1.0;
    u_plant.set_load_current(mark_amps * PHASES);
    limit = g_die[0].cycle + 4000;
    while (!alert_low && g_die[0].cycle < limit) wait_cycles(1);
    limit = g_die[0].cycle + 40;
    while (g_die[0].cycle < limit) begin
      bit all;
      all = 1'b1;
      for (int d = 0; d < DIES; d++) if (mark_pull_ns[d] < 0.0) all = 1'b0;
      if (all) break;
      wait_cycles(1);
    end
    last_pull = -1.0;
    limit_ns  = 0.0;
    for (int d = 0; d < DIES; d++)
      if (mark_pull_ns[d] + mark_limit * clock_ns[d] > last_pull + limit_ns) begin
        last_pull = mark_pull_ns[d];
        limit_ns  = mark_limit * clock_ns[d];
      end
    predicted = last_pull + limit_ns + LINE_NS + correction;
    rise = mark_next_rise(predicted - FRAME_CYCLES / 2 * tick);
    if (rise > 0.0 && correction > -1.0e8 && (predicted - rise) / tick >= target - 0.75 &&
        (predicted - rise) / tick <= target + 0.75) begin
      enabled = 1'b1;
      mark_program(1'b1);
      written = $realtime;
    end
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (alert_low && g_die[0].cycle < limit) wait_cycles(1);
    actual = alert_ends.size() > 0 ? alert_ends[$] : $realtime;
    // The count is full and no commit is pending at the end of the all-on,
    // so the full set is not due and no die counts a wait for the mark. The
    // stack model's full switch at the end of that wait is taken back.
    wait_cycles(1);
    wait_switch_ns = -1.0;
    predicted -= correction;
    u_plant.set_load_current(0.0, MARK_PROBE_SLEW);
  endtask

  task automatic mark_after_run(input int run, input int target, inout real correction, output bit go_on);
    int first, live, epoch, drop_count, switch_distance, probes, active_frame_gap;
    longint limit, switch_frame, rise_frame, after_frame, start;
    real tick, predicted, actual, rise, active_start, offset, written;
    bit enabled, found, full_ok, switched[DIES], all_switched, any_switched, settled;
    string outcome, detail;
    go_on = 1'b0;
    tick  = clock_ns[(leader_die >= 0) ? leader_die : 0];
    live  = 0;
    for (int d = 0; d < DIES; d++) live += $countones(die_live[d]);
    enabled = 1'b0;
    probes  = 0;
    while (!enabled && probes < mark_probes) begin
      first = data_frames.size();
      start = leader_frames;
      mark_probe(mark_shift, target, correction, predicted, actual, rise, written, enabled);
      probes++;
      if (correction < -1.0e8) begin
        correction = actual - predicted;
        $display("mark: ALERT rose %0.2f cycles after the pull plus limit and line delay", correction / tick);
      end
      if (enabled) break;
      if (!mark_shift_set && rise > 0.0) begin
        mark_shift += (mark_first + mark_last) / 2 - $rtoi((actual - rise) / tick + 100.5) + 100;
        if (mark_shift < 100) mark_shift += 512;
        if (mark_shift > 600) mark_shift -= 512;
        mark_shift_set = 1'b1;
      end
      shed_wait_leader_frame(start + MARK_PROBE_FRAMES);
    end
    rise_frame = mark_first_rise_after(rise - 2 * tick);
    offset = (actual - rise) / tick;
    $display(
        "mark run %0d: target %0d counts, %0d load steps, ALERT high %0.1f counts from the SYNC pull of leader frame %0d (predicted %0.1f), SHED written at %0.1f",
        run, target, probes, offset, rise_frame, (predicted + correction - rise) / tick, (written - rise) / tick);
    // A target that the load steps did not reach is reported and its run
    // left out.
    if (!enabled) begin
      mark_missed++;
      mark_missed_list = {mark_missed_list, $sformatf(" %0d", target)};
      go_on = 1'b1;
      return;
    end

    // the drop
    found = 1'b0;
    epoch = -1;
    drop_count = 0;
    limit = g_die[0].cycle + 24 * FRAME_CYCLES;
    while (!found && g_die[0].cycle < limit) begin
      wait_cycles(16);
      for (int i = first; i < data_frames.size() && !found; i++)
      if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_CONFIG &&
            !data_frames[i].payload[KVR_PL_CONFIG_GO] && data_frames[i].id[4:0] == epoch && epoch >= 0) begin
        switch_distance = (int'({data_frames[i].payload[KVR_PL_CONFIG_FRAME_LSB+:7], 3'b000}) - shed_ref_number) & 1023;
        switch_frame = shed_ref_leader + switch_distance;
        found = 1'b1;
      end else if (data_frames[i].crc_ok && !data_frames[i].flagged && data_frames[i].ftype == KVR_FT_ACTIVE &&
                     data_frames[i].payload[KVR_PL_ACTIVE_COUNT_LSB+:6] != 0 && epoch < 0) begin
        epoch = data_frames[i].id[4:0];
        drop_count = data_frames[i].payload[KVR_PL_ACTIVE_COUNT_LSB+:6];
        active_start = mark_decoder_ns(data_frames[i].start_cycle);
      end
    end
    check(found && drop_count == live - 1, $sformatf("mark_run%0d_drop_commit", run), found ? $sformatf(
          "ACTIVE of epoch %0d with count %0d", epoch, drop_count) : "no CONFIG of a drop");
    if (!found) return;
    mark_program(1'b0);
    active_frame_gap = $rtoi((active_start - rise) / (PERIOD_COUNTS * tick) + 100.0) - 100;
    $display("mark run %0d: ACTIVE of the drop starts %0.1f counts after that SYNC pull, %0d frames later", run,
             (active_start - rise) / tick, active_frame_gap);
    // Shedding is due at the first frame start after the all-on when SHED
    // was written before it, and a die's all-on ends a few cycles after
    // the line rises, as above, so it can end after that frame start.
    if (written < rise - tick && offset < 0.0 && offset > -8.0) begin
      mark_late_runs++;
      mark_late_list = {mark_late_list, $sformatf(" %0d", run)};
    end

    // full set, then the drop on every die or on none
    after_frame = rise_frame + 8;
    shed_wait_leader_frame(after_frame);
    wait_cycles(FRAME_CYCLES / 2);
    full_ok = 1'b1;
    for (int d = 0; d < DIES; d++)
      if (die_state[d] != KVR_ST_RUN || shed_count[d] != 0 || die_phases[d] != live) full_ok = 1'b0;
    if (!full_ok) begin
      mark_full_errors++;
      mark_full_list = {mark_full_list, $sformatf(" %0d", run)};
    end
    shed_wait_leader_frame(switch_frame + 2);
    wait_cycles(FRAME_CYCLES / 2);
    detail = "";
    all_switched = 1'b1;
    any_switched = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      switched[d] = die_state[d] == KVR_ST_RUN && shed_epoch[d] == epoch && shed_count[d] == drop_count;
      all_switched &= switched[d];
      any_switched |= switched[d];
      detail = {
        detail, $sformatf(" die %0d epoch %0d count %0d N %0d;", d, shed_epoch[d], shed_count[d], die_phases[d])
      };
    end
    if (all_switched) begin
      outcome = "switched on every die";
      mark_switched_runs++;
    end else if (!any_switched) begin
      outcome = "cancelled on every die";
      mark_cancelled_runs++;
    end else begin
      outcome = "split";
      mark_split_runs++;
      mark_split_list = {mark_split_list, $sformatf(" %0d", run)};
    end
    $display("mark run %0d: drop of epoch %0d, F at leader frame %0d;%s %s", run, epoch, switch_frame, detail, outcome);
    if (outcome == "split") return;
    mark_wait_settled(first, longint'(KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES, settled);
    check(settled, $sformatf("mark_run%0d_settled", run), $sformatf(
          "every die on one epoch at the full count after the drop of epoch %0d", epoch));
    go_on = settled;
    mark_runs++;
  endtask

  task automatic run_mark_after();
    bit go_on;
    int run, planned;
    real correction;
    void'($value$plusargs("mark_limit=%d", mark_limit));
    void'($value$plusargs("mark_first=%d", mark_first));
    void'($value$plusargs("mark_last=%d", mark_last));
    void'($value$plusargs("mark_probes=%d", mark_probes));
    void'($value$plusargs("mark_amps=%f", mark_amps));
    planned = mark_last - mark_first + 1;
    if (!$test$plusargs("watchdog="))
      watchdog_cycles = g_die[0].cycle + longint'(planned + 1) *
          (3 * KVR_COMMIT_LEAD + 12 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    near_check = 1'b1;
    shed_start(1'b0);
    check(bit_cycles == 16, "mark_bit_time", $sformatf("BIT_CYCLES %0d", bit_cycles));
    mark_setup(mark_limit);
    mark_rises.delete();
    mark_rise_frames.delete();
    mark_record = 1'b1;
    correction = -1.0e9;
    run = 0;
    go_on = 1'b1;
    for (int target = mark_first; target <= mark_last && go_on; target++) begin
      mark_after_run(run, target, correction, go_on);
      run++;
    end
    report("mark_runs_planned", planned);
    report("mark_runs_ended", mark_runs);
    report("mark_runs_cancelled", mark_cancelled_runs);
    report("mark_runs_switched", mark_switched_runs);
    report("mark_targets_missed", mark_missed);
    if (mark_missed > 0) $display("mark: targets missed, runs left out:%s counts", mark_missed_list);
    check(mark_late_runs > 0, "mark_timing_reached", mark_late_runs > 0 ? $sformatf(
          "%0d runs (%s) with SHED written and ALERT high less than 8 counts before a leader SYNC pull",
          mark_late_runs,
          mark_late_list
          ) : "no run");
    check(mark_full_errors == 0, "mark_full_set_after_all_on", $sformatf(
          "%0d runs without the full set on every die 8 frames after the all-on%s", mark_full_errors, mark_full_list));
    check(mark_split_runs == 0, "mark_drop_on_every_die_or_none", $sformatf(
          "%0d runs with the drop in force on some dies only%s", mark_split_runs, mark_split_list));
    check(run == planned && go_on, "mark_sweep_complete", $sformatf("%0d of %0d runs", run, planned));
    shed_finish();
  endtask

  // DISPATCH
  task automatic run_mark_scenario(output bit handled);
    handled = 1'b1;
    case (scenario)
      "mark_sweep": run_mark_sweep();
      "mark_after": run_mark_after();
      default: handled = 1'b0;
    endcase
  endtask
