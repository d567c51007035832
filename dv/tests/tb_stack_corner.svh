  // CORNER CASES AT THE PINS
  // Each scenario places one input at the pins of a small stack and checks
  // the behaviour that the specification gives for it.

  function automatic longint corner_watchdog_cycles();
    case (scenario)
      "data_deaf": return 200000 + 8 * 256 * longint'(share_interval);
      "join_lock": return 3200000;
      "hold_bound": return 4000000;
      "plain_short": return 3000000;
      "start_align": return 600000;
      "join_late": return 4000000;
      default: return 0;
    endcase
  endfunction

  // Next rise of the leader's SYNC pull at its pin
  task automatic corner_wait_leader_pull();
    longint seen;
    seen = leader_frames;
    wait (leader_frames != seen || leader_die < 0);
  endtask

  // PULL EDGES OF EVERY DIE, from reset in the scenarios that read them
  bit corner_pins = 1'b0;
  real corner_data_rises[DIES][$];
  real corner_sync_rises[DIES][$];
  real corner_sync_falls[DIES][$];

  initial begin
    wait (setup_done);
    corner_pins = scenario == "start_align" || scenario == "plain_short";
  end

  for (genvar cd = 0; cd < DIES; cd++) begin : g_corner_pins
    always @(posedge die_data_pull[cd]) if (corner_pins) corner_data_rises[cd].push_back($realtime);
    always @(posedge die_sync_pull[cd]) if (corner_pins) corner_sync_rises[cd].push_back($realtime);
    always @(negedge die_sync_pull[cd]) if (corner_pins) corner_sync_falls[cd].push_back($realtime);
  end

  function automatic real corner_first_after(input real at, ref real times[$]);
    foreach (times[i]) if (times[i] > at) return times[i];
    return -1.0;
  endfunction

  function automatic int corner_frame_index(input int from, input logic [3:0] ftype);
    for (int i = from; i < data_frames.size(); i++)
    if (data_frames[i].ftype == ftype && data_frames[i].crc_ok && !data_frames[i].flagged) return i;
    return -1;
  endfunction

  // LOCK SETTINGS AT START-UP
  // +sync_width=W sets SYNC_WIDTH on every die before it starts, with the
  // capture half window at 2W + 3.
  int corner_sync_width = -1;

  task automatic corner_configure(input int d);
    logic [31:0] lock;
    if (!$value$plusargs("sync_width=%d", corner_sync_width)) return;
    lock = KVR_LOCK_RESET;
    lock[31:24] = 8'(corner_sync_width);
    lock[15:8] = 8'(2 * corner_sync_width + 3);
    write_reg(d, KVR_REG_LOCK, lock);
    mark_low_ns = (corner_sync_width + corner_sync_width / 2) * CLK_NS;
    sync_width_in_use = corner_sync_width;
  endtask

  // HIGH SIDE TURN-ONS OF EVERY PHASE
  bit corner_record = 1'b0;
  real corner_ons[PHASES][$];
  logic [2*PHASES-1:0] corner_pwm_last;

  always @(die_pwm) begin
    if (corner_record)
      for (int g = 0; g < PHASES; g++)
        if (die_pwm[2*g+:2] === KVR_PWM_HIGH && corner_pwm_last[2*g+:2] !== KVR_PWM_HIGH)
          corner_ons[g].push_back($realtime);
    corner_pwm_last = die_pwm;
  end

  // LOAD STEP PLACED IN THE LEADER'S FRAME
  // The extra load is applied at the count given of the leader's frame, from
  // its next SYNC pull, and the task returns once ALERT is released, with the
  // end of the all-on and its count in the leader's frame.
  task automatic corner_step(input real amps_per_phase, input int start_count, output real end_ns,
                             output int end_count);
    int pulls;
    longint limit;
    corner_wait_leader_pull();
    wait_cycles(start_count - 1);
    pulls = alert_starts.size();
    $display("tb_stack: load step to %0.1f A a phase at count %0d of leader frame %0d", amps_per_phase,
             start_count, leader_frames);
    u_plant.set_load_current(amps_per_phase * PHASES - shed_load_amps);
    limit = g_die[0].cycle + 40 * FRAME_CYCLES;
    while (!(alert_starts.size() > pulls && !alert_low) && g_die[0].cycle < limit) @(posedge g_die[0].clk);
    end_ns = (alert_ends.size() > 0) ? alert_ends[$] : -1.0;
    end_count = -1;
    if (leader_rises.size() > 0 && end_ns >= 0.0)
      for (int i = leader_rises.size() - 1; i >= 0 && end_count < 0; i--)
        if (leader_rises[i] <= end_ns) end_count = $rtoi((end_ns - leader_rises[i]) / CLK_NS) + 1;
    check(alert_starts.size() > pulls && end_ns >= 0.0, "corner_step_all_on", $sformatf(
          "%0d ALERT pulls, the last ending at count %0d (%0.1f cycles long)", alert_starts.size() - pulls,
          end_count, (alert_ends.size() > 0) ? (alert_ends[$] - alert_starts[$]) / CLK_NS : -1.0));
  endtask

  // Turn-ons while ALERT is low, from a few cycles before the first pull to a
  // few cycles after the line rises, are forced by the all-on.
  function automatic bit corner_forced(input real from, input real to);
    for (int k = alert_starts.size() - 1; k >= 0; k--)
      if (to >= alert_starts[k] - 4 * CLK_NS && (k >= alert_ends.size() || from <= alert_ends[k] + 4 * CLK_NS))
        return 1'b1;
    return 1'b0;
  endfunction

  // Every live phase of the dies given must turn on outside all-on by the
  // time given, and from there at least once in every 1.5 periods up to the
  // end time, gaps that overlap all-on left out.
  task automatic corner_switching(input string name, input bit [7:0] dies, input bit active_only,
                                  input real from_ns, input real by_ns, input real to_ns);
    real first, last, gap, worst_first, worst_gap;
    int late, gaps;
    string detail;
    late = 0;
    gaps = 0;
    worst_first = 0.0;
    worst_gap = 0.0;
    detail = "";
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        int g;
        g = d * P + p;
        if (!dies[d] || !(active_only ? die_active[d][p] : die_live[d][p])) continue;
        first = -1.0;
        last = -1.0;
        foreach (corner_ons[g][i]) begin
          real at;
          at = corner_ons[g][i];
          if (at < from_ns || at > to_ns || corner_forced(at, at)) continue;
          if (first < 0.0) first = at;
          if (last >= 0.0 && !corner_forced(last, at)) begin
            gap = (at - last) / (PERIOD_COUNTS * CLK_NS);
            if (gap > worst_gap) worst_gap = gap;
            if (gap > 1.5) gaps++;
          end
          last = at;
        end
        if (first < 0.0 || first > by_ns) begin
          late++;
          detail = {detail, $sformatf(" %0d.%0d:%0.1f", d, p, (first < 0.0) ? -1.0 :
                                      (first - from_ns) / (PERIOD_COUNTS * CLK_NS))};
        end else if ((first - from_ns) / (PERIOD_COUNTS * CLK_NS) > worst_first) begin
          worst_first = (first - from_ns) / (PERIOD_COUNTS * CLK_NS);
        end
        if (last >= 0.0 && !corner_forced(last, to_ns) &&
            (to_ns - last) / (PERIOD_COUNTS * CLK_NS) > 1.5)
          gaps++;
      end
    report({name, "_latest_first_turn_on_periods"}, worst_first);
    report({name, "_worst_gap_periods"}, worst_gap);
    check(late == 0, {name, "_every_live_phase_on"}, $sformatf(
          "%0d live phases not on within %0.2f periods (die.phase:periods, -1 for none)%s", late,
          (by_ns - from_ns) / (PERIOD_COUNTS * CLK_NS), detail));
    check(gaps == 0, {name, "_every_live_phase_switching"}, $sformatf(
          "%0d gaps above 1.5 periods to %0.2f periods", gaps, (to_ns - from_ns) / (PERIOD_COUNTS * CLK_NS)));
  endtask

  // Sheds by commits down to the count given, then holds it.
  task automatic corner_shed_to(input int target, output bit reached);
    bit found;
    longint limit;
    shed_drop = 4094;
    shed_add  = 4095;
    shed_program(1'b1);
    found = 1'b0;
    limit = g_die[0].cycle + longint'(PHASES + 2) * (shed_dwell + KVR_COMMIT_LEAD + 4 * SHED_INTERVAL_FRAMES) *
        FRAME_CYCLES;
    while (!found && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      foreach (shed_frames[i])
      if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE && shed_frames[i].frame.payload[23:18] != 0 &&
          shed_frames[i].frame.payload[23:18] <= target)
        found = 1'b1;
    end
    shed_drop = 1;
    shed_program(1'b1);
    check(found, "corner_shed_commit", $sformatf("an ACTIVE frame with count %0d", target));
    shed_wait_count(target, 1'b1, "corner_shed_down");
    reached = found && shed_complete && shed_active_eff <= target;
  endtask

  // DATA INPUT STUCK HIGH
  // A follower's receiver reads the line recessive while its pull still
  // reaches the line, right after its own SHARE is delivered. The link
  // specification (Own frames read back) and the enumeration specification
  // (deaf rule) give two results: the die tri-states within two intervals,
  // and every other die keeps reading back a frame of its own within every
  // two intervals, so it never turns deaf and keeps switching. Both are
  // watched for +deaf_intervals SHARE_INTERVAL (6.5).
  task automatic run_data_deaf();
    int victim, index, other_index[DIES], first, read;
    real intervals, interval_ns, fault_ns, last_own[DIES], worst_gap[DIES], pulled_ns, pull_from_ns;
    real last_on_ns;
    int retries;
    longint interval_cycles, limit;
    bit seen, reached;
    logic [31:0] status, events_before, events_after;
    intervals = 6.5;
    void'($value$plusargs("deaf_intervals=%f", intervals));
    interval_cycles = 256 * longint'(share_interval);
    interval_ns = interval_cycles * CLK_NS;
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    poll_all();
    victim = pick_follower();
    check(victim >= 0, "deaf_victim", "a follower in RUN");
    if (victim < 0) return;
    index = die_index[victim];
    for (int d = 0; d < DIES; d++) other_index[d] = die_index[d];

    // stuck right after the die's own heartbeat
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
    check(seen, "deaf_after_heartbeat", $sformatf("SHARE of index %0d delivered", index));
    read_reg(victim, KVR_REG_EVENTS, events_before);
    stack_transient = 1'b1;
    die_isolated[victim] = 1'b1;
    rail_start(all_dies() & ~die_mask(victim));
    first = data_frames.size();
    fault_ns = $realtime;
    data_deaf[victim] = 1'b1;
    $display("tb_stack: DATA input of die %0d stuck high at %0.1f us, pull kept", victim,
             fault_ns / 1000.0);
    for (int d = 0; d < DIES; d++) begin
      last_own[d]  = fault_ns;
      worst_gap[d] = 0.0;
    end

    // own frames of the other dies on the line, and the stuck die's pull
    read = first;
    last_on_ns = fault_ns;
    pulled_ns = 0.0;
    pull_from_ns = -1.0;
    limit = g_die[0].cycle + longint'(intervals * interval_cycles);
    while (g_die[0].cycle < limit) begin
      @(posedge g_die[0].clk);
      for (int p = 0; p < P; p++)
        if (die_pwm[2*(victim*P+p)+:2] === KVR_PWM_HIGH && !corner_forced($realtime, $realtime))
          last_on_ns = $realtime;
      if (die_data_pull[victim] === 1'b1 && pull_from_ns < 0.0) pull_from_ns = $realtime;
      if (die_data_pull[victim] !== 1'b1 && pull_from_ns >= 0.0) begin
        if ($realtime - fault_ns > 2.0 * interval_ns) pulled_ns += $realtime - pull_from_ns;
        pull_from_ns = -1.0;
      end
      for (; read < data_frames.size(); read++)
        if (data_frames[read].crc_ok && !data_frames[read].flagged)
          for (int d = 0; d < DIES; d++)
            if (d != victim && other_index[d] >= 0 && data_frames[read].id[7:5] == other_index[d]) begin
              if (data_frame_ns[read] - last_own[d] > worst_gap[d])
                worst_gap[d] = data_frame_ns[read] - last_own[d];
              last_own[d] = data_frame_ns[read];
            end
    end
    for (int d = 0; d < DIES; d++)
      if ($realtime - last_own[d] > worst_gap[d]) worst_gap[d] = $realtime - last_own[d];

    // the other dies
    for (int d = 0; d < DIES; d++)
      if (d != victim) begin
        measure($sformatf("deaf_die%0d_own_frame_gap_intervals", d), worst_gap[d] / interval_ns,
                2.0);
        poll_die(d);
        check(die_state[d] == KVR_ST_RUN && die_active[d] != 0 && last_turn_on[d] > $realtime -
                  2 * PERIOD_COUNTS * CLK_NS, $sformatf("deaf_die%0d_switching", d), die_line(d));
      end
    rail_stop("deaf");

    // the stuck die
    read_reg(victim, KVR_REG_STATUS, status);
    read_reg(victim, KVR_REG_EVENTS, events_after);
    retries = (events_after[23:16] - events_before[23:16]) & 8'hff;
    report("deaf_retries_counted", retries);
    report("deaf_pull_after_two_intervals_fraction",
           pulled_ns / ((intervals - 2.0) * interval_ns));
    // All-on drives every live phase, so high side time under it is left out.
    measure("deaf_last_high_side_intervals", (last_on_ns - fault_ns) / interval_ns,
            2.0 + PERIOD_COUNTS / interval_cycles);
    check(status[23:20] == 4'h0, "deaf_die_tristated", $sformatf("STATUS 0x%08h", status));
    stack_transient = 1'b0;
  endtask

  // JOINER KEEPS ITS LOCK THROUGH THE ADD
  // A follower is reset and comes back on a clock 300 ppm from the leader's.
  // It acquires the leader's frames, joins and is added by a commit. The lock
  // specification (Acquisition) keeps the follower mode from acquisition into
  // RUN, so LOCK_STATUS must read LOCKED two frames before F and 20 cycles
  // after the frame start of F, with the trim kept.
  localparam int JOIN_LOCK_PPM = 300;
  localparam int JOIN_TRIM_KEPT = 8;  // LOCK.SLEW at reset, 1/256 count

  function automatic int corner_trim(input logic [31:0] lock_status);
    return int'({{14{lock_status[17]}}, lock_status[17:0]});
  endfunction

  task automatic run_join_lock();
    int victim, leader, first, at, f, distance, trim_before, trim_after;
    logic [31:0] lock_before, lock_after, frame_num;
    longint limit;
    bit joined, found, timed;
    poll_all();
    leader = leader_die;
    victim = pick_follower();
    check(victim >= 0 && leader >= 0, "join_lock_victim", "a leader and a follower in RUN");
    if (victim < 0 || leader < 0) return;
    pins_off();
    poll_enable = 1'b0;
    frame_watch = 1'b0;

    // back on a clock 300 ppm from the leader's
    ppm[victim] = ppm[leader] + ((ppm[leader] > 0.0) ? -JOIN_LOCK_PPM : JOIN_LOCK_PPM);
    clock_ns[victim] = CLK_NS / (1.0 + ppm[victim] * 1.0e-6);
    $display("tb_stack: die %0d reset onto %0.1f ppm, leader die %0d at %0.1f ppm", victim,
             ppm[victim], leader, ppm[leader]);
    first = data_frames.size();
    reset_die(victim, 1'b0);

    // the commit that adds it: a GO whose member map holds every die
    found = 1'b0;
    joined = 1'b0;
    limit = g_die[0].cycle + 3 * longint'(KVR_COMMIT_LEAD + 64) * FRAME_CYCLES;
    while (!found && g_die[0].cycle < limit) begin
      wait_cycles(64);
      for (at = first; at < data_frames.size() && !found; at++)
        if (data_frames[at].ftype == KVR_FT_CONFIG && data_frames[at].crc_ok &&
          !data_frames[at].flagged && data_frames[at].payload[KVR_PL_CONFIG_GO] &&
          $countones(data_frames[at].payload[22:15]) == DIES)
          found = 1'b1;
      first = at;
    end
    check(found, "join_lock_add_go", "a GO naming every die");
    if (!found) return;
    f = int'({data_frames[first-1].payload[6:0], 3'b000});
    $display("tb_stack: add commit GO at %0.1f us, F %0d", data_frame_ns[first - 1] / 1000.0, f);

    // two frames before F, then 20 cycles after the frame start of F
    timed = 1'b0;
    lock_before = '0;
    lock_after = '0;
    limit = g_die[0].cycle + 1100 * longint'(FRAME_CYCLES);
    while (g_die[0].cycle < limit && !timed) begin
      corner_wait_leader_pull();
      wait_cycles(SHED_POLL_DELAY);
      read_reg(leader, KVR_REG_FRAME_NUM, frame_num);
      distance = (f - int'(frame_num[9:0])) & 1023;
      if (distance > 2 && distance < 1000) continue;
      if (distance != 2) break;
      read_reg(victim, KVR_REG_LOCK_STATUS, lock_before);
      corner_wait_leader_pull();
      corner_wait_leader_pull();
      wait_cycles(20 - 2);
      read_reg(victim, KVR_REG_LOCK_STATUS, lock_after);
      read_reg(leader, KVR_REG_FRAME_NUM, frame_num);
      timed = frame_num[9:0] == 10'(f);
    end
    check(timed, "join_lock_reads_timed", $sformatf(
          "reads at F - 2 and in F, leader FRAME_NUM %0d after", frame_num[9:0]));
    trim_before = corner_trim(lock_before);
    trim_after  = corner_trim(lock_after);
    $display("tb_stack: die %0d LOCK_STATUS 0x%08h two frames before F, 0x%08h after the switch",
             victim, lock_before, lock_after);
    check(lock_before[KVR_LOCK_STATUS_LOCKED], "join_lock_locked_before", $sformatf(
          "LOCK_STATUS 0x%08h", lock_before));
    check(lock_after[KVR_LOCK_STATUS_LOCKED], "join_lock_locked_after", $sformatf(
          "LOCK_STATUS 0x%08h", lock_after));
    check((trim_after - trim_before <= JOIN_TRIM_KEPT) && (trim_before - trim_after <= JOIN_TRIM_KEPT),
          "join_lock_trim_kept", $sformatf("TRIM %0d before, %0d after, 1/256 count", trim_before,
                                           trim_after));
    poll_enable = 1'b1;
    frame_watch = 1'b1;
    wait_cycles(8 * FRAME_CYCLES);
    poll_all();
    check(die_state[victim] == KVR_ST_RUN && die_active[victim] == die_live[victim],
          "join_lock_joined", die_line(victim));
  endtask

  // HOLD AFTER AN UNSEEN FULL SWITCH
  // Three dies, the leader at index 0 with both its phases shed by commit.
  // Die 2 pulls ALERT for 150 cycles. With +hold_case=leader_reset the leader
  // is held in reset from the middle of the all-on, and with dead_sync the
  // SYNC pin of die 1 is open (fallback) and the leader's mark reaches every
  // other die. Every live phase of every die in RUN must switch again within
  // +hold_frames frame starts of the end of the all-on (the lock
  // specification's bound), in a slot that no other phase uses.
  task automatic run_hold_bound();
    string hold_case;
    int target, hold_frames, leader, victim, other;
    bit reached;
    bit [7:0] watched;
    logic [31:0] status;
    longint limit;
    real end_ns, period_ns, step_amps;
    int end_count, pulls;
    hold_case = "leader_reset";
    step_amps = STEP_AMPS_PER_PHASE;
    void'($value$plusargs("step_amps=%f", step_amps));
    target = 2;
    hold_frames = 8;
    void'($value$plusargs("hold_case=%s", hold_case));
    void'($value$plusargs("shed_target=%d", target));
    void'($value$plusargs("hold_frames=%d", hold_frames));
    period_ns = PERIOD_COUNTS * CLK_NS;
    near_check = 1'b1;
    shed_start(1'b0);
    corner_shed_to(target, reached);
    shed_wait_frames(8);
    leader = -1;
    victim = -1;
    other  = -1;
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 0) leader = d;
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 1) victim = d;
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 2) other = d;
    end
    check(reached && leader >= 0 && victim >= 0 && other >= 0 && die_active[leader] == 0,
          "hold_leader_shed", $sformatf("count %0d, %s", shed_active_eff, (leader >= 0) ? die_line(leader) : "no leader"));
    shed_finish();
    if (!reached || leader < 0 || victim < 0 || other < 0) return;

    // The die's own monitors judge the slots from here.
    frame_watch = 1'b0;
    if (hold_case == "dead_sync") begin
      sync_pin_open[victim] = 1'b1;
      status = '0;
      limit = g_die[0].cycle + 40 * FRAME_CYCLES;
      while (!status[KVR_STATUS_FALLBACK] && g_die[0].cycle < limit) begin
        wait_cycles(FRAME_CYCLES);
        read_reg(victim, KVR_REG_STATUS, status);
      end
      check(status[KVR_STATUS_FALLBACK], "hold_victim_fallback", $sformatf(
            "die %0d STATUS 0x%08h", victim, status));
      wait_cycles(16 * FRAME_CYCLES);
    end

    foreach (corner_ons[g]) corner_ons[g].delete();
    corner_record = 1'b1;
    fork
      corner_step(step_amps, 80, end_ns, end_count);
      if (hold_case == "leader_reset") begin
        pulls = alert_starts.size();
        limit = g_die[0].cycle + 40 * FRAME_CYCLES;
        while (alert_starts.size() == pulls && g_die[0].cycle < limit) @(posedge g_die[0].clk);
        wait_cycles(75);
        stack_transient = 1'b1;
        reset_die(leader, 1'b1);
      end
    join
    watched = '0;
    for (int d = 0; d < DIES; d++) if (!die_isolated[d] && die_state[d] == KVR_ST_RUN) watched[d] = 1'b1;
    wait_cycles(longint'((hold_frames + 16) * PERIOD_COUNTS));
    corner_switching("hold", watched, 1'b0, end_ns, end_ns + (hold_frames + 1) * period_ns,
                     end_ns + (hold_frames + 16) * period_ns);
    report("hold_alert_pulls_after", alert_ends.size());
    corner_record = 1'b0;
  endtask

  // PLAIN SYNC PULSE NARROWER THAN THE BLACKOUT
  // Three dies run with SYNC_WIDTH W (+sync_width) and BLACKOUT at reset. A
  // shed commit is in force and the next one is acknowledged by every
  // follower, so the leader's GO is outstanding. A load step is placed so
  // that its all-on ends at count 100 to 400 of the leader's next frame,
  // before the GO is delivered, so the leader's next pulse is plain
  // (current share specification, Full switch). Every follower must read it
  // as plain (lock specification, Marked pulse): its ACTIVE_COUNT stays that
  // of the leader and its active phases keep switching until the leader's
  // own full switch.
  task automatic run_plain_short();
    int epoch, end_count, first, bad_polls, leader;
    bit ack_done, leader_full;
    bit [7:0] ack_from;
    bit [3:0] active_before[DIES];
    longint limit;
    real end_ns, period_ns, go_ns, next_rise, after_rise, last_rise, half_slot, full_ns, step_amps;
    step_amps = 10.0;
    void'($value$plusargs("step_amps=%f", step_amps));
    period_ns = PERIOD_COUNTS * CLK_NS;
    near_check = 1'b1;
    shed_start(1'b0);
    shed_drop = 4094;
    shed_add  = 4095;
    shed_program(1'b1);
    shed_wait_count(PHASES - 1, 1'b1, "plain_first_shed");
    leader = leader_die;

    // every ACK of the next shed commit
    first = data_frames.size();
    epoch = -1;
    ack_from = '0;
    ack_done = 1'b0;
    limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 6 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    while (!ack_done && g_die[0].cycle < limit) begin
      @(posedge g_die[0].clk);
      for (; first < data_frames.size(); first++)
        if (data_frames[first].crc_ok && !data_frames[first].flagged) begin
          if (data_frames[first].ftype == KVR_FT_ACTIVE && data_frames[first].payload[23:18] != 0 &&
              data_frames[first].payload[23:18] < shed_active_eff && epoch < 0)
            epoch = data_frames[first].id[4:0];
          if (data_frames[first].ftype == KVR_FT_ACK && epoch >= 0 &&
              data_frames[first].payload[23:19] == epoch)
            ack_from[data_frames[first].id[7:5]] = 1'b1;
        end
      ack_done = epoch >= 0 && $countones(ack_from) == DIES - 1;
    end
    check(ack_done, "plain_commit_acknowledged", $sformatf("epoch %0d, ACK from %b", epoch, ack_from));
    if (!ack_done) begin
      shed_finish();
      return;
    end
    shed_drop = 1;
    shed_program(1'b1);

    // all-on while the GO is outstanding
    for (int d = 0; d < DIES; d++) active_before[d] = die_active[d];
    foreach (corner_ons[g]) corner_ons[g].delete();
    corner_record = 1'b1;
    corner_step(step_amps, 80, end_ns, end_count);
    bad_polls = 0;
    leader_full = 1'b0;
    full_ns = -1.0;
    limit = g_die[0].cycle + 24 * FRAME_CYCLES;
    while (!leader_full && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES / 4);
      if (die_state[leader] == KVR_ST_RUN && shed_count[leader] == 0) begin
        leader_full = 1'b1;
        full_ns = $realtime;
        break;
      end
      for (int d = 0; d < DIES; d++)
        if (d != leader && die_state[d] == KVR_ST_RUN && shed_count[d] != shed_count[leader]) begin
          bad_polls++;
          if (bad_polls <= REPORT_LIMIT)
            $display("tb_stack: ACTIVE_COUNT %0d against the leader's %0d at leader frame %0d, %s",
                     shed_count[d], shed_count[leader], leader_frames, die_line(d));
        end
    end
    if (full_ns < 0.0) full_ns = $realtime;
    next_rise = -1.0;
    foreach (leader_rises[i]) if (next_rise < 0.0 && leader_rises[i] > end_ns) next_rise = leader_rises[i];
    go_ns = -1.0;
    for (int i = data_frames.size() - 1; i >= 0; i--)
      if (data_frames[i].ftype == KVR_FT_CONFIG && data_frames[i].crc_ok && !data_frames[i].flagged &&
          data_frames[i].payload[KVR_PL_CONFIG_GO] && data_frames[i].id[4:0] == epoch)
        go_ns = data_frame_ns[i];
    report("plain_all_on_end_count", end_count);
    report("plain_go_after_next_frame_start_cycles", (go_ns - next_rise) / CLK_NS);
    check(end_count >= 100 && end_count <= 400 && next_rise > 0.0 && (go_ns < 0.0 || go_ns > next_rise),
          "plain_pulse_placed", $sformatf(
          "all-on ends at count %0d, GO delivered %0.1f cycles after the next frame start", end_count,
          (go_ns - next_rise) / CLK_NS));
    begin
      real fall;
      fall = corner_first_after(next_rise, corner_sync_falls[leader]);
      report("plain_leader_pulse_cycles", (fall - next_rise) / clock_ns[leader]);
      check(next_rise > 0.0 && fall > 0.0 && $rtoi((fall - next_rise) / clock_ns[leader] + 0.5) == corner_sync_width,
            "plain_leader_pulse", $sformatf("leader pulled SYNC %0.1f cycles at the frame start after the all-on, SYNC_WIDTH %0d",
                                            (fall - next_rise) / clock_ns[leader], corner_sync_width));
    end
    check(bad_polls == 0, "plain_no_full_switch", $sformatf(
          "%0d follower polls with an ACTIVE_COUNT other than the leader's before its full switch",
          bad_polls));
    // Every phase of the shed set turns on in the frame that the plain pulse
    // closes, which starts at the frame start after the pulse.
    after_rise = -1.0;
    last_rise = -1.0;
    foreach (leader_rises[i])
      if (after_rise < 0.0 && leader_rises[i] > next_rise + CLK_NS) after_rise = leader_rises[i];
      else if (after_rise > 0.0 && last_rise < 0.0 && leader_rises[i] > after_rise + CLK_NS)
        last_rise = leader_rises[i];
    half_slot = PERIOD_COUNTS / PHASES / 2.0 * CLK_NS;
    for (int d = 0; d < DIES; d++) die_active[d] = active_before[d];
    check(after_rise > 0.0 && last_rise > 0.0, "plain_frames_seen", $sformatf(
          "leader frame starts at %0.3f, %0.3f and %0.3f us", next_rise / 1000.0, after_rise / 1000.0,
          last_rise / 1000.0));
    if (after_rise > 0.0 && last_rise > 0.0)
      corner_switching("plain", 8'hff, 1'b1, after_rise - half_slot, last_rise - half_slot,
                       last_rise - half_slot);
    corner_record = 1'b0;
    shed_finish();
  endtask

  // START ALIGN ON A FRAME START OF THE STARTER'S OWN TIMER
  // Two dies start a stack twice. The first start-up gives the number of the
  // starter's cycles from the first pull of its START frame to its first SYNC
  // pull. The charge pulses of the starter's own phases in the second walk
  // give its free-running frame starts, because a charge request is made in
  // the frame start cycle (DPWM specification, Channels). Once the starter
  // pulls DATA for START, PERIOD is changed for one or two of its frames so
  // that a free-running frame start falls +align_offset cycles from the
  // align (0, or 1 either side), and put back. The first SYNC pulse of RUN
  // must last exactly SYNC_WIDTH cycles (interface, Timing).
  localparam int ALIGN_PERIOD_MAX = 708;  // counts, the PERIOD limits
  localparam int ALIGN_PERIOD_MIN = 284;
  localparam int ALIGN_WRITE_MARGIN = 80;  // cycles before the frame start that takes it
  localparam int ALIGN_ATTEMPTS = 6;

  task automatic run_start_align();
    int starter, other, offset, start_index, lead, walk_frames, counted, phase, fits, ends;
    int cycles[$], length[8], shift[8];
    real tick, pull_ns, rise_ns, fall_ns, reference, detect_ns, next_ns, enum_ns;
    longint align, frame_cycle, target, limit;
    bit found, ok, planned;
    logic [31:0] period_reset;
    offset = 0;
    void'($value$plusargs("align_offset=%d", offset));
    pins_off();
    poll_enable = 1'b0;
    frame_watch = 1'b0;
    starter = -1;
    for (int d = 0; d < DIES; d++) if (die_index[d] == 0) starter = d;
    other = (starter == 0) ? 1 : 0;
    check(DIES == 2 && starter >= 0, "align_starter", $sformatf("starter die %0d of %0d", starter, DIES));
    if (DIES != 2 || starter < 0) return;
    tick = clock_ns[starter];

    // the first start-up: START pull to the first SYNC pull
    start_index = -1;
    foreach (data_frames[i])
      if (start_index < 0 && data_frames[i].ftype == KVR_FT_START && data_frames[i].crc_ok) start_index = i;
    // the start bit of START is the starter's first pull after the walk's last frame
    detect_ns = -1.0;
    foreach (data_frames[i])
      if (i < start_index && data_frames[i].crc_ok && !data_frames[i].flagged &&
          (data_frames[i].ftype == KVR_FT_CHARGE || data_frames[i].ftype == KVR_FT_SKIP))
        detect_ns = data_frame_ns[i];
    pull_ns = (start_index >= 0 && detect_ns > 0.0) ? corner_first_after(detect_ns, corner_data_rises[starter]) : -1.0;
    rise_ns = corner_first_after(pull_ns, corner_sync_rises[starter]);
    lead = $rtoi((rise_ns - pull_ns) / tick + 1000.5) - 1000;
    check(start_index >= 0 && pull_ns > 0.0 && rise_ns > 0.0, "align_first_startup", $sformatf(
          "START pulled at %0.3f us, first SYNC pull %0d cycles later", pull_ns / 1000.0, lead));
    report("align_start_pull_to_sync_cycles", lead);
    if (start_index < 0 || pull_ns < 0.0 || rise_ns < 0.0) return;
    walk_frames = 0;
    foreach (data_frames[i])
      if (i < start_index && data_frames[i].crc_ok && !data_frames[i].flagged &&
          (data_frames[i].ftype == KVR_FT_CHARGE || data_frames[i].ftype == KVR_FT_SKIP))
        walk_frames++;
    check(walk_frames == expected.phases_enum, "align_walk_frames", $sformatf(
          "%0d CHARGE and SKIP frames before START, N %0d", walk_frames, expected.phases_enum));
    read_reg(starter, KVR_REG_PERIOD, period_reset);

    // Start-ups again until the align can be reached: each attempt releases
    // the other die later, which moves the align against the starter's timer.
    planned = 1'b0;
    for (int attempt = 0; attempt < ALIGN_ATTEMPTS && !planned; attempt++) begin
      while (apb_busy[starter] || apb_busy[other]) #(1);
      counted = data_frames.size();
      die_rst_n = '0;
      wait_cycles(100);
      foreach (corner_ons[g]) corner_ons[g].delete();
      corner_record = 1'b1;
      for (int d = 0; d < DIES; d++) begin
        fork
          automatic int dd = d;
          automatic int tries = attempt;
          begin
            // the starter again, by an earlier release
            if (dd != starter) #(8000.0 + 997.0 * tries);
            die_rst_n[dd] = 1'b1;
            #(1);
            configure(dd);
          end
        join_none
      end
      wait fork;
      $display("tb_stack: start-up %0d from %0.1f us", attempt + 2, $realtime / 1000.0);

      // the starter's START pull, after the last frame of the walk
      found = 1'b0;
      limit = g_die[0].cycle + 200000 + 16000 * PHASES;
      walk_frames = 0;
      detect_ns = -1.0;
      enum_ns = $realtime;
      while (!found && g_die[0].cycle < limit) begin
        @(posedge g_die[0].clk);
        for (; counted < data_frames.size(); counted++)
          if (data_frames[counted].crc_ok && !data_frames[counted].flagged) begin
            if (data_frames[counted].ftype == KVR_FT_ENUM) begin
              walk_frames = 0;
              enum_ns = data_frame_ns[counted];
            end
            if (data_frames[counted].ftype == KVR_FT_CHARGE || data_frames[counted].ftype == KVR_FT_SKIP) begin
              walk_frames++;
              if (walk_frames == expected.phases_enum) detect_ns = data_frame_ns[counted];
            end
          end
        if (detect_ns > 0.0 && corner_first_after(detect_ns, corner_data_rises[starter]) > 0.0) found = 1'b1;
      end
      check(found, "align_walk", $sformatf("%0d walk frames, then a DATA pull of the starter", walk_frames));
      if (!found) return;
      pull_ns = corner_first_after(detect_ns, corner_data_rises[starter]);

      // free-running frame starts from the starter's charge pulses of the last walk
      cycles.delete();
      reference = -1.0;
      for (int p = 0; p < P; p++)
        for (int i = 0; i < corner_ons[starter*P+p].size(); i++)
          if (corner_ons[starter*P+p][i] < pull_ns && corner_ons[starter*P+p][i] > enum_ns &&
              (reference < 0.0 || corner_ons[starter*P+p][i] - tick < reference))
            reference = corner_ons[starter*P+p][i] - tick;
      for (int p = 0; p < P; p++)
        for (int i = 0; i < corner_ons[starter*P+p].size(); i++)
          if (corner_ons[starter*P+p][i] < pull_ns && corner_ons[starter*P+p][i] > enum_ns)
            cycles.push_back($rtoi((corner_ons[starter*P+p][i] - tick - reference) / tick + 1000.5) - 1000);
      phase = -1;
      fits = 0;
      for (int c = 0; c < 4; c++) begin
        ok = 1'b1;
        foreach (cycles[i]) begin
          frame_cycle = 0;
          for (int k = 0; frame_cycle < cycles[i]; k++) frame_cycle += 531 + ((k % 4 == c) ? 1 : 0);
          if (frame_cycle != cycles[i]) ok = 1'b0;
        end
        if (ok) begin
          fits++;
          phase = c;
        end
      end
      if (fits != 1) begin
        string list;
        list = "";
        foreach (cycles[i]) list = {list, $sformatf(" %0d", cycles[i])};
        $display("tb_stack: charge turn-ons of the starter at cycles%s", list);
      end
      $display("tb_stack: %0d charge pulses of the starter, %0d frame length patterns fit", cycles.size(), fits);
      if (fits != 1) begin
        wait_cycles(4 * FRAME_CYCLES);
        continue;
      end

      // Frame starts from the START pull on. F0 is the first one after the
      // pull, at which the starter may apply offsets of its own, so lengths
      // are changed from frame 1 on, and frame j starts at F0 plus the
      // lengths before it.
      align = $rtoi((pull_ns - reference) / tick + 1000.5) - 1000 + lead - 2;
      target = align - offset;
      begin
        longint start, earliest;
        int k, remaining, last;
        earliest = $rtoi(($realtime - reference) / tick + 1000.5) - 1000 + 4;
        frame_cycle = 0;
        k = 0;
        while (frame_cycle < earliest) begin
          frame_cycle += 531 + ((k % 4 == phase) ? 1 : 0);
          k++;
        end
        for (int j = 0; j < 8; j++) begin
          length[j] = 531 + (((k + j) % 4 == phase) ? 1 : 0);
          shift[j] = 0;
        end
        start = frame_cycle;
        last = 0;
        while (start + length[last] <= target) begin
          start += length[last];
          last++;
        end
        remaining = int'(target - start);
        if (remaining > 0 && last > 1 && remaining <= (last - 1) * (ALIGN_PERIOD_MAX - 532)) begin
          for (int j = 1; j < last && remaining > 0; j++) begin
            shift[j] = (remaining > ALIGN_PERIOD_MAX - 532) ? ALIGN_PERIOD_MAX - 532 : remaining;
            remaining -= shift[j];
          end
        end else if (remaining > 0 && last > 0) begin
          remaining = int'(target - start - length[last]);
          for (int j = 1; j <= last && remaining < 0; j++) begin
            shift[j] = (remaining < ALIGN_PERIOD_MIN - 531) ? ALIGN_PERIOD_MIN - 531 : remaining;
            remaining -= shift[j];
          end
        end else if (remaining > 0) begin
          remaining = -1;
        end
        planned = remaining == 0;
        $display("tb_stack: align predicted at cycle %0d of the starter, frame start wanted at %0d, frames from cycle %0d changed by %0d %0d %0d%s",
                 align, target, frame_cycle, shift[0], shift[1], shift[2], planned ? "" : ", out of reach");
      end

      // one write a frame, each just after the frame start before the one
      // that takes it, and back
      if (planned) begin
        longint at;
        logic [31:0] back;
        at = frame_cycle;
        for (int j = 1; j < 8 && shift[j] != 0; j++) begin
          next_ns = reference + (at + 4) * tick;
          if ($realtime < next_ns) #(next_ns - $realtime);
          apb(starter, 1'b1, KVR_REG_PERIOD, ((531 + shift[j]) << 8) | (period_reset & 32'hff), back);
          at += length[j-1] + shift[j-1];
          check($realtime < reference + (at - ALIGN_WRITE_MARGIN) * tick, $sformatf("align_write%0d_in_time", j),
                $sformatf("%0.1f cycles before the frame start", (reference + at * tick - $realtime) / tick));
        end
        next_ns = reference + (at + 4) * tick;
        if ($realtime < next_ns) #(next_ns - $realtime);
        apb(starter, 1'b1, KVR_REG_PERIOD, period_reset, back);
        apb(starter, 1'b0, KVR_REG_PERIOD, 32'h0, back);
        check(back == period_reset, "align_period_restored", $sformatf("PERIOD 0x%08h", back));
      end else begin
        wait_cycles(4 * FRAME_CYCLES);
      end
    end
    check(planned, "align_reached", $sformatf("a frame start placed within %0d start-ups", ALIGN_ATTEMPTS));
    if (!planned) return;

    // the first SYNC pulses of RUN
    limit = g_die[0].cycle + 6 * FRAME_CYCLES;
    while (corner_first_after(pull_ns, corner_sync_rises[starter]) < 0.0 && g_die[0].cycle < limit)
      wait_cycles(16);
    wait_cycles(4 * FRAME_CYCLES);
    rise_ns = corner_first_after(pull_ns, corner_sync_rises[starter]);
    fall_ns = corner_first_after(rise_ns, corner_sync_falls[starter]);
    check(rise_ns > 0.0 && fall_ns > 0.0, "align_first_sync", $sformatf(
          "first SYNC pull of the starter at %0.3f us", rise_ns / 1000.0));
    if (rise_ns < 0.0 || fall_ns < 0.0) return;
    begin
      logic [31:0] status;
      read_reg(starter, KVR_REG_STATUS, status);
      check(status[2:0] == KVR_ST_RUN && status[7] && status[6:4] == 0, "align_same_starter", $sformatf(
            "die %0d STATUS 0x%08h", starter, status));
    end
    report("align_predicted_error_cycles", ((rise_ns - reference) / tick - 2.0) - align);
    // The pulse starts in the cycle after the align's frame start, or one
    // cycle earlier where a free-running frame start in the align cycle comes
    // first.
    ends = $rtoi((rise_ns - reference) / tick + 1000.5) - 1000 - 2 - int'(align);
    check(ends == 0 || ends == -1, "align_placed", $sformatf(
          "first SYNC pull %0d cycles from the cycle after the predicted align's frame start (%0d), free-running frame start %0d cycles before the align",
          ends, align, offset));
    ends = 0;
    for (int i = 0; i < 3; i++) begin
      real width, gap;
      width = (fall_ns - rise_ns) / tick;
      next_ns = corner_first_after(fall_ns, corner_sync_rises[starter]);
      gap = (next_ns - rise_ns) / tick;
      report($sformatf("align_sync_pulse%0d_cycles", i), width);
      check($rtoi(width + 0.5) == SYNC_WIDTH, $sformatf("align_sync_pulse%0d_width", i), $sformatf(
            "%0.1f cycles, SYNC_WIDTH %0d", width, SYNC_WIDTH));
      if (i == 0)
        check(gap > 530.5 && gap < 533.5, "align_first_frame", $sformatf(
              "%0.1f cycles to the next SYNC pull", gap));
      rise_ns = next_ns;
      fall_ns = corner_first_after(rise_ns, corner_sync_falls[starter]);
      if (rise_ns < 0.0 || fall_ns < 0.0) break;
    end
    corner_record = 1'b0;
  endtask

  // TABLE PASS THAT ENDS INSIDE THE PENDING LATENCY
  // The last die is left out of the ring at start-up and its SYNC pin is
  // open, so it waits in JOIN without lock and sends no JOIN. The leader
  // starts a shed commit, which the follower holds with its GO. The pin then
  // closes at the leader frame that puts the last entry of the joiner's TABLE
  // pass about 460 cycles before F, inside the latency of the pending
  // configuration, which restarts on every entry (sequencer specification,
  // Table transfer). The frame is one whose pass no SHARE frame of the other
  // dies can reach, so the pass runs at the bus rate; where none fits, the
  // commit is let through and another is started. From F the leader and the
  // follower must switch every live phase again within the latency, two
  // frame starts and a slot (sequencer specification, Pending configuration;
  // lock specification, Commit).
  localparam int JOIN_CLOSE_TO_END = 28840;  // cycles from the pin closing to the last entry, at the bus rate
  localparam int JOIN_CLOSE_TO_JOIN = 9000;  // cycles to the first JOIN, less a margin
  localparam int JOIN_LATENCY_MAX = 3498;  // pending latency at N of 15
  localparam real JOIN_TABLE_BEFORE_F = 460.0;  // cycles, the middle of 20 to 900

  initial begin
    wait (setup_done);
    if (scenario == "join_late") begin
      rin_stuck_low[DIES-1] = 1'b1;
      sync_pin_open[DIES-1] = 1'b1;
      for (int d = 1; d < DIES; d++) release_delay_ns[d] = 8000.0;
    end
  end

  function automatic real join_frame_start(input int i);
    return data_frame_ns[i] - (TOTAL_BITS - 1) * bit_cycles * CLK_NS;
  endfunction

  // The join on the line from index first on: the first JOIN, and the last
  // TABLE entry after the second GRANT with the SHARE frames between.
  function automatic bit join_pass(input int first, output real join_start, output real table_end,
                                   output int shares, output int entries);
    int grants;
    bit done;
    join_start = -1.0;
    table_end = -1.0;
    shares = 0;
    entries = 0;
    grants = 0;
    done = 1'b0;
    for (int i = first; i < data_frames.size() && !done; i++) begin
      if (!data_frames[i].crc_ok || data_frames[i].flagged) continue;
      case (data_frames[i].ftype)
        KVR_FT_JOIN: if (join_start < 0.0) join_start = join_frame_start(i);
        KVR_FT_GRANT: if (join_start >= 0.0) grants++;
        KVR_FT_SHARE: if (grants >= 2) shares++;
        KVR_FT_TABLE: if (grants >= 2) begin
          entries++;
          if (data_frames[i].payload[0]) begin
            table_end = data_frame_ns[i];
            done = 1'b1;
          end
        end
        default: ;
      endcase
    end
    return done;
  endfunction

  // Start of the last SHARE frame of an index, or -1
  function automatic real join_last_share(input int index);
    for (int i = data_frames.size() - 1; i >= 0; i--)
      if (data_frames[i].ftype == KVR_FT_SHARE && data_frames[i].crc_ok && !data_frames[i].flagged &&
          data_frames[i].id[7:5] == index)
        return join_frame_start(i);
    return -1.0;
  endfunction

  // No SHARE of a die whose last one started at the time given falls between
  // the two times.
  function automatic bit join_share_free(input real last, input real from, input real to, input real interval_ns);
    real next;
    if (last < 0.0) return 1'b0;
    next = last;
    while (next < from) next += interval_ns;
    return next > to;
  endfunction

  task automatic run_join_late();
    int leader, follower, joiner, f, distance, shares, entries, first;
    bit found, placed, done;
    logic [31:0] number;
    longint limit;
    real f_rise, close_ns, interval_ns, period_ns, join_start, table_end, ahead, share_a, share_b, rise;
    leader = -1;
    follower = -1;
    joiner = DIES - 1;
    poll_all();
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 0) leader = d;
      if (die_state[d] == KVR_ST_RUN && die_index[d] == 1) follower = d;
    end
    check(DIES == 3 && leader >= 0 && follower >= 0 && die_state[joiner] == KVR_ST_JOIN, "join_late_dies",
          $sformatf("leader %0d, follower %0d, %s", leader, follower, die_line(joiner)));
    if (leader < 0 || follower < 0 || die_state[joiner] != KVR_ST_JOIN) return;
    pins_off();
    poll_enable = 1'b0;
    frame_watch = 1'b0;
    near_check = 1'b1;
    interval_ns = 256.0 * share_interval * CLK_NS;
    period_ns = PERIOD_COUNTS * clock_ns[leader];

    // a shed commit, and the frame at which the pin closes
    placed = 1'b0;
    for (int attempt = 0; attempt < 4 && !placed; attempt++) begin
      first = data_frames.size();
      shed_drop = 4094;
      shed_add = 4095;
      shed_dwell = 16;
      shed_program(1'b1);
      found = 1'b0;
      limit = g_die[0].cycle + 4 * 256 * longint'(share_interval) + 2 * KVR_COMMIT_LEAD * FRAME_CYCLES;
      while (!found && g_die[0].cycle < limit) begin
        wait_cycles(64);
        for (int at = first; at < data_frames.size() && !found; at++)
          if (data_frames[at].ftype == KVR_FT_CONFIG && data_frames[at].crc_ok && !data_frames[at].flagged &&
              data_frames[at].payload[KVR_PL_CONFIG_GO]) begin
            found = 1'b1;
            f = int'({data_frames[at].payload[6:0], 3'b000});
          end
      end
      // no further shed decision for the rest of the test
      shed_dwell = 4000;
      shed_program(1'b1);
      check(found, "join_late_shed_go", $sformatf("GO of a shed commit, attempt %0d", attempt));
      if (!found) return;

      // The leader can replace the commit in its first frames, so F is taken
      // from the last GO once 64 frames have passed without another CONFIG.
      done = 1'b0;
      while (!done) begin
        int seen;
        seen = data_frames.size();
        wait_cycles(64 * FRAME_CYCLES);
        done = corner_frame_index(seen, KVR_FT_CONFIG) < 0;
      end
      for (int at = first; at < data_frames.size(); at++)
        if (data_frames[at].ftype == KVR_FT_CONFIG && data_frames[at].crc_ok && !data_frames[at].flagged &&
            data_frames[at].payload[KVR_PL_CONFIG_GO])
          f = int'({data_frames[at].payload[6:0], 3'b000});
      corner_wait_leader_pull();
      rise = leader_rises[$];
      read_reg(leader, KVR_REG_FRAME_NUM, number);
      distance = (f - int'(number[9:0])) & 1023;
      f_rise = rise + distance * period_ns;
      share_a = join_last_share(die_index[leader]);
      share_b = join_last_share(die_index[follower]);
      close_ns = -1.0;
      for (int k = 2; k < distance; k++) begin
        real at;
        at = rise + k * period_ns + 100 * CLK_NS;
        ahead = (f_rise - CLK_NS - at) / CLK_NS - JOIN_CLOSE_TO_END;
        if (ahead <= JOIN_TABLE_BEFORE_F - 266.0 || ahead > JOIN_TABLE_BEFORE_F + 266.0) continue;
        if (join_share_free(share_a, at + JOIN_CLOSE_TO_JOIN * CLK_NS, at + (JOIN_CLOSE_TO_END + 300) * CLK_NS, interval_ns) &&
            join_share_free(share_b, at + JOIN_CLOSE_TO_JOIN * CLK_NS, at + (JOIN_CLOSE_TO_END + 300) * CLK_NS, interval_ns))
          close_ns = at;
      end
      if (close_ns > 0.0)
        report("join_late_last_entry_before_f_predicted_cycles",
               (f_rise - CLK_NS - close_ns) / CLK_NS - JOIN_CLOSE_TO_END);
      $display("tb_stack: commit F %0d at %0.3f us, %s", f, f_rise / 1000.0,
               (close_ns > 0.0) ? $sformatf("SYNC pin of die %0d closes at %0.3f us", joiner, close_ns / 1000.0) :
               "no frame whose pass is free of SHARE frames");
      if (close_ns > 0.0) begin
        placed = 1'b1;
        first = data_frames.size();
        #(close_ns - $realtime);
        sync_pin_open[joiner] = 1'b0;
        check(corner_frame_index(first, KVR_FT_CONFIG) < 0, "join_late_commit_kept",
              "no CONFIG after the GO before the pin closes");
      end else begin
        wait_cycles(longint'((f_rise - $realtime) / CLK_NS) + 8 * FRAME_CYCLES);
      end
    end
    check(placed, "join_late_close_found", "a frame to close the SYNC pin at within 4 shed commits");
    if (!placed) return;

    // the pass
    foreach (corner_ons[g]) corner_ons[g].delete();
    corner_record = 1'b1;
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    done = 1'b0;
    while (!done && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      done = join_pass(first, join_start, table_end, shares, entries);
    end
    ahead = (f_rise - CLK_NS - table_end) / CLK_NS;
    report("join_late_first_join_after_close_cycles", (join_start - close_ns) / CLK_NS);
    report("join_late_last_entry_before_f_cycles", ahead);
    check(done && ahead >= 20.0 && ahead <= 900.0, "join_late_placed", $sformatf(
          "last of %0d TABLE entries %0.1f cycles before the frame start of F, %0d SHARE frames in the pass",
          entries, ahead, shares));

    // Every phase of the commit in force switching again. The scenario's
    // all-on ends with the full set in force, so the shed commit switches at
    // F and the full set comes back only by a later commit.
    while ($realtime < f_rise + (JOIN_LATENCY_MAX + 20 * FRAME_CYCLES) * CLK_NS) wait_cycles(FRAME_CYCLES);
    poll_die(leader);
    poll_die(follower);
    corner_switching("join_late", die_mask(leader) | die_mask(follower), 1'b1, f_rise,
                     table_end + (JOIN_LATENCY_MAX + 3 * PERIOD_COUNTS) * CLK_NS, $realtime);
    check(die_phases[leader] == die_phases[follower] &&
          $countones(die_active[leader]) + $countones(die_active[follower]) == die_phases[leader] &&
          (die_active[leader] & ~die_live[leader]) == '0 && (die_active[follower] & ~die_live[follower]) == '0,
          "join_late_members_active", {die_line(leader), "; ", die_line(follower)});
    corner_record = 1'b0;
  endtask

  task automatic run_corner_scenario(output bit handled);
    handled = 1'b1;
    case (scenario)
      "data_deaf": run_data_deaf();
      "join_lock": run_join_lock();
      "hold_bound": run_hold_bound();
      "plain_short": run_plain_short();
      "start_align": run_start_align();
      "join_late": run_join_late();
      default: handled = 1'b0;
    endcase
  endtask
