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
  real reslot_ons[PHASES][$];
  logic [2*PHASES-1:0] reslot_pins_last = '0;

  always @(die_pwm) begin
    if (reslot_watch && shed_watch)
      for (int g = 0; g < PHASES; g++)
      if (die_pwm[2*g+:2] === KVR_PWM_HIGH && reslot_pins_last[2*g+:2] !== KVR_PWM_HIGH)
        reslot_ons[g].push_back($realtime);
    reslot_pins_last = die_pwm;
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

  task automatic reslot_check_decisions(input int leader);
    int count, target, live_dies, minimum;
    bit ok, due;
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
      else ok = 1'b0;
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
    if (under_all_on(from, to, tick) || near_release(from, to, tick)) begin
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
    reslot_watch = 1'b1;
    near_check   = 1'b1;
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
    $display("tb_stack: release to %0.2f A a phase at leader frame %0d, F at %0d", shed_low_amps,
             leader_frames, switch_frame);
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
    reslot_watch = 1'b1;
    near_check   = 1'b1;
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
  // have its high side on within STEP_LIMIT cycles of the first detection,
  // and from the frame start +full_delay frames after the first one that
  // follows the all-on, every live phase turns on once a frame at its slot
  // of the full set. Shedding is then enabled again and must drop a phase.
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
  logic [2*PHASES-1:0] reslot_full_pins_last = '0;

  always @(die_pwm) begin
    if (reslot_full_record)
      for (int g = 0; g < PHASES; g++)
      if (die_pwm[2*g+:2] === KVR_PWM_HIGH && reslot_full_pins_last[2*g+:2] !== KVR_PWM_HIGH) begin
        turn_on_t item;
        item.die = g / P;
        item.phase = g % P;
        item.at = $realtime;
        reslot_full_ons.push_back(item);
      end
    reslot_full_pins_last = die_pwm;
  end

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
  int reslot_full_skipped = 0;  // frames near a later all-on
  real reslot_full_worst = 0.0;

  // A phase whose last pulse or minimum off time runs into the switch frame
  // is held low there, so a turn-on missing within RESLOT_HIGH_COUNTS of the
  // last one is counted apart in that frame.
  int reslot_full_lost = 0;

  function automatic bit reslot_full_recent(input int g, input real rise, input int live,
                                            input real tick);
    real expected, last;
    expected = rise + slot_time(reslot_full_slot[g], PERIOD_FIXED, live) * tick;
    last = -1.0e15;
    foreach (reslot_full_ons[i])
    if (reslot_full_ons[i].die * P + reslot_full_ons[i].phase == g && reslot_full_ons[i].at < expected)
      last = reslot_full_ons[i].at;
    return expected - last < RESLOT_HIGH_COUNTS * tick;
  endfunction

  // One leader frame, from half a slot before its start to half a slot
  // before the next, against the full-set slots.
  task automatic reslot_full_frame(input real rise, input real next_rise, input int live,
                                   input longint frame, input bit switch_frame);
    real tick, slot_len, error;
    int seen[PHASES], bin, g;
    tick = clock_ns[leader_die];
    slot_len = PERIOD_COUNTS / live * tick;
    if (under_all_on(rise - slot_len / 2.0, next_rise - slot_len / 2.0, tick)) begin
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
      bin = $rtoi((reslot_full_ons[i].at - rise) / slot_len + 0.5 + 1000.0) - 1000;
      error = (reslot_full_ons[i].at - rise) / tick - slot_time(reslot_full_slot[g], PERIOD_FIXED, live);
      if ((error < 0 ? -error : error) > reslot_full_worst) reslot_full_worst = (error < 0 ? -error : error);
      if (bin != reslot_full_slot[g] || error > slot_limit || error < -slot_limit) begin
        reslot_full_wrong++;
        if (reslot_full_wrong <= REPORT_LIMIT)
          $display(
              "reslot monitor: die %0d phase %0d of slot %0d turned on %0.2f counts off, in slot %0d of leader frame %0d",
              g / P, g % P, reslot_full_slot[g], error, bin, frame);
      end
    end
    for (g = 0; g < PHASES; g++)
      if (reslot_full_slot[g] >= 0 && seen[g] != 1) begin
        if (seen[g] == 0 && switch_frame && reslot_full_recent(g, rise, live, tick)) begin
          reslot_full_lost++;
          $display("reslot: die %0d phase %0d of slot %0d held low in the switch frame %0d",
                   g / P, g % P, reslot_full_slot[g], frame);
          continue;
        end
        if (seen[g] == 0) reslot_full_missing++;
        else reslot_full_extra++;
        if (reslot_full_missing + reslot_full_extra <= 2 * REPORT_LIMIT) begin
          string times;
          times = "";
          foreach (reslot_full_ons[i])
          if (reslot_full_ons[i].die * P + reslot_full_ons[i].phase == g &&
              reslot_full_ons[i].at > rise - PERIOD_COUNTS * tick &&
              reslot_full_ons[i].at < next_rise + PERIOD_COUNTS * tick)
            times = {times, $sformatf(" %0.1f", (reslot_full_ons[i].at - rise) / tick)};
          $display(
              "reslot monitor: die %0d phase %0d of slot %0d turned on %0d times in leader frame %0d, turn-ons at%s counts from its start",
              g / P, g % P, reslot_full_slot[g], seen[g], frame, times);
        end
      end
  endtask

  task automatic run_reslot_full_step();
    int live, late, first_die;
    bit found;
    longint limit, first_frame;
    real first_ns, tick, worst, alert_end, rises[$];
    logic [31:0] fault;
    void'($value$plusargs("full_count=%d", reslot_full_count));
    void'($value$plusargs("full_amps=%f", reslot_full_amps));
    void'($value$plusargs("full_slew=%f", reslot_full_slew));
    void'($value$plusargs("full_delay=%d", reslot_full_delay));
    void'($value$plusargs("full_frames=%d", reslot_full_frames));
    void'($value$plusargs("full_settle=%d", reslot_full_settle));
    near_check = 1'b1;
    shed_start(1'b0);

    // slots at the light load with every slot filled
    if (reslot_full_settle > 0) begin
      observe(reslot_full_settle, 1'b1);
      pins_on(1'b0);
    end

    // shed down to the count, then hold it
    shed_program(1'b1);
    reslot_watch = 1'b1;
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

    // load step
    for (int d = 0; d < DIES; d++) detect_ns[d] = -1.0;
    for (int g = 0; g < PHASES; g++) first_high_ns[g] = -1.0;
    step_first_ns = -1.0;
    step_armed = 1'b1;
    shed_worst_error = -256;
    shed_uv_watch = 1'b1;
    reslot_full_ons.delete();
    reslot_full_record = 1'b1;
    $display("tb_stack: load step to %0.1f A a phase at %0.2f A/ns, count %0d, leader frame %0d",
             reslot_full_amps, reslot_full_slew, shed_active_eff, leader_frames);
    u_plant.set_load_current(reslot_full_amps * PHASES - shed_load_amps, reslot_full_slew);
    repeat (4000) begin
      @(posedge g_die[0].clk);
      if (step_first_ns >= 0.0) break;
    end
    check(step_first_ns >= 0.0, "full_step_detected", "a die saw two samples beyond the step window");
    if (step_first_ns < 0.0) begin
      step_armed = 1'b0;
      shed_uv_watch = 1'b0;
      shed_finish();
      reslot_finish();
      return;
    end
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

    // the full set from the frame start after all-on
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (alert_low && g_die[0].cycle < limit) wait_cycles(16);
    check(!alert_low, "full_alert_released", "ALERT high again within 200 frames");
    alert_end = alert_ends.size() > 0 ? alert_ends[$] : $realtime;
    shed_first_rise_after(alert_end + 8 * clock_ns[leader_die >= 0 ? leader_die : 0], first_frame);
    begin
      string starts;
      starts = "";
      foreach (leader_rises[i])
        starts = {starts, $sformatf(" %0.1f", (leader_rises[i] - alert_end) / CLK_NS)};
      $display("reslot: ALERT high at %0.3f us, leader frame %0d, last SYNC pulls at%s cycles from it",
               alert_end / 1000.0, leader_frames, starts);
    end
    for (int i = 0; i < leader_rises.size(); i++)
      if (leader_frames - (leader_rises.size() - 1 - i) >= first_frame) rises.push_back(leader_rises[i]);
    while (rises.size() < reslot_full_delay + reslot_full_frames + 1 && leader_die >= 0 &&
           g_die[0].cycle < limit + longint'(reslot_full_frames + reslot_full_delay + 4) * FRAME_CYCLES) begin
      longint seen;
      seen = leader_frames;
      wait (leader_frames != seen || leader_die < 0);
      if (leader_die >= 0) rises.push_back(leader_rises[$]);
    end
    wait_cycles(FRAME_CYCLES / 2);
    reslot_full_record = 1'b0;
    shed_uv_watch = 1'b0;
    report("full_first_frame_after_all_on", first_frame);
    for (int k = reslot_full_delay; k + 1 < rises.size(); k++)
      reslot_full_frame(rises[k], rises[k+1], live, first_frame + k, k == reslot_full_delay);
    check(rises.size() == reslot_full_delay + reslot_full_frames + 1, "full_frames_seen", $sformatf(
          "%0d leader frames after all-on", rises.size()));
    check(reslot_full_frames_checked >= reslot_full_frames / 2 && reslot_full_missing == 0 &&
          reslot_full_extra == 0, "full_every_phase_a_frame", $sformatf(
          "%0d turn-ons in %0d of %0d frames from frame %0d after all-on, %0d near a later all-on, %0d missing, %0d extra",
          reslot_full_checked, reslot_full_frames_checked, reslot_full_frames, reslot_full_delay,
          reslot_full_skipped, reslot_full_missing, reslot_full_extra));
    begin
      longint full_frame;
      full_frame = -1;
      for (int i = 0; i < shed_history.size(); i++)
        if (shed_history[i].at > first_ns && shed_history[i].count == 0 && full_frame < 0)
          full_frame = shed_history[i].leader_frame;
      check(full_frame == first_frame + reslot_full_delay, "full_switch_frame", $sformatf(
            "full set in force from leader frame %0d, first frame start after all-on %0d",
            full_frame, first_frame));
    end
    check(reslot_full_wrong == 0, "full_set_slots", $sformatf(
          "%0d turn-ons off their full-set slot", reslot_full_wrong));
    report("full_slot_error_worst_counts", reslot_full_worst);
    report("full_turn_ons_held_at_the_switch", reslot_full_lost);
    measure("full_step_worst_error_lsb", shed_worst_error, SHED_UV_LIMIT - 1);
    for (int d = 0; d < DIES; d++)
      if (die_rst_n[d] === 1'b1) begin
        read_reg(d, KVR_REG_FAULT, fault);
        check(fault == 0, $sformatf("die%0d_no_fault", d), $sformatf("FAULT 0x%08h", fault));
      end
    check(shed_complete && shed_active_eff == live, "full_set_in_force", $sformatf(
          "count %0d of %0d live", shed_active_eff, live));

    // shedding again
    shed_drop = 4094;
    shed_add  = 4095;
    void'($value$plusargs("shed_drop=%d", shed_drop));
    void'($value$plusargs("shed_add=%d", shed_add));
    shed_program(1'b1);
    begin
      int epoch, count;
      longint switch_frame;
      shed_wait_commit(found, epoch, count, switch_frame);
      check(found && count == live - 1, "full_shed_resumes", $sformatf(
            "ACTIVE count %0d after the full set of %0d", count, live));
      if (found && $test$plusargs("full_resume_switch")) begin
        shed_wait_leader_frame(switch_frame + 2);
        check(shed_switched_at(epoch) == switch_frame, "full_resume_switch_at_f", $sformatf(
              "epoch %0d in force from leader frame %0d, F at %0d",
              epoch, shed_switched_at(epoch), switch_frame));
      end
    end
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
        reslot_watch = 1'b1;
        near_check   = 1'b1;
        run_shed_ramp();
        reslot_finish();
      end
      "reslot_step": begin
        reslot_watch = 1'b1;
        near_check   = 1'b1;
        run_shed_step();
        reslot_finish();
      end
      "reslot_dropout": begin
        reslot_watch = 1'b1;
        run_shed_dropout();
        reslot_finish();
      end
      "reslot_release": run_reslot_release();
      "reslot_jump": run_reslot_jump();
      "reslot_full_step": run_reslot_full_step();
      default: handled = 1'b0;
    endcase
  endtask
