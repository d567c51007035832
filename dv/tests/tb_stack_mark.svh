  // SHED COMMIT ACROSS THE END OF AN ALL-ON
  // The stack runs at the full count with shedding off. Each run turns
  // shedding on (DROP 4094, ADD 4095, dwell 1) just after a leader SYNC
  // pull, so the leader asks for a drop at its next frame start, the
  // request frame. A load step of +mark_amps a phase follows at an offset
  // from the request frame's SYNC pull that moves from +mark_from to
  // +mark_to counts in steps of +mark_by (negative to step down), one
  // offset a run, and the load ramps back to light once ALERT rises.
  // Shedding is turned off at F of the drop, and the next run starts once
  // the commit of the full set that follows is in force on every die.
  int  mark_from = 1230;  // counts from the request frame's SYNC pull
  int  mark_to = 700;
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

  task automatic mark_program(input bit enable);
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        begin
          write_reg(dd, KVR_REG_SHED, enable ? ((MARK_ADD << 16) | MARK_DROP) : 32'h0);
          if (enable) write_reg(dd, KVR_REG_SHED_DWELL, 32'h1);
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

    // The dies' all-ons end a few cycles after the line rises, so a frame
    // start is taken as after the all-on from 8 cycles after the rise.
    // A follower's frame starts lie within the slot limit of the leader's.
    after_frame = mark_first_rise_after(alert_end + 8 * tick);
    after_ns = mark_rise_of(after_frame);
    commit_before = active_start < alert_end;
    config_after = after_frame >= 0 && config_end > after_ns;
    late_config = commit_before && config_after;
    timing = late_config ? "drop pending at the all-on end, CONFIG after the first frame start after it" :
        !commit_before ? "drop asked after the all-on" : "CONFIG before the first frame start after the all-on";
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
    $display("mark run %0d: leader frame %0d,%s full set %s", run, after_frame + 8, detail,
             full_ok ? "in force" : "not in force");

    // the drop at F, on every die or on none
    shed_wait_leader_frame(switch_frame + 2);
    wait_cycles(FRAME_CYCLES / 2);
    mark_program(1'b0);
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

  // DISPATCH
  task automatic run_mark_scenario(output bit handled);
    handled = 1'b1;
    case (scenario)
      "mark_sweep": run_mark_sweep();
      default: handled = 1'b0;
    endcase
  endtask
