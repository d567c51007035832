  // RE-SLOT MONITOR
  // Runs after every poll of the shedding monitor while reslot_watch is set.
  // Each configuration's slots are checked against the ordering model on its
  // active set, each epoch's first frame against F of its CONFIG, and every
  // active phase must turn on once in every leader frame outside all-on and
  // release.
  bit reslot_watch = 1'b0;
  int reslot_perm_checked = 0;
  int reslot_perm_errors = 0;
  int reslot_configs = 0;
  int reslot_switches = 0;
  int reslot_switch_errors = 0;
  int reslot_frames = 0;
  int reslot_frames_skipped = 0;
  int reslot_orphan_errors = 0;
  int reslot_extra_errors = 0;
  string reslot_counts_seen = "";

  // TURN-ONS OF EVERY PHASE
  // The watch can start anywhere in a frame, so record_from keeps the first
  // pin change seen with it on, and a frame whose window opens before that
  // is skipped rather than judged on turn-ons that were never recorded.
  real reslot_ons[PHASES][$];
  logic [2*PHASES-1:0] reslot_pins_last = '0;
  real reslot_record_from = -1.0;

  always @(die_pwm) begin
    if (reslot_watch && shed_watch) begin
      if (reslot_record_from < 0.0) reslot_record_from = $realtime;
      for (int g = 0; g < PHASES; g++)
      if (die_pwm[2*g+:2] === KVR_PWM_HIGH && reslot_pins_last[2*g+:2] !== KVR_PWM_HIGH)
        reslot_ons[g].push_back($realtime);
    end else reslot_record_from = -1.0;
    reslot_pins_last = die_pwm;
  end

  // START OF THE WATCH
  // With +reslot_watch_offset the watch starts that many cycles after a
  // leader SYNC pull once the shedding monitor polls. An offset below
  // SHED_POLL_DELAY starts it ahead of the poll of that frame, so the first
  // frame the monitor checks opens before its first record.
  bit reslot_watch_asked = 1'b0;

  task automatic reslot_watch_on();
    if ($test$plusargs("reslot_watch_offset=")) reslot_watch_asked = 1'b1;
    else reslot_watch = 1'b1;
  endtask

  initial begin
    int offset;
    longint seen;
    wait (setup_done);
    if ($value$plusargs("reslot_watch_offset=%d", offset)) begin
      wait (reslot_watch_asked && shed_watch && leader_die >= 0);
      seen = leader_frames;
      wait (leader_frames != seen);
      wait_cycles(offset);
      $display("reslot: watch on %0d cycles after the SYNC pull of leader frame %0d", offset,
               leader_frames);
      reslot_watch = 1'b1;
    end
  end

  // STACK CURRENT FROM SHARE FRAMES
  // The sum of the last die sum sent by each index in RUN, which is the S
  // of the shedding rules as every die's table holds it. It is kept for
  // every poll and logged once a share interval.
  int reslot_share_read = 0;
  int reslot_die_sum[MAX_DIES];
  bit reslot_die_seen[MAX_DIES];
  longint reslot_share_at[MAX_DIES];  // leader frame of the poll that read it
  longint reslot_switch_frame = -1;
  longint reslot_share_logged = -1;
  longint reslot_sum_frame[$];
  int reslot_sum_value[$];

  function automatic void reslot_share_update();
    int total;
    string detail;
    while (reslot_share_read < data_frames.size()) begin
      if (data_frames[reslot_share_read].ftype == KVR_FT_SHARE && data_frames[reslot_share_read].crc_ok
          && !data_frames[reslot_share_read].flagged) begin
        reslot_die_sum[data_frames[reslot_share_read].id[7:5]] =
            data_frames[reslot_share_read].payload[23:12];
        reslot_die_seen[data_frames[reslot_share_read].id[7:5]] = 1'b1;
        reslot_share_at[data_frames[reslot_share_read].id[7:5]] = leader_frames;
      end
      reslot_share_read++;
    end
    total  = 0;
    detail = "";
    for (int d = 0; d < DIES; d++)
    if (die_state[d] == KVR_ST_RUN && die_index[d] >= 0 && reslot_die_seen[die_index[d]]) begin
      total += reslot_die_sum[die_index[d]];
      detail = {detail, $sformatf(" %0d:%0d", die_index[d], reslot_die_sum[die_index[d]])};
    end
    reslot_sum_frame.push_back(leader_frames);
    reslot_sum_value.push_back(total);
    if (reslot_share_logged >= 0 && leader_frames < reslot_share_logged + SHED_INTERVAL_FRAMES)
      return;
    reslot_share_logged = leader_frames;
    $display("reslot: leader frame %0d, count %0d, S %0d codes, last SHARE of each index in RUN:%s",
             leader_frames, shed_active_eff, total, detail);
  endfunction

  // SHED DECISIONS AGAINST S
  // Each new ACTIVE of the leader is judged against S of the polls before it,
  // back to the time it can wait on DATA, by the drop and add rules of the
  // current share specification.
  // A decision that stays due for a share interval and 8 polls, with no
  // commit and no all-on, is counted as missed. quiet_frame is the later of
  // the last switch and the last ACTIVE, from which the dwell counts.
  localparam int RESLOT_DUE_POLLS = SHED_INTERVAL_FRAMES + 8;
  int reslot_active_read = 0;
  int reslot_last_active_epoch = -1;
  longint reslot_quiet_frame = -1;
  longint reslot_pending_until = -1;
  int reslot_due_polls = 0;
  int reslot_decisions = 0;
  int reslot_decision_errors = 0;
  int reslot_missed_errors = 0;

  // Frames an ACTIVE can wait on DATA behind the SHARE frames of every die.
  function automatic int reslot_bus_slack();
    return (DIES + 1) * TOTAL_BITS * bit_cycles / FRAME_CYCLES + 4;
  endfunction

  function automatic bit reslot_s_met(input longint from, input longint to, input bit drop,
                                      input int count);
    for (int i = reslot_sum_frame.size() - 1; i >= 0 && reslot_sum_frame[i] >= from; i--)
    if (reslot_sum_frame[i] <= to)
      if (drop ? reslot_sum_value[i] < shed_drop * (count - 1) : reslot_sum_value[i] > shed_add * count)
        return 1'b1;
    return 1'b0;
  endfunction

  // A full switch since the last ACTIVE makes the leader commit the full set
  // again, also when the count in force is already full (rule 1).
  int reslot_marks_at_active = 0;

  task automatic reslot_check_decisions(input int leader);
    int count, target, live_dies, minimum;
    bit ok, due, marked;
    longint at, earliest;
    count = shed_active_eff;
    live_dies = 0;
    for (int d = 0; d < DIES; d++) if (die_state[d] == KVR_ST_RUN && shed_live(d) != 0) live_dies++;
    minimum = (live_dies >= 2) ? 2 : 1;

    // new ACTIVE frames of the leader
    while (reslot_active_read < shed_frames.size()) begin
      shed_frame_t item;
      item = shed_frames[reslot_active_read];
      reslot_active_read++;
      if (item.frame.ftype != KVR_FT_ACTIVE || item.frame.id[7:5] != die_index[leader] ||
          int'(item.frame.id[4:0]) == reslot_last_active_epoch)
        continue;
      reslot_last_active_epoch = item.frame.id[4:0];
      at = item.leader_frame;
      target = item.frame.payload[23:18];
      if (target == 0) target = shed_live_total;
      marked = sync_marks > reslot_marks_at_active;
      reslot_marks_at_active = sync_marks;
      reslot_quiet_frame = at;
      reslot_pending_until = at + KVR_COMMIT_LEAD + 16;
      reslot_due_polls = 0;
      earliest = at - reslot_bus_slack();
      if (!shed_complete || reslot_sum_frame.size() == 0 || reslot_sum_frame[0] > earliest ||
          under_all_on(
              item.at - 8 * PERIOD_COUNTS * CLK_NS, item.at, CLK_NS
          ))
        continue;
      reslot_decisions++;
      if (target == count - 1) ok = reslot_s_met(earliest, at, 1'b1, count);
      else if (target == count + 1 || (target == shed_live_total && target > count))
        ok = reslot_s_met(earliest, at, 1'b0, count) || target == shed_live_total;
      else ok = target == shed_live_total && marked;
      $display("reslot: ACTIVE epoch %0d count %0d at leader frame %0d, in force %0d, S %0d",
               item.frame.id[4:0], target, at, count, reslot_sum_value[$]);
      if (!ok) begin
        reslot_decision_errors++;
        if (reslot_decision_errors <= REPORT_LIMIT)
          $display(
              "reslot monitor: ACTIVE count %0d at leader frame %0d from %0d, S %0d, DROP %0d, ADD %0d",
              target,
              at,
              count,
              reslot_sum_value[$],
              shed_drop,
              shed_add
          );
      end
    end

    // a decision due and not taken
    if (!shed_complete || leader_frames < reslot_pending_until ||
        leader_frames < reslot_quiet_frame + shed_dwell + 2 ||
        under_all_on(
            $realtime - 8 * PERIOD_COUNTS * CLK_NS, $realtime, CLK_NS
        )) begin
      reslot_due_polls = 0;
      return;
    end
    due = (count > minimum && reslot_sum_value[$] < shed_drop * (count - 1)) ||
        (count < shed_live_total && reslot_sum_value[$] > shed_add * count);

    // A member that joined decides nothing until it has sent SHARE, so every
    // die must have sent one since the last switch.
    for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN && die_index[d] >= 0)
        if (!reslot_die_seen[die_index[d]] || reslot_share_at[die_index[d]] <= reslot_switch_frame)
          due = 1'b0;
    reslot_due_polls = due ? reslot_due_polls + 1 : 0;
    if (reslot_due_polls == RESLOT_DUE_POLLS) begin
      reslot_missed_errors++;
      if (reslot_missed_errors <= REPORT_LIMIT)
        $display(
            "reslot monitor: decision due for %0d polls at leader frame %0d, count %0d, S %0d",
            RESLOT_DUE_POLLS,
            leader_frames,
            count,
            reslot_sum_value[$]
        );
    end
  endtask

  // STATE OF THE LAST POLL
  bit reslot_last_valid = 1'b0;
  bit reslot_last_complete = 1'b0;
  int reslot_last_leader = -1;
  int reslot_last_epoch = -1;
  int reslot_last_number = 0;
  int reslot_last_phases = 0;
  longint reslot_last_frame = -1;
  real reslot_last_rise = 0.0;
  bit [3:0] reslot_last_active[DIES];
  bit reslot_last_run[DIES];
  int reslot_last_slot[DIES][4];
  int reslot_older_slot[DIES][4];  // at the poll before the last
  int reslot_older_phases = 0;

  // MODEL SLOTS OF THE CONFIGURATION IN FORCE
  int reslot_model_key = -1;
  int reslot_model_slot[TLM_PHASES];

  // Shed phases and phases of dies outside the configuration are absent to
  // the search, as the sequencer's pending computation sees them.
  task automatic reslot_model(input int leader, input int count);
    bit [3:0] mask[DIES];
    int times[TLM_PHASES];
    int g;
    string detail;
    shed_expected(count, leader, mask);
    for (g = 0; g < TLM_PHASES; g++) times[g] = TLM_CHARGE_ABSENT;
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        g = expected.global_phase[d][p];
        if (g >= 0 && die_state[d] == KVR_ST_RUN && mask[d][p]) times[g] = table_times[g];
      end
    search_slots(expected.phases_enum, times, DUTY_NOMINAL, 1'b0, reslot_model_slot);
    reslot_configs++;
    reslot_counts_seen = {reslot_counts_seen, $sformatf(" %0d", count)};
    detail = "";
    for (g = 0; g < expected.phases_enum; g++)
      if (reslot_model_slot[g] >= 0)
        detail = {detail, $sformatf(" g%0d:%0d", g, reslot_model_slot[g])};
    $display("reslot: epoch %0d count %0d, model slots%s", shed_epoch[leader], count, detail);
  endtask

  task automatic reslot_check_slots(input int leader, input int count);
    int key, g, bad;
    string detail;
    key = (die_index[leader] * 64 + shed_epoch[leader]) * 64 + count;
    if (key != reslot_model_key) begin
      reslot_model(leader, count);
      reslot_model_key = key;
    end
    reslot_perm_checked++;
    bad = 0;
    detail = "";
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++)
        if (die_state[d] == KVR_ST_RUN && die_active[d][p]) begin
          g = expected.global_phase[d][p];
          if (g < 0 || die_slot[d][p] != reslot_model_slot[g]) begin
            bad++;
            detail = {
              detail,
              $sformatf(
                  " die %0d phase %0d g%0d slot %0d model %0d",
                  d,
                  p,
                  g,
                  die_slot[d][p],
                  (g < 0) ? -1 : reslot_model_slot[g]
              )
            };
          end
        end
    if (bad > 0) begin
      reslot_perm_errors++;
      if (reslot_perm_errors <= REPORT_LIMIT)
        $display(
            "reslot monitor: epoch %0d, %0d slots off the ordering model:%s at leader frame %0d",
            shed_epoch[leader],
            bad,
            detail,
            leader_frames
        );
    end
  endtask

  // The first poll of a new epoch must fall in frame F of its CONFIG, and the
  // poll before it in an earlier frame.
  task automatic reslot_check_switch(input int leader);
    int f_bits, now, gap, distance;
    f_bits = -1;
    for (int i = shed_frames.size() - 1; i >= 0 && f_bits < 0; i--)
      if (shed_frames[i].frame.ftype == KVR_FT_CONFIG && shed_frames[i].frame.id[7:5] == die_index[leader]
        && shed_frames[i].frame.id[4:0] == shed_epoch[leader])
        f_bits = int'(shed_frames[i].frame.payload[6:0]);
    reslot_switches++;
    now = shed_frame_number[leader] & 1023;
    gap = (now - reslot_last_number) & 1023;
    distance = (f_bits * 8 - reslot_last_number) & 1023;
    $display("reslot: epoch %0d in force at frame %0d, F %0d, previous poll at frame %0d",
             shed_epoch[leader], now, f_bits * 8, reslot_last_number);
    if (f_bits < 0 || distance < 1 || distance > gap) begin
      reslot_switch_errors++;
      if (reslot_switch_errors <= REPORT_LIMIT)
        $display(
            "reslot monitor: epoch %0d seen at frame %0d, previous poll at %0d, F %0d",
            shed_epoch[leader],
            now,
            reslot_last_number,
            (f_bits < 0) ? -1 : f_bits * 8
        );
    end
  endtask

  // Turn-ons of the last frame, from half a slot before its start to half a
  // slot before the next, each slot taken at the N of its own frame. A
  // phase whose new slot at a switch comes while the pulse of its old slot
  // may still be high, or inside the minimum off time after it, loses that
  // request, as the lock section specifies, so a missing turn-on within
  // RESLOT_HIGH_COUNTS of the last one in the frame of a slot change is
  // counted apart.
  localparam real RESLOT_HIGH_COUNTS = 64.0;  // about twice the on-time at 0.7 V from 12 V
  int reslot_dropped = 0;

  task automatic reslot_check_frame(input int leader);
    real tick, from, to, rise;
    int count, g;
    tick = clock_ns[leader];
    rise = leader_rises[$];
    from = reslot_last_rise - PERIOD_COUNTS / (2.0 * reslot_last_phases) * tick;
    to   = rise - PERIOD_COUNTS / (2.0 * die_phases[leader]) * tick;
    if (reslot_record_from < 0.0 || from < reslot_record_from || under_all_on(from, to, tick) ||
        near_release(from, to, tick)) begin
      reslot_frames_skipped++;
      return;
    end
    reslot_frames++;
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++)
        if (reslot_last_run[d] && reslot_last_active[d][p]) begin
          g = d * P + p;
          count = 0;
          for (int i = 0; i < reslot_ons[g].size(); i++)
          if (reslot_ons[g][i] >= from && reslot_ons[g][i] < to) count++;
          if (count == 0) begin
            string times;
            real expected, last;
            times = "";
            last  = -1.0e15;
            for (int i = 0; i < reslot_ons[g].size(); i++) begin
              times = {times, $sformatf(" %0.1f", (reslot_ons[g][i] - reslot_last_rise) / tick)};
              if (reslot_ons[g][i] < from) last = reslot_ons[g][i];
            end
            expected = reslot_last_rise +
                slot_time(reslot_last_slot[d][p], PERIOD_FIXED, reslot_last_phases) * tick;
            if (reslot_last_slot[d][p] != reslot_older_slot[d][p] &&
                expected - last < RESLOT_HIGH_COUNTS * tick) begin
              reslot_dropped++;
              $display(
                  "reslot: die %0d phase %0d slot %0d of %0d to %0d of %0d at leader frame %0d, turn-on lost %0.1f counts after the last",
                  d, p, reslot_older_slot[d][p], reslot_older_phases, reslot_last_slot[d][p],
                  reslot_last_phases, leader_frames - 1, (expected - last) / tick);
            end else begin
              reslot_orphan_errors++;
              if (reslot_orphan_errors <= REPORT_LIMIT)
                $display(
                    "reslot monitor: die %0d phase %0d (slot %0d of %0d, was %0d of %0d) off in leader frame %0d, window %0.1f to %0.1f, turn-ons at%s",
                    d,
                    p,
                    reslot_last_slot[d][p],
                    reslot_last_phases,
                    reslot_older_slot[d][p],
                    reslot_older_phases,
                    leader_frames - 1,
                    (from - reslot_last_rise) / tick,
                    (to - reslot_last_rise) / tick,
                    times
                );
            end
          end else if (count > 1) begin
            reslot_extra_errors++;
            if (reslot_extra_errors <= REPORT_LIMIT)
              $display(
                  "reslot monitor: phase %0d of die %0d turned on %0d times in leader frame %0d",
                  p,
                  d,
                  count,
                  leader_frames - 1
              );
          end
        end
  endtask

  // The configuration in force is known when the stack is complete, or,
  // while a die is out, when every die in RUN holds the leader's epoch and
  // the active phases of the dies in RUN make up N.
  function automatic bit reslot_config_known(input int leader, output int count);
    int live_total, active_total;
    live_total = 0;
    active_total = 0;
    count = shed_active_eff;
    if (shed_complete) return 1'b1;
    for (int d = 0; d < DIES; d++)
    if (die_state[d] == KVR_ST_RUN) begin
      if (shed_epoch[d] != shed_epoch[leader] || shed_count[d] != shed_count[leader]) return 1'b0;
      live_total += $countones(shed_live(d));
      active_total += $countones(die_active[d]);
    end
    count = (shed_count[leader] == 0 || shed_count[leader] >= live_total) ? live_total :
        shed_count[leader];
    return active_total == count && die_phases[leader] == count;
  endfunction

  task automatic reslot_check();
    int leader, count;
    bit same_leader, known;

    leader = leader_die;
    if (leader < 0 || leader_rises.size() == 0 || die_phases[leader] <= 0) begin
      reslot_last_valid = 1'b0;
      return;
    end
    same_leader = reslot_last_valid && reslot_last_leader == leader;
    known = reslot_config_known(leader, count);
    if (same_leader && reslot_last_complete && known && leader_frames == reslot_last_frame + 1)
      reslot_check_frame(leader);
    else if (reslot_last_valid) reslot_frames_skipped++;
    if (same_leader && shed_epoch[leader] != reslot_last_epoch) begin
      reslot_check_switch(leader);
      if (leader_frames > reslot_quiet_frame) reslot_quiet_frame = leader_frames;
      reslot_switch_frame  = leader_frames;
      reslot_pending_until = -1;
    end
    if (known) reslot_check_slots(leader, count);
    reslot_share_update();
    if (same_leader) reslot_check_decisions(leader);

    reslot_last_valid = 1'b1;
    reslot_last_complete = known;
    reslot_last_leader = leader;
    reslot_last_epoch = shed_epoch[leader];
    reslot_last_number = shed_frame_number[leader] & 1023;
    reslot_older_phases = reslot_last_phases;
    reslot_last_phases = die_phases[leader];
    reslot_last_frame = leader_frames;
    reslot_last_rise = leader_rises[$];
    for (int d = 0; d < DIES; d++) begin
      reslot_last_active[d] = die_active[d];
      reslot_last_run[d] = die_state[d] == KVR_ST_RUN;
      for (int p = 0; p < 4; p++) begin
        reslot_older_slot[d][p] = reslot_last_slot[d][p];
        reslot_last_slot[d][p]  = die_slot[d][p];
      end
    end
    for (int g = 0; g < PHASES; g++)
      while (reslot_ons[g].size() > 0 && reslot_ons[g][0] < reslot_last_rise - 2 * PERIOD_COUNTS * CLK_NS)
        void'(reslot_ons[g].pop_front());
  endtask

  // The shedding monitor's check runs to its end in the time step of the
  // count, so this process sees the finished poll.
  initial begin
    wait (setup_done);
    forever begin
      @(shed_polls);
      if (reslot_watch && shed_watch) reslot_check();
    end
  end

  task automatic reslot_finish();
    check(reslot_perm_checked > 0 && reslot_frames > 0, "reslot_monitor_ran", $sformatf(
          "%0d polls, %0d frames checked, %0d skipped",
          reslot_perm_checked,
          reslot_frames,
          reslot_frames_skipped
          ));
    check(reslot_perm_errors == 0, "reslot_slots_match_ordering_model", $sformatf(
          "%0d of %0d polls off the model over %0d configurations, counts%s",
          reslot_perm_errors,
          reslot_perm_checked,
          reslot_configs,
          reslot_counts_seen
          ));
    check(reslot_switches > 0 && reslot_switch_errors == 0, "reslot_switch_at_f", $sformatf(
          "%0d of %0d epochs not first seen in frame F", reslot_switch_errors, reslot_switches));
    check(reslot_orphan_errors == 0, "reslot_active_phase_switches", $sformatf(
          "%0d active phases without a turn-on in %0d frames", reslot_orphan_errors, reslot_frames
          ));
    check(reslot_extra_errors == 0, "reslot_one_turn_on_a_frame", $sformatf(
          "%0d phases with two or more turn-ons in a frame", reslot_extra_errors));
    check(reslot_decision_errors == 0, "reslot_decisions_follow_s", $sformatf(
          "%0d of %0d shed decisions not allowed by S from the SHARE frames",
          reslot_decision_errors,
          reslot_decisions
          ));
    check(reslot_missed_errors == 0, "reslot_no_missed_decision", $sformatf(
          "%0d decisions due for %0d polls and not taken", reslot_missed_errors, RESLOT_DUE_POLLS));
    report("reslot_configurations", reslot_configs);
    report("reslot_turn_ons_lost_at_a_slot_change", reslot_dropped);
    report("reslot_frames_skipped", reslot_frames_skipped);
  endtask

  // RELEASE DURING A RE-SLOT
  // The load falls below the drop level, and once a shed commit is pending
  // it is released at F - release_offset. The commit must switch at its F,
  // no other commit may start before F, and the next shed decision waits
  // for the dwell after F and for S to fall below the drop level.
  real reslot_release_from = 1.5;  // a phase, below DROP at every count above 3
  int  reslot_release_offset = 8;  // frames before F

  task automatic run_reslot_release();
    bit found, early;
    int epoch, count, skips, next_epoch, next_count;
    longint switch_frame, next_frame, due_frame, limit;
    real release_at;
    void'($value$plusargs("release_from=%f", reslot_release_from));
    void'($value$plusargs("release_offset=%d", reslot_release_offset));
    reslot_watch_on();
    near_check = 1'b1;
    shed_start(1'b1);
    shed_set_load(reslot_release_from * PHASES, shed_ramp_frames / 4);
    shed_wait_commit(found, epoch, count, switch_frame);
    if (!found) begin
      shed_finish();
      reslot_finish();
      return;
    end
    shed_wait_leader_frame(switch_frame - reslot_release_offset);
    skips = skip_starts.size();
    release_at = $realtime;
    $display(
        "tb_stack: release to %0.2f A a phase at leader frame %0d, in the re-slot of epoch %0d to count %0d with F at %0d",
        shed_low_amps, leader_frames, epoch, count, switch_frame);
    shed_set_load(shed_low_amps * PHASES, 0);
    shed_wait_leader_frame(switch_frame + 2);
    check(skip_starts.size() > skips, "reslot_release_seen", $sformatf(
          "%0d skip starts after the release", skip_starts.size() - skips));
    check(shed_switched_at(epoch) == switch_frame, "reslot_release_switch_at_f", $sformatf(
          "epoch %0d in force from leader frame %0d, F at %0d",
          epoch,
          shed_switched_at(
              epoch
          ),
          switch_frame
          ));
    early = 1'b0;
    foreach (shed_frames[i])
      if (shed_frames[i].at > release_at && shed_frames[i].leader_frame < switch_frame &&
        (shed_frames[i].frame.ftype == KVR_FT_ACTIVE || shed_frames[i].frame.ftype == KVR_FT_CONFIG)
        && shed_frames[i].frame.id[4:0] != epoch)
        early = 1'b1;
    check(!early, "reslot_release_waits_for_commit", "no other commit before F of the pending one");

    // The next decision is a drop at the first frame after F and the dwell
    // at which S from the SHARE frames is below DROP x (C - 1). The ACTIVE
    // frame can wait on DATA behind a SHARE frame of every die.
    limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) *
        FRAME_CYCLES;
    next_epoch = -1;
    while (next_epoch < 0 && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      foreach (shed_frames[i])
      if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE && shed_frames[i].at > release_at &&
          shed_frames[i].frame.id[4:0] != epoch && next_epoch < 0) begin
        next_epoch = shed_frames[i].frame.id[4:0];
        next_count = shed_frames[i].frame.payload[23:18];
        next_frame = shed_frames[i].leader_frame;
      end
    end
    due_frame = -1;
    foreach (reslot_sum_frame[i])
      if (due_frame < 0 && reslot_sum_frame[i] >= switch_frame + shed_dwell &&
        reslot_sum_value[i] < shed_drop * (count - 1))
        due_frame = reslot_sum_frame[i];
    check(next_epoch >= 0 && next_count == count - 1, "reslot_release_decides_again", $sformatf(
          "next ACTIVE epoch %0d count %0d at leader frame %0d, pending count %0d",
          next_epoch,
          next_count,
          next_frame,
          count
          ));
    check(
        next_frame >= switch_frame + shed_dwell - 1 && due_frame >= 0 &&
          next_frame <= due_frame + reslot_bus_slack(),
        "reslot_release_decision_frame", $sformatf(
        "next ACTIVE at leader frame %0d, F %0d, dwell %0d, S below %0d from frame %0d",
        next_frame,
        switch_frame,
        shed_dwell,
        shed_drop * (count - 1),
        due_frame
        ));
    shed_wait_count(shed_low_count, 1'b1, "reslot_release_shed_continues");
    shed_wait_frames(SHED_INTERVAL_FRAMES);
    shed_finish();
    reslot_finish();
  endtask

  // RE-SLOT BY A JUMP IN N
  // Thresholds far above any S drop one phase a commit down to jump_count,
  // and shedding is then disabled, so the leader commits every live phase
  // at once and N rises from jump_count or less to L at one F.
  int reslot_jump_count = 16;

  task automatic run_reslot_jump();
    int from, start_count;
    longint limit;
    void'($value$plusargs("jump_count=%d", reslot_jump_count));
    reslot_watch_on();
    near_check = 1'b1;
    shed_start(1'b1);
    from = shed_history.size() - 1;
    shed_wait_count(reslot_jump_count, 1'b1, "reslot_jump_down");
    check(shed_monotonic(from, 1'b1), "reslot_jump_down_monotonic", "one drop a commit, no add");
    start_count = shed_active_eff;
    shed_drop = 0;
    shed_add = 0;
    $display("tb_stack: shedding disabled at count %0d, leader frame %0d", start_count,
             leader_frames);
    shed_program(1'b1);
    shed_wait_count(shed_live_total, 1'b0, "reslot_jump_full");
    for (int i = shed_history.size() - 1; i > from; i--)
      if (shed_count_eff(shed_history[i].count) == shed_live_total) begin
        check(shed_count_eff(shed_history[i-1].count) <= reslot_jump_count, "reslot_jump_at_one_f",
              $sformatf(
              "count %0d to %0d at leader frame %0d",
              shed_count_eff(
                  shed_history[i-1].count
              ),
              shed_live_total,
              shed_history[i].leader_frame
              ));
        break;
      end
    shed_wait_frames(2 * SHED_INTERVAL_FRAMES);
    shed_finish();
    reslot_finish();
  endtask

  // FULL SET AFTER A LOAD STEP
  // Thresholds above any S shed one phase a commit down to +full_count, and
  // are then set so that no rule applies (DROP 1, ADD 4095). The load then
  // rises to +full_amps a phase at +full_slew A/ns. Every live phase must
  // have its high side on within STEP_LIMIT cycles of the first detection.
  // The full set must be in force +full_delay frames after the first frame
  // start that follows the last all-on before the mark, and from that switch frame
  // on every live phase turns on once a frame at its slot of the full set.
  // Shedding is then enabled again and must drop a phase.
  // A die's all-on ends a few cycles after the ALERT line rises, so the
  // first frame start taken is 8 cycles or more after it.
  int reslot_full_count = 2;
  real reslot_full_amps = 10.0;  // a phase, after the step
  real reslot_full_slew = 0.5;  // A/ns
  int reslot_full_delay = 1;  // frames from the first frame start after all-on
  int reslot_full_frames = 64;  // frames checked against the full-set slots
  int reslot_full_settle = 300;  // frames of slot checks before shedding
  int reslot_full_slot[PHASES];
  bit reslot_full_record = 1'b0;
  turn_on_t reslot_full_ons[$];
  real reslot_full_offs[PHASES][$];  // ends of pulses, for the minimum off time
  logic [2*PHASES-1:0] reslot_full_pins_last = '0;
  real reslot_full_rises[$];  // leader frame starts while recording
  longint reslot_full_rise_frames[$];

  // One die that cannot see the switch: its SYNC pin open from before the
  // step (+full_fallback_die), or its SYNC input cut in the middle of every
  // leader pulse from the end of the all-on until the marked pulse has gone
  // by (+full_mark_lost_die).
  int reslot_full_victim = -1;
  bit reslot_full_fallback = 1'b0;
  bit reslot_full_cut_armed = 1'b0;
  int reslot_full_cuts = 0;
  int reslot_full_cut_marks = 0;  // marked pulses cut at the victim
  longint reslot_full_mark_return = -1;  // full switch of the first mark after the cut one
  real reslot_full_victim_ons[$];

  always @(die_pwm) begin
    if (reslot_full_record)
      for (int g = 0; g < PHASES; g++) begin
        if (die_pwm[2*g+:2] === KVR_PWM_HIGH && reslot_full_pins_last[2*g+:2] !== KVR_PWM_HIGH) begin
          turn_on_t item;
          item.die = g / P;
          item.phase = g % P;
          item.at = $realtime;
          reslot_full_ons.push_back(item);
          if (item.die == reslot_full_victim) reslot_full_victim_ons.push_back(item.at);
        end
        if (die_pwm[2*g+:2] !== KVR_PWM_HIGH && reslot_full_pins_last[2*g+:2] === KVR_PWM_HIGH)
          reslot_full_offs[g].push_back($realtime);
      end
    reslot_full_pins_last = die_pwm;
  end

  always @(leader_frames)
    if (reslot_full_record && leader_rises.size() > 0) begin
      reslot_full_rises.push_back(leader_rises[$]);
      reslot_full_rise_frames.push_back(leader_frames);
    end

  // +full_trace prints every die's on-time, integrator and share error at
  // each leader frame start while recording.
  always @(leader_frames)
    if (reslot_full_record && $test$plusargs("full_trace")) begin
      string line;
      line = "";
      for (int d = 0; d < DIES; d++)
        line = {line, $sformatf(" %0d:%0.1f/%0d/%0d", d, real'(trace_ontime[d]) / 256.0, trace_integ[d] >>> 12,
                                trace_share[d])};
      $display("reslot trace: leader frame %0d vout %0.4f ALERT %0d on-time/integ/share%s", leader_frames, vout,
               alert_low, line);
    end

  always @(sync_marks)
    if (reslot_full_record && reslot_full_cut_marks > 0 && !reslot_full_cut_armed && reslot_full_mark_return < 0)
      reslot_full_mark_return = full_switch_frame;

  // Half a pulse after each leader fall the victim's input is cut until the
  // line rises again, so it accepts the fall and reads the pulse short.
  initial begin
    real cut_at;
    int marks;
    wait (setup_done);
    forever begin
      @(negedge sync_line);
      if (reslot_full_cut_armed && reslot_full_victim >= 0) begin
        marks = sync_marks;
        cut_at = $realtime;
        #(SYNC_WIDTH / 2 * CLK_NS);
        if (sync_line === 1'b0) begin
          sync_pin_open[reslot_full_victim] = 1'b1;
          reslot_full_cuts++;
          wait (sync_line !== 1'b0);
          #(2 * CLK_NS);
          sync_pin_open[reslot_full_victim] = 1'b0;
          if (sync_marks > marks) begin
            reslot_full_cut_marks++;
            reslot_full_cut_armed = 1'b0;
            $display("reslot: marked pulse from %0.3f us cut at die %0d", cut_at / 1000.0,
                     reslot_full_victim);
          end
        end
      end
    end
  end

  // LOAD RELEASE AT EACH DIE
  // The testbench's own detector of two samples below the release window.
  real reslot_skip_from[DIES][$];
  real reslot_skip_to[DIES][$];

  for (genvar sd = 0; sd < DIES; sd++) begin : g_reslot_skip
    always @(g_die[sd].skipping)
      if (reslot_full_record) begin
        if (g_die[sd].skipping) reslot_skip_from[sd].push_back($realtime);
        else reslot_skip_to[sd].push_back($realtime);
      end
  end

  function automatic bit reslot_full_skipping(input int d, input real at, input real tick);
    for (int i = 0; i < reslot_skip_from[d].size(); i++)
      if (at >= reslot_skip_from[d][i] - 2 * tick &&
          (i >= reslot_skip_to[d].size() || at <= reslot_skip_to[d][i] + 4 * tick))
        return 1'b1;
    return 1'b0;
  endfunction

  // The all-on itself, from a few cycles before the first pull to the cycles
  // in which every die sees the line high again.
  function automatic bit reslot_full_forced(input real from, input real to, input real tick);
    for (int k = alert_starts.size() - 1; k >= 0; k--)
      if (to >= alert_starts[k] - 4 * tick && (k >= alert_ends.size() || from <= alert_ends[k] + 16 * tick))
        return 1'b1;
    return 1'b0;
  endfunction

  // Slots of every live phase from the ordering model, with the charge
  // times of the start-up walk.
  task automatic reslot_full_model(output int live);
    int times[TLM_PHASES];
    int slots[TLM_PHASES];
    int g;
    string detail;
    for (g = 0; g < TLM_PHASES; g++) times[g] = TLM_CHARGE_ABSENT;
    live = 0;
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        g = expected.global_phase[d][p];
        if (g >= 0 && die_state[d] == KVR_ST_RUN && shed_is_live(d, p)) begin
          times[g] = table_times[g];
          live++;
        end
      end
    search_slots(expected.phases_enum, times, DUTY_NOMINAL, 1'b0, slots);
    detail = "";
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        g = expected.global_phase[d][p];
        reslot_full_slot[d*P+p] = (g >= 0) ? slots[g] : -1;
        detail = {detail, $sformatf(" %0d.%0d:%0d", d, p, reslot_full_slot[d*P+p])};
      end
    $display("reslot: full set of %0d phases, model slots die.phase:slot%s", live, detail);
  endtask

  // FRAME CHECK
  int reslot_full_missing = 0;
  int reslot_full_extra = 0;
  int reslot_full_wrong = 0;
  int reslot_full_checked = 0;
  int reslot_full_frames_checked = 0;
  int reslot_full_skipped = 0;  // frames that overlap an all-on
  real reslot_full_worst = 0.0;
  int reslot_full_lost = 0;  // held by the minimum off time at the switch
  int reslot_full_released = 0;  // skipped by a load release of the die
  int reslot_full_victim_held = 0;

  // A phase whose last pulse, or the minimum off time after it, runs into
  // the switch frame is held low until that time has passed, and its slot
  // skips the frame when it falls inside it. The pin flop and the frame
  // offset between dies give a margin of a few cycles.
  function automatic bit reslot_full_off_hold(input int g, input real rise, input real tick);
    real slot_at, last_on, last_off;
    slot_at = rise + slot_time(reslot_full_slot[g], PERIOD_FIXED, shed_live_total) * tick;
    last_on = -1.0e15;
    foreach (reslot_full_ons[i])
    if (reslot_full_ons[i].die * P + reslot_full_ons[i].phase == g && reslot_full_ons[i].at <= rise)
      last_on = reslot_full_ons[i].at;
    last_off = -1.0e15;
    for (int i = 0; i < reslot_full_offs[g].size(); i++)
      if (reslot_full_offs[g][i] > last_on && last_off < last_on) last_off = reslot_full_offs[g][i];
    return last_off + (KVR_MIN_TIME_RESET[15:8] + 2) * tick > rise - 4 * tick &&
        slot_at <= last_off + (KVR_MIN_TIME_RESET[15:8] + 2 + slot_limit) * tick;
  endfunction

  // One leader frame, from half a slot before its start to half a slot
  // before the next, against the full-set slots. The victim's phases must
  // stay off while it holds them (victim_off), and are checked with the
  // fallback limit when its SYNC pin is open.
  task automatic reslot_full_frame(input real rise, input real next_rise, input int live,
                                   input longint frame, input bit switch_frame, input bit victim_off);
    real tick, slot_len, error, limit;
    int seen[PHASES], bin, g;
    tick = clock_ns[leader_die];
    slot_len = PERIOD_COUNTS / live * tick;
    if (reslot_full_forced(rise - slot_len / 2.0, next_rise - slot_len / 2.0, tick)) begin
      reslot_full_skipped++;
      return;
    end
    reslot_full_frames_checked++;
    foreach (seen[i]) seen[i] = 0;
    foreach (reslot_full_ons[i]) begin
      if (reslot_full_ons[i].at < rise - slot_len / 2.0 || reslot_full_ons[i].at >= next_rise - slot_len / 2.0)
        continue;
      g = reslot_full_ons[i].die * P + reslot_full_ons[i].phase;
      seen[g]++;
      reslot_full_checked++;
      limit = (reslot_full_fallback && g / P == reslot_full_victim) ? FALLBACK_LIMIT : slot_limit;
      bin = $rtoi((reslot_full_ons[i].at - rise) / slot_len + 0.5 + 1000.0) - 1000;
      error = (reslot_full_ons[i].at - rise) / tick - slot_time(reslot_full_slot[g], PERIOD_FIXED, live);
      if ((error < 0 ? -error : error) > reslot_full_worst) reslot_full_worst = (error < 0 ? -error : error);
      if ((bin != reslot_full_slot[g] && limit <= slot_limit) || error > limit || error < -limit) begin
        reslot_full_wrong++;
        if (reslot_full_wrong <= REPORT_LIMIT)
          $display(
              "reslot monitor: die %0d phase %0d of slot %0d turned on %0.2f counts off, in slot %0d of leader frame %0d",
              g / P, g % P, reslot_full_slot[g], error, bin, frame);
      end
    end
    for (g = 0; g < PHASES; g++) begin
      if (reslot_full_slot[g] < 0) continue;
      if (victim_off && g / P == reslot_full_victim) begin
        if (seen[g] == 0) begin
          reslot_full_victim_held++;
          continue;
        end
        reslot_full_extra++;
        if (reslot_full_missing + reslot_full_extra <= 2 * REPORT_LIMIT)
          $display("reslot monitor: die %0d phase %0d turned on in leader frame %0d while its die holds it off",
                   g / P, g % P, frame);
        continue;
      end
      if (seen[g] == 1) continue;
      if (seen[g] == 0 && switch_frame && reslot_full_off_hold(g, rise, tick)) begin
        reslot_full_lost++;
        $display("reslot: die %0d phase %0d of slot %0d held low by the minimum off time in the switch frame %0d",
                 g / P, g % P, reslot_full_slot[g], frame);
        continue;
      end
      if (seen[g] == 0 && reslot_full_skipping(
              g / P, rise + slot_time(reslot_full_slot[g], PERIOD_FIXED, live) * tick, tick
          )) begin
        reslot_full_released++;
        $display("reslot: die %0d phase %0d of slot %0d skipped by the die's load release in leader frame %0d",
                 g / P, g % P, reslot_full_slot[g], frame);
        continue;
      end
      if (seen[g] == 0) reslot_full_missing++;
      else reslot_full_extra++;
      if (reslot_full_missing + reslot_full_extra <= 2 * REPORT_LIMIT) begin
        string times;
        real last_off;
        times = "";
        foreach (reslot_full_ons[i])
        if (reslot_full_ons[i].die * P + reslot_full_ons[i].phase == g &&
            reslot_full_ons[i].at > rise - PERIOD_COUNTS * tick &&
            reslot_full_ons[i].at < next_rise + PERIOD_COUNTS * tick)
          times = {times, $sformatf(" %0.1f", (reslot_full_ons[i].at - rise) / tick)};
        last_off = -1.0e15;
        for (int i = 0; i < reslot_full_offs[g].size(); i++)
          if (reslot_full_offs[g][i] < next_rise) last_off = reslot_full_offs[g][i];
        $display(
            "reslot monitor: die %0d phase %0d of slot %0d turned on %0d times in leader frame %0d, turn-ons at%s counts from its start, last pulse end at %0.1f",
            g / P, g % P, reslot_full_slot[g], seen[g], frame, times, (last_off - rise) / tick);
      end
    end
  endtask

  // Rise of a leader frame among those recorded, or -1.
  function automatic real reslot_full_rise_of(input longint frame);
    foreach (reslot_full_rise_frames[i]) if (reslot_full_rise_frames[i] == frame) return reslot_full_rises[i];
    return -1.0;
  endfunction

  // LEADER LOST DURING ALL-ON
  // Every high-side turn-on of the stack is counted, whatever its slot.
  int reslot_full_edges;
  logic [2*PHASES-1:0] reslot_full_edge_last;

  always @(die_pwm) begin
    for (int g = 0; g < PHASES; g++)
      if (die_pwm[2*g+:2] === KVR_PWM_HIGH && reslot_full_edge_last[2*g+:2] !== KVR_PWM_HIGH)
        reslot_full_edges++;
    reslot_full_edge_last = die_pwm;
  end

  // The leader is held in reset from the middle of the all-on. A die that
  // drops out must not take the rail down, so some phase of the other dies
  // must turn on in every frame once the all-on is over.
  task automatic reslot_full_leader_lost(input int lost, input int frames);
    int silent, watched, skipped, first_silent, edges;
    longint limit;
    bit under;
    // no leader until the election, and the lost die's slots stay empty
    stack_transient = 1'b1;
    reset_die(lost, 1'b1);
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (alert_low && g_die[0].cycle < limit) wait_cycles(16);
    wait_cycles(2 * FRAME_CYCLES);
    silent = 0;
    watched = 0;
    skipped = 0;
    first_silent = -1;
    for (int k = 0; k < frames; k++) begin
      edges = reslot_full_edges;
      under = alert_low;
      repeat (FRAME_CYCLES / 16) begin
        wait_cycles(16);
        if (alert_low) under = 1'b1;
      end
      if (under) begin
        skipped++;
        continue;
      end
      watched++;
      if (reslot_full_edges == edges) begin
        silent++;
        if (first_silent < 0) first_silent = k;
      end
    end
    $display("reslot: leader die %0d held in reset, %0d of %0d frames with no turn-on, first %0d, %0d under all-on",
             lost, silent, watched, first_silent, skipped);
    check(watched > frames / 2 && silent == 0, "full_leader_lost_switching", $sformatf(
          "%0d of %0d frames after the all-on with no phase turned on", silent, watched));
  endtask

  task automatic run_reslot_full_step();
    int live, late, first_die, fallback_die, mark_lost_die;
    bit found;
    longint limit, first_frame, switch_frame, confirm_frame, return_frame;
    real first_ns, tick, worst, alert_end, switch_at, mark_at;
    logic [31:0] fault, status;
    void'($value$plusargs("full_count=%d", reslot_full_count));
    void'($value$plusargs("full_amps=%f", reslot_full_amps));
    void'($value$plusargs("full_slew=%f", reslot_full_slew));
    void'($value$plusargs("full_delay=%d", reslot_full_delay));
    void'($value$plusargs("full_frames=%d", reslot_full_frames));
    void'($value$plusargs("full_settle=%d", reslot_full_settle));
    fallback_die  = -1;
    mark_lost_die = -1;
    void'($value$plusargs("full_fallback_die=%d", fallback_die));
    void'($value$plusargs("full_mark_lost_die=%d", mark_lost_die));
    reslot_full_victim = (fallback_die >= 0) ? fallback_die : mark_lost_die;
    reslot_full_fallback = fallback_die >= 0;
    near_check = 1'b1;
    shed_start(1'b0);

    // slots at the light load with every slot filled
    if (reslot_full_settle > 0) begin
      observe(reslot_full_settle, 1'b1);
      pins_on(1'b0);
    end

    // shed down to the count, then hold it
    shed_program(1'b1);
    reslot_watch_on();
    found = 1'b0;
    limit = g_die[0].cycle + longint'(PHASES + 2) * (shed_dwell + KVR_COMMIT_LEAD + 4 * SHED_INTERVAL_FRAMES) *
        FRAME_CYCLES;
    while (!found && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      foreach (shed_frames[i])
      if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE && shed_frames[i].frame.payload[23:18] != 0 &&
          shed_frames[i].frame.payload[23:18] <= reslot_full_count)
        found = 1'b1;
    end
    shed_drop = 1;
    shed_add  = 4095;
    shed_program(1'b1);
    check(found, "full_shed_commit", $sformatf("an ACTIVE frame with count %0d", reslot_full_count));
    shed_wait_count(reslot_full_count, 1'b1, "full_shed_down");
    if (!found || shed_active_eff > reslot_full_count) begin
      shed_finish();
      reslot_finish();
      return;
    end
    shed_wait_frames(8);
    reslot_full_model(live);
    check(live == shed_live_total, "full_model_live", $sformatf(
          "%0d live phases in the model, %0d in the stack", live, shed_live_total));

    // the die that cannot see the switch
    if (reslot_full_victim >= 0) begin
      shed_hold_allowed[reslot_full_victim] = 1'b1;
      $display("tb_stack: die %0d (active %b) %s", reslot_full_victim, die_active[reslot_full_victim],
               reslot_full_fallback ? "SYNC pin open" : "SYNC input cut in each pulse until the mark");
    end
    if (reslot_full_fallback) begin
      sync_pin_open[fallback_die] = 1'b1;
      status = '0;
      limit = g_die[0].cycle + 40 * FRAME_CYCLES;
      while (!status[10] && g_die[0].cycle < limit) begin
        wait_cycles(FRAME_CYCLES);
        read_reg(fallback_die, KVR_REG_STATUS, status);
      end
      check(status[10], "full_victim_fallback", $sformatf("die %0d STATUS 0x%08h", fallback_die, status));
      shed_wait_frames(16);
    end

    // load step
    for (int d = 0; d < DIES; d++) detect_ns[d] = -1.0;
    for (int g = 0; g < PHASES; g++) first_high_ns[g] = -1.0;
    step_first_ns = -1.0;
    step_armed = 1'b1;
    shed_worst_error = -256;
    shed_uv_watch = 1'b1;
    reslot_full_ons.delete();
    reslot_full_victim_ons.delete();
    foreach (reslot_full_offs[g]) reslot_full_offs[g].delete();
    reslot_full_rises.delete();
    reslot_full_rise_frames.delete();
    reslot_full_record = 1'b1;
    $display("tb_stack: load step to %0.1f A a phase at %0.2f A/ns, count %0d, leader frame %0d",
             reslot_full_amps, reslot_full_slew, shed_active_eff, leader_frames);
    u_plant.set_load_current(reslot_full_amps * PHASES - shed_load_amps, reslot_full_slew);
    repeat (4000) begin
      @(posedge g_die[0].clk);
      if (step_first_ns >= 0.0) break;
    end
    check(step_first_ns >= 0.0, "full_step_detected", "a die saw two samples beyond the step window");
    if (step_first_ns >= 0.0 && $test$plusargs("full_leader_reset")) begin
      reslot_full_leader_lost(leader_die, 300);
      step_armed = 1'b0;
      shed_uv_watch = 1'b0;
      shed_finish();
      reslot_finish();
      return;
    end
    if (step_first_ns < 0.0) begin
      step_armed = 1'b0;
      shed_uv_watch = 1'b0;
      shed_finish();
      reslot_finish();
      return;
    end
    reslot_full_cut_armed = mark_lost_die >= 0;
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
        if (die_state[d] == KVR_ST_RUN && shed_is_live(d, p)) begin
          real delay;
          delay = (first_high_ns[d*P+p] < 0.0) ? 1.0e6 : (first_high_ns[d*P+p] - first_ns) / tick;
          if (delay > worst) worst = delay;
          if (delay > STEP_LIMIT) begin
            late++;
            $display("load step: die %0d phase %0d high side %0.1f cycles after detection at die %0d",
                     d, p, delay, first_die);
          end
        end
    measure("full_step_to_high_side_cycles", worst, STEP_LIMIT);
    check(late == 0, "full_step_every_live_phase", $sformatf(
          "%0d of %0d live phases later than %0d cycles", late, live, STEP_LIMIT));

    // the full switch after the last all-on before it
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (alert_low && g_die[0].cycle < limit) wait_cycles(16);
    check(!alert_low, "full_alert_released", "ALERT high again within 200 frames");
    switch_frame = -1;
    switch_at = 0.0;
    while (switch_frame < 0 && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES / 4);
      for (int i = 0; i < shed_history.size(); i++)
        if (shed_history[i].at > first_ns && shed_history[i].count == 0 && switch_frame < 0) begin
          switch_frame = shed_history[i].leader_frame;
          switch_at = reslot_full_rise_of(switch_frame);
        end
    end
    check(switch_frame >= 0 && switch_at > 0.0, "full_switch_seen", $sformatf(
          "full set in force from leader frame %0d", switch_frame));
    // An all-on that starts and ends between the mark and the switch does
    // not move the switch, so the reference is the last all-on that ended
    // before the frame start of the mark.
    alert_end = -1.0;
    mark_at = reslot_full_rise_of(switch_frame - reslot_full_delay);
    foreach (alert_ends[i])
      if (alert_ends[i] > first_ns && alert_ends[i] < mark_at - 8 * clock_ns[leader_die >= 0 ? leader_die : 0])
        alert_end = alert_ends[i];
    first_frame = -1;
    foreach (reslot_full_rises[i])
      if (first_frame < 0 && reslot_full_rises[i] > alert_end + 8 * clock_ns[leader_die >= 0 ? leader_die : 0])
        first_frame = reslot_full_rise_frames[i];
    begin
      string spans;
      spans = "";
      foreach (alert_starts[i])
        if (alert_starts[i] >= first_ns - 100.0)
          spans = {spans, $sformatf(" %0.3f-%0.3f", alert_starts[i] / 1000.0,
                                    (i < alert_ends.size()) ? alert_ends[i] / 1000.0 : -1.0)};
      $display("reslot: ALERT low (us)%s; full set in force from leader frame %0d at %0.3f us", spans,
               switch_frame, switch_at / 1000.0);
      for (int d = 0; d < DIES; d++) begin
        spans = "";
        for (int i = 0; i < reslot_skip_from[d].size(); i++)
          spans = {spans, $sformatf(" %0.3f-%0.3f", reslot_skip_from[d][i] / 1000.0,
                                    (i < reslot_skip_to[d].size()) ? reslot_skip_to[d][i] / 1000.0 : -1.0)};
        if (spans != "") $display("reslot: die %0d load release (us)%s", d, spans);
      end
    end
    report("full_first_frame_after_all_on", first_frame);
    check(switch_frame >= 0 && switch_frame == first_frame + reslot_full_delay, "full_switch_frame", $sformatf(
          "full set in force from leader frame %0d, first frame start after the last all-on %0d",
          switch_frame, first_frame));

    // frames from the switch on
    while (reslot_full_rises.size() > 0 && reslot_full_rise_frames[$] < switch_frame + reslot_full_frames + 1 &&
           leader_die >= 0 && g_die[0].cycle < limit + longint'(reslot_full_frames + 8) * FRAME_CYCLES)
      wait_cycles(FRAME_CYCLES / 4);
    wait_cycles(FRAME_CYCLES / 2);
    reslot_full_cut_armed = 1'b0;

    // The held die returns at F of the confirming commit, or at the frame
    // start after a later mark that it reads.
    return_frame = -1;
    confirm_frame = -1;
    if (reslot_full_victim >= 0) begin
      int epoch, distance;
      limit = g_die[0].cycle + longint'(8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
      while (confirm_frame < 0 && g_die[0].cycle < limit) begin
        foreach (shed_frames[i])
        if (confirm_frame < 0 && shed_frames[i].at > switch_at && shed_frames[i].frame.ftype == KVR_FT_CONFIG &&
            !shed_frames[i].frame.payload[23] && shed_ref_leader >= 0) begin
          epoch = shed_frames[i].frame.id[4:0];
          if (shed_active_frame_count(shed_frames[i].frame.id[7:5], epoch) == 0) begin
            distance = (int'({shed_frames[i].frame.payload[6:0], 3'b000}) - shed_ref_number) & 1023;
            confirm_frame = shed_ref_leader + distance;
          end
        end
        if (confirm_frame < 0) wait_cycles(FRAME_CYCLES);
      end
      check(confirm_frame > switch_frame, "full_confirm_commit", $sformatf(
            "confirming CONFIG with F at leader frame %0d", confirm_frame));
      // The held die takes the full set at D + 6 of the wait for the mark,
      // where D is the first or the second frame start after the all-on.
      return_frame = -1;
      foreach (reslot_full_victim_ons[i])
        if (return_frame < 0 && reslot_full_victim_ons[i] >= switch_at &&
            !reslot_full_forced(reslot_full_victim_ons[i], reslot_full_victim_ons[i], CLK_NS))
          for (longint k = switch_frame; k < switch_frame + reslot_full_frames; k++)
            if (reslot_full_rise_of(k + 1) > 0.0 && reslot_full_victim_ons[i] <
                reslot_full_rise_of(k + 1) - PERIOD_COUNTS / (2.0 * live) * CLK_NS) begin
              return_frame = k;
              break;
            end
      check(return_frame == first_frame + 6 || return_frame == first_frame + 7, "full_victim_back_by_wait",
            $sformatf("die %0d back at leader frame %0d, first frame start after the all-on %0d (F %0d)",
                      reslot_full_victim, return_frame, first_frame, confirm_frame));
      if (return_frame != first_frame + 6) return_frame = first_frame + 7;
      $display("reslot: die %0d back at leader frame %0d, %0d frames after the switch (F %0d, later mark %0d)",
               reslot_full_victim, return_frame, return_frame - switch_frame, confirm_frame,
               reslot_full_mark_return);
    end

    for (longint k = switch_frame; k < switch_frame + reslot_full_frames; k++)
      if (reslot_full_rise_of(k) > 0.0 && reslot_full_rise_of(k + 1) > 0.0)
        reslot_full_frame(reslot_full_rise_of(k), reslot_full_rise_of(k + 1), live, k, k == switch_frame,
                          reslot_full_victim >= 0 && (return_frame < 0 || k < return_frame));
    check(reslot_full_frames_checked >= reslot_full_frames / 2 && reslot_full_missing == 0 &&
          reslot_full_extra == 0, "full_every_phase_a_frame", $sformatf(
          "%0d turn-ons in %0d of %0d frames from the switch, %0d in an all-on, %0d missing, %0d extra",
          reslot_full_checked, reslot_full_frames_checked, reslot_full_frames,
          reslot_full_skipped, reslot_full_missing, reslot_full_extra));
    check(reslot_full_wrong == 0, "full_set_slots", $sformatf(
          "%0d turn-ons off their full-set slot", reslot_full_wrong));
    report("full_slot_error_worst_counts", reslot_full_worst);
    report("full_turn_ons_held_at_the_switch", reslot_full_lost);
    report("full_turn_ons_skipped_by_release", reslot_full_released);
    measure("full_step_worst_error_lsb", shed_worst_error, SHED_UV_LIMIT - 1);
    for (int d = 0; d < DIES; d++)
      if (die_rst_n[d] === 1'b1) begin
        read_reg(d, KVR_REG_FAULT, fault);
        check(fault == 0, $sformatf("die%0d_no_fault", d), $sformatf("FAULT 0x%08h", fault));
      end
    check(shed_complete && shed_active_eff == live, "full_set_in_force", $sformatf(
          "count %0d of %0d live", shed_active_eff, live));

    // the held die back on
    if (reslot_full_victim >= 0) begin
      check(reslot_full_victim_held > 0, "full_victim_held", $sformatf(
            "die %0d held its phases off in %0d phase frames", reslot_full_victim, reslot_full_victim_held));
      if (mark_lost_die >= 0)
        check(reslot_full_cut_marks == 1, "full_mark_cut", $sformatf(
              "%0d leader pulses cut at die %0d, %0d of them marked", reslot_full_cuts, mark_lost_die,
              reslot_full_cut_marks));
      if (return_frame > switch_frame) begin
        int victim_early;
        if (return_frame > switch_frame + reslot_full_frames) begin
          shed_wait_leader_frame(return_frame - 2);
          reslot_full_ons.delete();
          foreach (reslot_full_offs[g]) reslot_full_offs[g].delete();
        end
        shed_wait_leader_frame(return_frame + 17);
        wait_cycles(FRAME_CYCLES / 2);
        victim_early = 0;
        foreach (reslot_full_victim_ons[i])
          if (reslot_full_victim_ons[i] >= switch_at && reslot_full_victim_ons[i] < reslot_full_rise_of(return_frame) -
              PERIOD_COUNTS / (2.0 * live) * CLK_NS &&
              !reslot_full_forced(reslot_full_victim_ons[i], reslot_full_victim_ons[i], CLK_NS))
            victim_early++;
        check(victim_early == 0, "full_victim_off_until_back", $sformatf(
              "%0d turn-ons of die %0d between the switch and leader frame %0d", victim_early,
              reslot_full_victim, return_frame));
        reslot_full_missing = 0;
        reslot_full_extra = 0;
        reslot_full_wrong = 0;
        reslot_full_frames_checked = 0;
        for (longint k = return_frame; k < return_frame + 16; k++)
          if (reslot_full_rise_of(k) > 0.0 && reslot_full_rise_of(k + 1) > 0.0)
            reslot_full_frame(reslot_full_rise_of(k), reslot_full_rise_of(k + 1), live, k, k == return_frame,
                              1'b0);
        check(reslot_full_frames_checked >= 8 && reslot_full_missing == 0 && reslot_full_extra == 0 &&
              reslot_full_wrong == 0, "full_victim_back", $sformatf(
              "%0d frames from leader frame %0d, %0d missing, %0d extra, %0d off their slot",
              reslot_full_frames_checked, return_frame, reslot_full_missing, reslot_full_extra,
              reslot_full_wrong));
      end
      shed_hold_allowed[reslot_full_victim] = 1'b0;
    end
    begin
      string spans;
      spans = "";
      foreach (alert_starts[i])
        if (alert_starts[i] >= first_ns - 100.0)
          spans = {spans, $sformatf(" %0.3f-%0.3f", alert_starts[i] / 1000.0,
                                    (i < alert_ends.size()) ? alert_ends[i] / 1000.0 : -1.0)};
      $display("reslot: ALERT low (us) after the step%s", spans);
    end
    reslot_full_record = 1'b0;
    shed_uv_watch = 1'b0;

    // shedding again
    shed_drop = 4094;
    shed_add  = 4095;
    void'($value$plusargs("shed_drop=%d", shed_drop));
    void'($value$plusargs("shed_add=%d", shed_add));
    shed_program(1'b1);
    begin
      int epoch, count;
      longint resume_frame;
      shed_wait_commit(found, epoch, count, resume_frame);
      check(found && count == live - 1, "full_shed_resumes", $sformatf(
            "ACTIVE count %0d after the full set of %0d", count, live));
      if (found && $test$plusargs("full_resume_switch")) begin
        shed_wait_leader_frame(resume_frame + 2);
        check(shed_switched_at(epoch) == resume_frame, "full_resume_switch_at_f", $sformatf(
              "epoch %0d in force from leader frame %0d, F at %0d",
              epoch, shed_switched_at(epoch), resume_frame));
      end
    end
    if (reslot_full_fallback) sync_pin_open[fallback_die] = 1'b0;
    shed_finish();
    reslot_finish();
  endtask

  // DISPATCH
  // Shedding scenarios with the monitor on, and the release and jump above.
  task automatic run_reslot_scenario(output bit handled);
    void'($value$plusargs("step_amps=%f", shed_step_amps));
    handled = 1'b1;
    case (scenario)
      "reslot_ramp": begin
        reslot_watch_on();
        near_check = 1'b1;
        run_shed_ramp();
        reslot_finish();
      end
      "reslot_step": begin
        reslot_watch_on();
        near_check = 1'b1;
        run_shed_step();
        reslot_finish();
      end
      "reslot_dropout": begin
        reslot_watch_on();
        run_shed_dropout();
        reslot_finish();
      end
      "reslot_release": run_reslot_release();
      "reslot_jump": run_reslot_jump();
      "reslot_full_step": run_reslot_full_step();
      default: handled = 1'b0;
    endcase
  endtask
