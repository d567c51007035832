  // RELEASE SETTINGS
  real release_part_cycles_10ppm = 1901776.0;  // twins unique-index bound at 10 ppm, scales with 10 / ppm
  int  release_deaf_hold = 16;  // frames the leader stays deaf after the others have switched
  int  release_settle_frames = -1;  // end-state wait, three commit leads and 32 intervals unless set
  real release_step_amps = 10.0;  // a phase, added by the load step
  real release_step_slew = 0.5;  // A/ns
  int  release_run_frames = 2000;  // frames after the load step
  string release_degrade = "fallback";  // or "mark"
  string release_deaf = "open";  // or "pull", the pull cut and the receiver kept
  localparam int RESET_SHARE_GAIN = 4;  // SHARE.GAIN at reset

  function automatic longint release_interval_cycles();
    return 256 * longint'(share_interval);
  endfunction

  function automatic longint release_settle_cycles();
    if (release_settle_frames >= 0) return longint'(release_settle_frames) * FRAME_CYCLES;
    return 3 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES + 32 * release_interval_cycles();
  endfunction

  // Added to the watchdog before start-up. The scenarios set their own
  // budget once they run, because the shedding dispatch rewrites it.
  function automatic longint release_watchdog_cycles();
    int timeout;
    timeout = 80000 + 16000 * PHASES;
    void'($value$plusargs("settle_timeout=%d", timeout));
    if (scenario == "reset_values") return longint'(timeout) + 1000000;
    return 0;
  endfunction

  task automatic release_budget(input longint cycles);
    if (!$test$plusargs("watchdog=")) watchdog_cycles = g_die[0].cycle + cycles;
  endtask

  // MARK LOSS AT ONE DIE
  // While sync_mark_lost is set, the die's SYNC input is forced high once
  // the line has been low for the plain width and 4 cycles, so a marked
  // pulse reaches the die as a plain one and every plain pulse is left
  // whole.
  for (genvar d = 0; d < DIES; d++) begin : g_release_die
    initial begin
      int low;
      wait (setup_done);
      low = 0;
      forever begin
        @(posedge g_die[d].clk);
        low = (sync_line === 1'b0) ? low + 1 : 0;
        g_die[d].sync_cut = sync_mark_lost[d] && low > SYNC_WIDTH + 4;
      end
    end
  end

  // CONFIGURATION IN FORCE BY EPOCH
  // Every die is read after each frame poll, and a die's reading is taken
  // only once it repeats at the next poll, so a read torn by a switch
  // counts for nothing. Under one epoch every die in RUN must hold the
  // same N, D and active count, each active phase one slot, and each slot
  // one phase. A full switch keeps the epoch and sets the count to 0, so
  // the full set and the shed set of an epoch are kept apart. Epochs count
  // modulo 32, and the record half a turn ahead is cleared whenever an
  // epoch is first seen.
  bit epoch_watch = 1'b0;
  int epoch_reads = 0;
  int epoch_conflicts = 0;
  int epoch_polls = 0;
  bit epoch_known[32][2];
  int epoch_phases[32][2];
  int epoch_dies[32][2];
  int epoch_count[32][2];
  int epoch_first_die[32][2];
  int epoch_slot_owner[32][2][32];  // index * 4 + local phase, -1 while free
  int epoch_owner_slot[32][2][32];  // slot of index * 4 + local phase, -1 while unknown
  logic [31:0] epoch_status[DIES];
  logic [31:0] epoch_stack[DIES];
  logic [31:0] epoch_slots[DIES];
  bit epoch_read[DIES];
  logic [31:0] epoch_last[DIES][3];
  bit epoch_last_valid[DIES];

  // CONFIG frames of each epoch on DATA, with and without GO
  int epoch_go_read = 0;
  int epoch_go_leader[32];
  int epoch_go_members[32];
  int epoch_go_reused = 0;
  int epoch_config_leader[32];
  int epoch_config_members[32];
  int epoch_config_reused = 0;

  function automatic void epoch_clear(input int e);
    for (int k = 0; k < 2; k++) begin
      epoch_known[e][k] = 1'b0;
      for (int s = 0; s < 32; s++) begin
        epoch_slot_owner[e][k][s] = -1;
        epoch_owner_slot[e][k][s] = -1;
      end
    end
    epoch_go_leader[e] = -1;
    epoch_config_leader[e] = -1;
  endfunction

  initial begin
    for (int e = 0; e < 32; e++) epoch_clear(e);
    for (int d = 0; d < DIES; d++) epoch_last_valid[d] = 1'b0;
  end

  function automatic void epoch_conflict(input int d, input int e, input string what);
    epoch_conflicts++;
    if (epoch_conflicts <= REPORT_LIMIT)
      $display("epoch monitor: die %0d in force on epoch %0d, %s, leader frame %0d", d, e, what,
               leader_frames);
  endfunction

  function automatic void epoch_take(input int d);
    int e, k, index, n, dies, count, slot, key;
    e = epoch_stack[d][KVR_STACK_EPOCH_LSB+:KVR_STACK_EPOCH_W];
    n = epoch_stack[d][KVR_STACK_PHASES_LSB+:KVR_STACK_PHASES_W];
    dies = epoch_stack[d][KVR_STACK_DIES_LSB+:KVR_STACK_DIES_W];
    count = epoch_stack[d][KVR_STACK_ACTIVE_COUNT_LSB+:KVR_STACK_ACTIVE_COUNT_W];
    k = (count == 0) ? 1 : 0;
    index = epoch_status[d][KVR_STATUS_INDEX_LSB+:KVR_STATUS_INDEX_W];
    epoch_reads++;
    if (!epoch_known[e][k]) begin
      epoch_clear((e + 16) % 32);
      epoch_known[e][k] = 1'b1;
      epoch_phases[e][k] = n;
      epoch_dies[e][k] = dies;
      epoch_count[e][k] = count;
      epoch_first_die[e][k] = d;
    end else if (n != epoch_phases[e][k] || dies != epoch_dies[e][k] || count != epoch_count[e][k]) begin
      epoch_conflict(d, e, $sformatf("N %0d D %0d count %0d, die %0d held N %0d D %0d count %0d", n,
                                     dies, count, epoch_first_die[e][k], epoch_phases[e][k],
                                     epoch_dies[e][k], epoch_count[e][k]));
      return;
    end
    for (int p = 0; p < P; p++)
      if (epoch_status[d][KVR_STATUS_ACTIVE_LSB+p]) begin
        slot = epoch_slots[d][KVR_SLOTS_STRIDE*p+:KVR_SLOTS_SLOT_W];
        key  = index * 4 + p;
        if (epoch_owner_slot[e][k][key] >= 0 && epoch_owner_slot[e][k][key] != slot)
          epoch_conflict(d, e, $sformatf("index %0d phase %0d in slot %0d, earlier in slot %0d", index, p,
                                         slot, epoch_owner_slot[e][k][key]));
        else if (epoch_slot_owner[e][k][slot] >= 0 && epoch_slot_owner[e][k][slot] != key)
          epoch_conflict(d, e, $sformatf("index %0d phase %0d in slot %0d, held by index %0d phase %0d",
                                         index, p, slot, epoch_slot_owner[e][k][slot] / 4,
                                         epoch_slot_owner[e][k][slot] % 4));
        else begin
          epoch_owner_slot[e][k][key]  = slot;
          epoch_slot_owner[e][k][slot] = key;
        end
      end
  endfunction

  function automatic void epoch_go_update();
    int e, leader, members;
    while (epoch_go_read < data_frames.size()) begin
      frame_t frame;
      frame = data_frames[epoch_go_read];
      epoch_go_read++;
      if (frame.ftype != KVR_FT_CONFIG || !frame.crc_ok || frame.flagged) continue;
      e = frame.id[4:0];
      leader = frame.id[7:5];
      members = frame.payload[KVR_PL_CONFIG_MEMBERS_LSB+:8];
      if (epoch_config_leader[e] < 0) begin
        epoch_config_leader[(e+16)%32] = -1;
        epoch_go_leader[(e+16)%32] = -1;
        epoch_config_leader[e]  = leader;
        epoch_config_members[e] = members;
      end else if (epoch_config_leader[e] != leader || epoch_config_members[e] != members) begin
        epoch_config_reused++;
        if (epoch_config_reused <= REPORT_LIMIT)
          $display("epoch monitor: CONFIG of epoch %0d from index %0d with members %b, earlier from index %0d with members %b",
                   e, leader, 8'(members), epoch_config_leader[e], 8'(epoch_config_members[e]));
      end
      if (!frame.payload[KVR_PL_CONFIG_GO]) continue;
      if (epoch_go_leader[e] < 0) begin
        epoch_go_leader[e]  = leader;
        epoch_go_members[e] = members;
      end else if (epoch_go_leader[e] != leader || epoch_go_members[e] != members) begin
        epoch_go_reused++;
        $display("epoch monitor: GO of epoch %0d from index %0d with members %b, earlier from index %0d with members %b",
                 e, leader, 8'(members), epoch_go_leader[e], 8'(epoch_go_members[e]));
      end
    end
  endfunction

  task automatic epoch_read_die(input int d);
    epoch_read[d] = 1'b0;
    if (die_rst_n[d] !== 1'b1) return;
    read_reg(d, KVR_REG_STATUS, epoch_status[d]);
    read_reg(d, KVR_REG_STACK, epoch_stack[d]);
    read_reg(d, KVR_REG_SLOTS, epoch_slots[d]);
    epoch_read[d] = die_rst_n[d] === 1'b1;
  endtask

  task automatic epoch_poll();
    bit running, same;
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        epoch_read_die(dd);
      join_none
    end
    wait fork;
    epoch_polls++;
    epoch_go_update();
    for (int d = 0; d < DIES; d++) begin
      running = epoch_read[d] && epoch_status[d][2:0] == KVR_ST_RUN &&
          epoch_status[d][KVR_STATUS_INDEX_VALID];
      same = epoch_last_valid[d] && epoch_last[d][0][23:4] == epoch_status[d][23:4] &&
          epoch_last[d][1][25:0] == epoch_stack[d][25:0] && epoch_last[d][2] == epoch_slots[d];
      if (running && same) epoch_take(d);
      epoch_last_valid[d] = running;
      epoch_last[d][0] = epoch_status[d];
      epoch_last[d][1] = epoch_stack[d];
      epoch_last[d][2] = epoch_slots[d];
    end
  endtask

  initial begin
    wait (setup_done);
    forever begin
      @(frame_polls);
      if (epoch_watch) epoch_poll();
    end
  end

  task automatic epoch_finish(input string name);
    epoch_watch = 1'b0;
    report({name, "_epoch_polls"}, epoch_polls);
    report({name, "_epoch_readings"}, epoch_reads);
    report({name, "_go_epochs_reused_on_data"}, epoch_go_reused);
    check(epoch_config_reused == 0, {name, "_epoch_names_one_configuration"}, $sformatf(
          "%0d CONFIG frames on DATA with an epoch that another leader or member map used",
          epoch_config_reused));
    check(epoch_polls > 0 && epoch_reads > 0, {name, "_epoch_monitor_ran"}, $sformatf(
          "%0d polls, %0d stable readings", epoch_polls, epoch_reads));
    check(epoch_conflicts == 0, {name, "_one_configuration_an_epoch"}, $sformatf(
          "%0d readings in force that differ from another die's under the same epoch",
          epoch_conflicts));
  endtask

  // MEMBERS KEPT SWITCHING
  // Every watched die must be in RUN with a live phase switching at every
  // frame poll. Shedding never empties a die of four phases at the one
  // drop these scenarios make, so an empty active set is a run rule's
  // tri-state.
  bit quiet_watch = 1'b0;
  bit [7:0] quiet_dies = '0;
  int quiet_polls = 0;
  int quiet_off_polls = 0;

  initial begin
    wait (setup_done);
    forever begin
      @(frame_polls);
      if (quiet_watch) begin
        bit off;
        quiet_polls++;
        off = 1'b0;
        for (int d = 0; d < DIES; d++)
          if (quiet_dies[d] && mon_read[d] &&
              (mon_state[d] != KVR_ST_RUN || mon_live[d] == 0 || mon_active[d] == 0)) begin
            off = 1'b1;
            if (quiet_off_polls < REPORT_LIMIT)
              $display("quiet watch: %s, leader frame %0d", mon_line(d), leader_frames);
          end
        if (off) quiet_off_polls++;
      end
    end
  end

  // SLOT SHARING, LOCKED DIES
  // As the testbench's near check, two turn-ons of different phases closer
  // than half the shortest slot share a slot, but a pair is judged only
  // when neither die was in fallback or leaving it by its lock status
  // reads. In fallback the limit is 5% of the period, which at N of 10 or
  // more is wider than half a slot, so such pairs are counted apart.
  bit release_near = 1'b0;
  turn_on_t release_near_ons[$];
  int release_near_errors = 0;
  int release_near_checked = 0;
  int release_near_fallback = 0;
  logic [2*PHASES-1:0] release_near_last = '0;

  always @(die_pwm) begin
    if (release_near)
      for (int g = 0; g < PHASES; g++)
        if (die_pwm[2*g+:2] === KVR_PWM_HIGH && release_near_last[2*g+:2] !== KVR_PWM_HIGH) begin
          turn_on_t item;
          item.die = g / P;
          item.phase = g % P;
          item.at = $realtime;
          release_near_ons.push_back(item);
        end
    release_near_last = die_pwm;
  end

  function automatic bit release_locked(input int d, input real at);
    bit fallback, relock, locked, known;
    die_mode(d, at, fallback, relock, locked, known);
    return known && !fallback && !relock;
  endfunction

  initial begin
    real gap;
    turn_on_t first;
    wait (setup_done);
    gap = PERIOD_COUNTS / PHASES / 2.0 * CLK_NS;
    forever begin
      wait_cycles(FRAME_CYCLES);
      while (release_near_ons.size() > 0 &&
             release_near_ons[0].at < $realtime - 2 * PERIOD_COUNTS * CLK_NS) begin
        first = release_near_ons.pop_front();
        if (under_all_on(first.at, first.at, CLK_NS)) continue;
        release_near_checked++;
        foreach (release_near_ons[j]) begin
          if (release_near_ons[j].at - first.at >= gap) break;
          if ((release_near_ons[j].die == first.die && release_near_ons[j].phase == first.phase) ||
              under_all_on(release_near_ons[j].at, release_near_ons[j].at, CLK_NS))
            continue;
          if (!release_locked(first.die, first.at) ||
              !release_locked(release_near_ons[j].die, release_near_ons[j].at)) begin
            release_near_fallback++;
            continue;
          end
          release_near_errors++;
          if (release_near_errors <= REPORT_LIMIT)
            $display("slot monitor: die %0d phase %0d and die %0d phase %0d turned on %0.2f counts apart at %0.1f us",
                     first.die, first.phase, release_near_ons[j].die, release_near_ons[j].phase,
                     (release_near_ons[j].at - first.at) / CLK_NS, first.at / 1000.0);
        end
      end
    end
  end

  task automatic release_near_finish(input string name);
    release_near = 1'b0;
    report({name, "_close_pairs_with_a_die_in_fallback"}, release_near_fallback);
    check(release_near_checked > 0 && release_near_errors == 0, {name, "_no_shared_slot"}, $sformatf(
          "%0d of %0d turn-ons with another phase of a locked die within half a slot",
          release_near_errors, release_near_checked));
  endtask

  // END STATE
  // Every die in RUN, one leader, distinct indices, one epoch, D and N,
  // and every live phase switching.
  function automatic bit release_whole();
    int leaders, indices;
    leaders = 0;
    indices = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] != KVR_ST_RUN || die_index[d] < 0) return 1'b0;
      if (die_leader[d]) leaders++;
      indices |= 1 << die_index[d];
      if (die_epoch[d] != die_epoch[0] || die_phases[d] != die_phases[0] || die_dies[d] != die_dies[0])
        return 1'b0;
      if (die_active[d] != die_live[d] || die_live[d] == 0) return 1'b0;
    end
    return leaders == 1 && $countones(indices) == DIES;
  endfunction

  task automatic release_wait_whole(input longint timeout, output bit whole);
    longint limit;
    limit = g_die[0].cycle + timeout;
    whole = 1'b0;
    while (!whole && g_die[0].cycle < limit) begin
      wait_cycles(8000);
      poll_all();
      whole = release_whole();
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
  endtask

  // TWINS ON CLOCKS 1 PPM APART
  // Two dies identical in clocks, reset release, current sense timing and
  // ADCs, except that the last die's clock runs +drift_ppm (1 ppm) fast.
  // They must part into unique indices with one leader, one epoch, D, N
  // and a bijective permutation within +part_cycles_10ppm (1,901,776
  // cycles of the first die from reset) times 10 / drift.
  task automatic run_twins_drift();
    int leaders, index0, running;
    real drift, limit;
    bit whole, at_run;
    at_run = $test$plusargs("drift_at_run");
    if (at_run) begin
      drift = 1.0;
      void'($value$plusargs("drift_ppm=%f", drift));
    end else begin
      drift = ppm[DIES-1] - ppm[0];
    end
    if (drift < 0.0) drift = -drift;
    void'($value$plusargs("part_cycles_10ppm=%f", release_part_cycles_10ppm));
    limit = release_part_cycles_10ppm * 10.0 / ((drift > 0.01) ? drift : 0.01);
    poll_all();
    leaders = 0;
    index0  = 0;
    running = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] == KVR_ST_RUN) running++;
      if (die_state[d] == KVR_ST_RUN && die_leader[d]) leaders++;
      if (die_index[d] == 0) index0++;
    end
    report("twins_drift_ppm", drift);
    report("twins_leaders_at_start", leaders);
    report("twins_at_index0_at_start", index0);

    // drift from RUN on one index
    if (at_run) begin
      check(running == DIES && index0 == DIES, "twins_one_index_in_run", $sformatf(
            "%0d of %0d dies in RUN, %0d at index 0, %0d leaders", running, DIES, index0, leaders));
      if (running != DIES || index0 != DIES) return;
      ppm[DIES-1] = drift;
      clock_ns[DIES-1] = CLK_NS / (1.0 + drift * 1.0e-6);
      $display("tb_stack: die %0d clock set %0.1f ppm fast at cycle %0d", DIES - 1, drift, g_die[0].cycle);
      limit += real'(g_die[0].cycle);
    end
    release_budget(longint'(limit) - g_die[0].cycle + 2000000);

    whole = 1'b0;
    while (!whole && g_die[0].cycle < longint'(limit)) begin
      wait_cycles(8000);
      poll_all();
      whole = release_whole();
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
    check(whole, "twins_parted", $sformatf(
          "every die in RUN with distinct indices, one leader and one configuration by cycle %0d",
          longint'(limit)));
    if (!whole) return;
    measure("twins_part_cycles", real'(g_die[0].cycle), limit);
    poll_enable = 1'b1;
    frame_watch = 1'b1;
    check_survivors("twins_one_configuration", PHASES);
    check_agreement(1'b1);
    observe(40, 1'b1);
  endtask

  // LEADER DEAF, THEN BACK
  // The leader's DATA pin opens (reads recessive, pull cut), or with
  // +deaf=pull only its pull is cut, until the other dies have switched
  // into a commit of a new leader, and it is mended +deaf_hold frames
  // later. The per-epoch monitor runs throughout. The
  // deaf leader must be off the rail and have released SYNC within three
  // intervals, and the stack must end whole within +settle_frames.
  task automatic run_leader_deaf();
    int old_leader, old_epoch, first_frame, new_leader, pulls[DIES];
    real open_ns, close_ns, interval_ns;
    bit reached, done, whole;
    void'($value$plusargs("deaf_hold=%d", release_deaf_hold));
    void'($value$plusargs("deaf=%s", release_deaf));
    interval_ns = release_interval_cycles() * CLK_NS;
    release_budget(2 * release_settle_cycles() + 8 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES);
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    wait_cycles(20000);
    poll_all();
    old_leader = leader_die;
    check(old_leader >= 0, "deaf_leader_present", $sformatf("die %0d leads", old_leader));
    if (old_leader < 0) return;
    old_epoch = die_epoch[old_leader];

    // deaf
    epoch_watch = 1'b1;
    release_near = 1'b1;
    stack_transient = 1'b1;
    die_isolated[old_leader] = 1'b1;
    first_frame = data_frames.size();
    open_ns = $realtime;
    if (release_deaf == "pull") data_pull_cut[old_leader] = 1'b1;
    else data_open[old_leader] = 1'b1;
    for (int d = 0; d < DIES; d++) pulls[d] = sync_pulls[d];
    $display("tb_stack: DATA %s of leader die %0d cut at %0.1f us",
             (release_deaf == "pull") ? "pull" : "pin", old_leader, open_ns / 1000.0);
    wait_commit(old_epoch, 16 * release_interval_cycles() + 2 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES,
                done);
    poll_all();
    new_leader = leader_die;
    check(done, "deaf_others_switched", "every other die in RUN on a new epoch");
    check(new_leader >= 0 && new_leader != old_leader, "deaf_new_leader", $sformatf(
          "die %0d leads the others, deaf die %0d", new_leader, old_leader));
    report("deaf_leader_claims", count_frames(first_frame, KVR_FT_LEADER_CLAIM));
    report("deaf_last_turn_on_intervals", (last_turn_on[old_leader] - open_ns) / interval_ns);
    check(last_turn_on[old_leader] - open_ns <= 3.0 * interval_ns + PERIOD_COUNTS * CLK_NS,
          "deaf_leader_off_rail", $sformatf("last turn-on %0.2f intervals after the open",
                                             (last_turn_on[old_leader] - open_ns) / interval_ns));

    // back
    wait_cycles(longint'(release_deaf_hold) * FRAME_CYCLES);
    data_open[old_leader] = 1'b0;
    data_pull_cut[old_leader] = 1'b0;
    close_ns = $realtime;
    for (int d = 0; d < DIES; d++)
      $display("tb_stack: die %0d pulled SYNC %0d times while die %0d was deaf", d,
               sync_pulls[d] - pulls[d], old_leader);
    report("deaf_leader_sync_pulls", sync_pulls[old_leader] - pulls[old_leader]);
    check(sync_pulls[old_leader] - pulls[old_leader] <= int'(3.0 * interval_ns / (PERIOD_COUNTS * CLK_NS)) + 2,
          "deaf_leader_sync_released", $sformatf("%0d SYNC pulls of the deaf leader within %0.1f intervals",
                                                 sync_pulls[old_leader] - pulls[old_leader],
                                                 (close_ns - open_ns) / interval_ns));
    $display("tb_stack: DATA pin of die %0d closed at %0.1f us", old_leader, close_ns / 1000.0);
    release_wait_whole(release_settle_cycles(), whole);
    die_isolated[old_leader] = 1'b0;
    stack_transient = 1'b0;
    check(whole, "deaf_stack_whole", $sformatf(
          "every die in RUN, one leader, distinct indices, one configuration, within %0d frames",
          release_settle_cycles() / FRAME_CYCLES));
    if (whole) begin
      report("deaf_whole_frames_after_close", ($realtime - close_ns) / (PERIOD_COUNTS * CLK_NS));
      check_survivors("deaf_one_configuration", PHASES);
      check_agreement(1'b1);
      observe(40, 1'b1);
    end
    release_near_finish("deaf");
    epoch_finish("deaf");
  endtask

  // JOIN, COMMIT AND TABLE TOGETHER
  // At the reset SHARE interval a follower is reset. Once its drop has
  // switched and the leader's second GRANT to it is on the line, shedding
  // is enabled with thresholds that drop one phase, so that a shed commit
  // runs while the joiner's TABLE stream and join are under way. Every
  // other die must keep switching, no LEADER_CLAIM may appear, and the
  // leader must keep leading.
  task automatic run_join_busy();
    int victim, leader, old_epoch, first_frame, drop_frame, claims, grants;
    int table_in_commit, join_in_commit, commits;
    real commit_end;
    bit reached, done, whole, shed_seen;
    longint limit;
    release_budget(2 * release_settle_cycles() + 8 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES);
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    wait_cycles(20000);
    poll_all();
    leader = leader_die;
    victim = pick_follower();
    check(leader >= 0 && victim >= 0, "busy_victim", $sformatf("leader die %0d, follower die %0d",
                                                                leader, victim));
    if (leader < 0 || victim < 0) return;
    old_epoch = die_epoch[leader];

    // reset and drop
    epoch_watch = 1'b1;
    release_near = 1'b1;
    stack_transient = 1'b1;
    quiet_dies = '0;
    for (int d = 0; d < DIES; d++) if (d != victim) quiet_dies[d] = 1'b1;
    quiet_watch = 1'b1;
    first_frame = data_frames.size();
    die_isolated[victim] = 1'b1;
    reset_die(victim, 1'b0);
    wait_commit(old_epoch, 16 * release_interval_cycles() + 2 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES,
                done);
    check(done, "busy_drop_switched", "every other die in RUN on a new epoch");
    die_isolated[victim] = 1'b0;

    // second GRANT, then one shed commit
    drop_frame = data_frames.size();
    grants = 0;
    limit = g_die[0].cycle + 16 * release_interval_cycles();
    while (grants < 2 && g_die[0].cycle < limit) begin
      wait_cycles(64);
      grants = count_frames(drop_frame, KVR_FT_GRANT);
    end
    check(grants >= 2, "busy_grants", $sformatf("%0d GRANT frames after the drop", grants));
    for (int d = 0; d < DIES; d++)
      if (d != victim && die_rst_n[d] === 1'b1) begin
        write_reg(d, KVR_REG_SHED_DWELL, 16);
        write_reg(d, KVR_REG_SHED, (4095 << KVR_SHED_ADD_LSB) | 4094);
      end
    $display("tb_stack: shedding enabled at %0.1f us, leader frame %0d", $realtime / 1000.0,
             leader_frames);
    shed_seen = 1'b0;
    limit = g_die[0].cycle + 4 * release_interval_cycles() + 64 * FRAME_CYCLES;
    while (!shed_seen && g_die[0].cycle < limit) begin
      wait_cycles(64);
      for (int i = drop_frame; i < data_frames.size(); i++)
        if (data_frames[i].ftype == KVR_FT_ACTIVE && data_frames[i].crc_ok && !data_frames[i].flagged &&
            data_frames[i].payload[KVR_PL_ACTIVE_COUNT_LSB+:6] != 0)
          shed_seen = 1'b1;
    end
    for (int d = 0; d < DIES; d++)
      if (d != victim && die_rst_n[d] === 1'b1)
        write_reg(d, KVR_REG_SHED, (4095 << KVR_SHED_ADD_LSB) | 1);
    check(shed_seen, "busy_shed_commit", "an ACTIVE frame with a count above 0 after the drop");

    // rejoin
    release_wait_whole_shed(release_settle_cycles(), victim, old_epoch, whole);
    stack_transient = 1'b0;
    quiet_watch = 1'b0;
    check(whole, "busy_rejoined", $sformatf(
          "die %0d back in RUN with a live phase switching, every die on one epoch, one leader",
          victim));

    // frames of the commits against TABLE, JOIN and GRANT
    table_in_commit = 0;
    join_in_commit = 0;
    commits = 0;
    commit_end = -1.0;
    for (int i = drop_frame; i < data_frames.size(); i++) begin
      if (!data_frames[i].crc_ok || data_frames[i].flagged) continue;
      if (data_frames[i].ftype == KVR_FT_CONFIG && !data_frames[i].payload[KVR_PL_CONFIG_GO] &&
          data_frame_ns[i] > commit_end) begin
        commits++;
        commit_end = data_frame_ns[i] + KVR_COMMIT_LEAD * PERIOD_COUNTS * CLK_NS;
      end
      if (data_frame_ns[i] <= commit_end) begin
        if (data_frames[i].ftype == KVR_FT_TABLE) table_in_commit++;
        if (data_frames[i].ftype == KVR_FT_JOIN || data_frames[i].ftype == KVR_FT_GRANT ||
            data_frames[i].ftype == KVR_FT_REPORT)
          join_in_commit++;
      end
    end
    report("busy_commits_after_drop", commits);
    report("busy_table_frames_in_a_commit", table_in_commit);
    report("busy_join_frames_in_a_commit", join_in_commit);
    check(table_in_commit > 0, "busy_table_during_commit", $sformatf(
          "%0d TABLE frames between a commit's first CONFIG and its F", table_in_commit));

    claims = count_frames(first_frame, KVR_FT_LEADER_CLAIM);
    poll_all();
    check(claims == 0, "busy_no_leader_claim", $sformatf(
          "%0d LEADER_CLAIM frames while die %0d led", claims, leader));
    check(quiet_polls > 0 && quiet_off_polls == 0, "busy_no_tristate", $sformatf(
          "%0d of %0d frame polls with a member out of RUN or with no phase switching",
          quiet_off_polls, quiet_polls));
    check(die_state[leader] == KVR_ST_RUN && die_leader[leader], "busy_leader_kept", die_line(leader));
    if (whole) begin
      check_agreement(1'b1);
      observe(40, 1'b0);
    end
    release_near_finish("busy");
    epoch_finish("busy");
  endtask

  // As release_wait_whole, allowing a shed count in force: every die in
  // RUN on one epoch and N with a phase switching, one leader, distinct
  // indices, and the victim on an epoch after the drop's.
  task automatic release_wait_whole_shed(input longint timeout, input int victim, input int old_epoch,
                                         output bit whole);
    longint limit;
    int leaders, indices;
    limit = g_die[0].cycle + timeout;
    whole = 1'b0;
    while (!whole && g_die[0].cycle < limit) begin
      wait_cycles(8000);
      poll_all();
      whole = 1'b1;
      leaders = 0;
      indices = 0;
      for (int d = 0; d < DIES; d++) begin
        if (die_state[d] != KVR_ST_RUN || die_index[d] < 0 || die_active[d] == 0 ||
            die_epoch[d] != die_epoch[0] || die_phases[d] != die_phases[0])
          whole = 1'b0;
        if (die_leader[d]) leaders++;
        if (die_index[d] >= 0) indices |= 1 << die_index[d];
      end
      whole = whole && leaders == 1 && $countones(indices) == DIES && die_epoch[victim] != old_epoch;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
  endtask

  // STACK AT THE REGISTER RESET VALUES
  // Only CTRL is written at start-up (see configure). Error ADC offsets of
  // +1 and -1 LSB (+adc_pm1), stage gains within +gain_spread and the
  // inductance spread of the setup. After a load step of +step_amps a
  // phase, +run_frames frames run with the pin monitor on. The mean phase
  // current of every die is taken over the last +share_frames, and no
  // phase may latch OC.
  // First OC latch, from FAULT reads every 16 frames
  bit reset_oc_watch = 1'b0;
  real reset_oc_at = -1.0;
  int reset_oc_die = -1;

  initial begin
    logic [31:0] fault;
    wait (setup_done);
    forever begin
      wait (reset_oc_watch);
      wait_cycles(16 * FRAME_CYCLES);
      for (int d = 0; d < DIES && reset_oc_at < 0.0; d++)
        if (die_rst_n[d] === 1'b1) begin
          read_reg(d, KVR_REG_FAULT, fault);
          if (fault[KVR_FAULT_OC_LSB+:KVR_FAULT_OC_W] != 0) begin
            reset_oc_at  = $realtime;
            reset_oc_die = d;
            $display("tb_stack: die %0d FAULT 0x%08h at %0.1f us, leader frame %0d", d, fault,
                     $realtime / 1000.0, leader_frames);
          end
        end
    end
  end

  task automatic run_reset_values();
    real sum[PHASES], die_mean[DIES], spread, stated, stack_mean, low, high;
    longint samples, limit;
    logic [31:0] share, fault, status;
    int gain, measured_frames, latched;
    bit reached;
    void'($value$plusargs("step_amps=%f", release_step_amps));
    void'($value$plusargs("step_slew=%f", release_step_slew));
    void'($value$plusargs("run_frames=%d", release_run_frames));
    measured_frames = (shed_share_frames < release_run_frames) ? shed_share_frames : release_run_frames;
    release_budget(longint'(release_run_frames + 200) * FRAME_CYCLES + 1000000);
    for (int g = 0; g < PHASES; g++) begin
      shed_stage_gain[g] = 1.0 + shed_gain_spread * (real'($urandom_range(2000)) / 1000.0 - 1.0);
      shed_forced_sense[g] = -1;
      sum[g] = 0.0;
    end
    for (int d = 0; d < DIES; d++)
      $display("tb_stack: die %0d ADC offset %0.2f LSB, stage gains %s", d,
               shed_adc_offset(d) / ADC_LSB, shed_gains_line(d));
    shed_sense_override = shed_gain_spread > 0.0;
    reset_oc_watch = 1'b1;
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    wait_cycles(20000);
    report("reset_oc_before_step", reset_oc_at >= 0.0);

    // step, then the run with the share window at its end
    $display("tb_stack: load step of %0.1f A a phase at %0.2f A/ns, leader frame %0d",
             release_step_amps, release_step_slew, leader_frames);
    u_plant.set_load_current(release_step_amps * PHASES, release_step_slew);
    observe(release_run_frames - measured_frames, 1'b0);
    samples = 0;
    fork
      observe(measured_frames, 1'b0);
      begin
        limit = g_die[0].cycle + longint'(measured_frames) * FRAME_CYCLES;
        while (g_die[0].cycle < limit) begin
          #(7.1);
          for (int g = 0; g < PHASES; g++) sum[g] += u_plant.current[g];
          samples++;
        end
      end
    join

    // share
    spread = 0.0;
    stack_mean = 0.0;
    for (int d = 0; d < DIES; d++) begin
      die_mean[d] = 0.0;
      low = 1.0e9;
      high = -1.0e9;
      for (int p = 0; p < P; p++) begin
        real mean;
        mean = sum[d*P+p] / ((samples > 0) ? samples : 1);
        die_mean[d] += mean / P;
        if (mean < low) low = mean;
        if (mean > high) high = mean;
      end
      stack_mean += die_mean[d] / DIES;
      $display("tb_stack: die %0d mean phase current %0.3f A, phases %0.3f to %0.3f A", d,
               die_mean[d], low, high);
    end
    for (int a = 0; a < DIES; a++)
      for (int b = 0; b < DIES; b++)
        if (die_mean[a] - die_mean[b] > spread) spread = die_mean[a] - die_mean[b];
    // The figure of the current share specification (Current-share
    // accuracy) at the reset GAIN, with I the load a phase after the step.
    read_reg(0, KVR_REG_SHARE, share);
    gain = share[KVR_SHARE_GAIN_LSB+:KVR_SHARE_GAIN_W];
    check(gain == RESET_SHARE_GAIN && samples > 1000, "reset_share_window", $sformatf(
          "SHARE.GAIN %0d, %0d samples over %0d frames", gain, samples, measured_frames));
    stated = (shed_share_limit >= 0.0) ? shed_share_limit : 64.0 / RESET_SHARE_GAIN + 4.0 +
        2.0 * shed_gain_spread * (AMPS_PER_PHASE + release_step_amps) / SHED_AMPS_PER_CODE;
    report("reset_stack_mean_phase_amps", stack_mean);
    measure("reset_share_die_mean_spread_codes", spread / SHED_AMPS_PER_CODE, stated);

    // no OC, every phase still switching
    latched = 0;
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, KVR_REG_FAULT, fault);
      read_reg(d, KVR_REG_STATUS, status);
      if (fault[KVR_FAULT_OC_LSB+:KVR_FAULT_OC_W] != 0) latched++;
      check(fault[KVR_FAULT_OC_LSB+:KVR_FAULT_OC_W] == 0 &&
            status[KVR_STATUS_ACTIVE_LSB+:4] == status[KVR_STATUS_LIVE_LSB+:4], $sformatf(
            "reset_die%0d_no_oc", d), $sformatf("FAULT 0x%08h STATUS 0x%08h", fault, status));
    end
    report("reset_dies_with_oc", latched);
    reset_oc_watch = 1'b0;
  endtask

  // FULL SWITCH WITH ONE DIE DEGRADED
  // As reslot_full_step, with one follower that holds active phases in the
  // shed state either in fallback, its SYNC pin open (+degrade=fallback),
  // or missing the mark, every marked pulse cut to a plain one at its pin
  // (+degrade=mark). Leader frames are checked from the full switch until
  // the degraded die has switched for 16 frames. Every phase of the other
  // dies turns on once a frame within 3 counts of its full-set slot. The
  // degraded die either holds, with no turn-on and its pins tri-stated, or
  // turns on every live phase once a frame in its full-set slot, within 5%
  // of the period in fallback. It may hold only from the switch on and
  // must be back by F of the first commit after the switch, or within
  // +hold_frames of the switch where that is given.
  int release_hold_frames = -1;
  int degrade_missing = 0;
  int degrade_extra = 0;
  int degrade_wrong = 0;
  int degrade_checked = 0;
  int degrade_frames = 0;
  int degrade_skipped = 0;
  int degrade_lost = 0;  // held low by the minimum off time at the switch
  int degrade_released = 0;  // skipped by a load release of the die
  int degrade_held = 0;  // frames the degraded die held
  int degrade_partial = 0;  // frames with some of the degraded die's phases only
  int degrade_driven = 0;  // held frames with a pin of the die not tri-stated
  int degrade_rehold = 0;  // held frames after the die was back
  real degrade_worst = 0.0;
  real degrade_worst_victim = 0.0;
  int degrade_victim = -1;
  real degrade_pin_at[4][$];
  logic [1:0] degrade_pin_value[4][$];
  logic [2*PHASES-1:0] degrade_pins_last = '0;

  always @(die_pwm) begin
    if (reslot_full_record && degrade_victim >= 0)
      for (int p = 0; p < P; p++)
        if (die_pwm[2*(degrade_victim*P+p)+:2] !== degrade_pins_last[2*(degrade_victim*P+p)+:2]) begin
          degrade_pin_at[p].push_back($realtime);
          degrade_pin_value[p].push_back(die_pwm[2*(degrade_victim*P+p)+:2]);
        end
    degrade_pins_last = die_pwm;
  end

  // Whether a pin of the degraded die is other than tri-stated in the span.
  function automatic bit degrade_pins_driven(input real from, input real to);
    for (int p = 0; p < P; p++) begin
      logic [1:0] value;
      value = KVR_PWM_TRI;
      for (int i = degrade_pin_at[p].size() - 1; i >= 0; i--)
        if (degrade_pin_at[p][i] <= from) begin
          value = degrade_pin_value[p][i];
          break;
        end else if (degrade_pin_at[p][i] < to && degrade_pin_value[p][i] !== KVR_PWM_TRI) return 1'b1;
      if (value !== KVR_PWM_TRI) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One leader frame, from half a slot before its start to half a slot
  // before the next. Returns whether the degraded die switched in it.
  task automatic degrade_frame(input real rise, input real next_rise, input int live, input longint frame,
                               input bit switch_frame, input bit back, input real victim_limit,
                               output bit switched, output bit skipped);
    real tick, slot_len, error, limit;
    int seen[PHASES], bin, g, victim_seen, victim_live;
    tick = clock_ns[leader_die >= 0 ? leader_die : 0];
    slot_len = PERIOD_COUNTS / live * tick;
    switched = back;
    skipped = reslot_full_forced(rise - slot_len / 2.0, next_rise - slot_len / 2.0, tick);
    if (skipped) begin
      degrade_skipped++;
      return;
    end
    degrade_frames++;
    foreach (seen[i]) seen[i] = 0;
    foreach (reslot_full_ons[i]) begin
      if (reslot_full_ons[i].at < rise - slot_len / 2.0 || reslot_full_ons[i].at >= next_rise - slot_len / 2.0)
        continue;
      g = reslot_full_ons[i].die * P + reslot_full_ons[i].phase;
      seen[g]++;
      if (reslot_full_slot[g] < 0) continue;
      degrade_checked++;
      limit = (g / P == degrade_victim) ? victim_limit : slot_limit;
      bin = $rtoi((reslot_full_ons[i].at - rise) / slot_len + 0.5 + 1000.0) - 1000;
      error = (reslot_full_ons[i].at - rise) / tick - slot_time(reslot_full_slot[g], PERIOD_FIXED, live);
      if (g / P == degrade_victim && (error < 0 ? -error : error) > degrade_worst_victim)
        degrade_worst_victim = (error < 0 ? -error : error);
      if (g / P != degrade_victim && (error < 0 ? -error : error) > degrade_worst)
        degrade_worst = (error < 0 ? -error : error);
      if ((bin != reslot_full_slot[g] && limit <= slot_limit) || error > limit || error < -limit) begin
        degrade_wrong++;
        if (degrade_wrong <= REPORT_LIMIT)
          $display("degrade monitor: die %0d phase %0d of full-set slot %0d turned on %0.2f counts off, in slot %0d of leader frame %0d",
                   g / P, g % P, reslot_full_slot[g], error, bin, frame);
      end
    end

    // the degraded die, held or switching
    victim_seen = 0;
    victim_live = 0;
    for (int p = 0; p < P; p++)
      if (reslot_full_slot[degrade_victim*P+p] >= 0) begin
        victim_live++;
        if (seen[degrade_victim*P+p] > 0) victim_seen++;
      end
    if (victim_seen == 0) begin
      degrade_held++;
      if (back) degrade_rehold++;
      if (!switch_frame && degrade_pins_driven(rise - slot_len / 2.0, next_rise - slot_len / 2.0)) begin
        degrade_driven++;
        if (degrade_driven <= REPORT_LIMIT)
          $display("degrade monitor: die %0d holds in leader frame %0d with a pin not tri-stated",
                   degrade_victim, frame);
      end
    end else if (victim_seen < victim_live && !(switch_frame || !back)) begin
      degrade_partial++;
      if (degrade_partial <= REPORT_LIMIT)
        $display("degrade monitor: %0d of %0d live phases of die %0d turned on in leader frame %0d",
                 victim_seen, victim_live, degrade_victim, frame);
    end
    switched = back || victim_seen > 0;

    // every phase once a frame, the held die and the switch frame aside
    for (g = 0; g < PHASES; g++) begin
      if (reslot_full_slot[g] < 0 || seen[g] == 1) continue;
      if (g / P == degrade_victim && (victim_seen == 0 || !back)) continue;
      if (seen[g] == 0 && switch_frame && reslot_full_off_hold(g, rise, tick)) begin
        degrade_lost++;
        continue;
      end
      if (seen[g] == 0 && reslot_full_skipping(
              g / P, rise + slot_time(reslot_full_slot[g], PERIOD_FIXED, live) * tick, tick
          )) begin
        degrade_released++;
        continue;
      end
      if (seen[g] == 0) degrade_missing++;
      else degrade_extra++;
      if (degrade_missing + degrade_extra <= 2 * REPORT_LIMIT)
        $display("degrade monitor: die %0d phase %0d of full-set slot %0d turned on %0d times in leader frame %0d",
                 g / P, g % P, reslot_full_slot[g], seen[g], frame);
    end
  endtask

  task automatic run_full_degraded();
    int live, victim, first_die, late;
    bit found, entered, back, switched, skipped;
    longint limit, switch_frame, bound_frame, back_frame, k;
    real first_ns, tick, worst, switch_at, victim_limit;
    logic [31:0] status, fault;
    void'($value$plusargs("degrade=%s", release_degrade));
    void'($value$plusargs("full_count=%d", reslot_full_count));
    void'($value$plusargs("full_amps=%f", reslot_full_amps));
    void'($value$plusargs("full_slew=%f", reslot_full_slew));
    void'($value$plusargs("full_settle=%d", reslot_full_settle));
    void'($value$plusargs("hold_frames=%d", release_hold_frames));
    release_near = 1'b1;
    shed_start(1'b0);
    if (reslot_full_settle > 0) begin
      observe(reslot_full_settle, 1'b1);
      pins_on(1'b0);
    end

    // shed down to the count and hold it
    shed_program(1'b1);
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
    check(found, "degrade_shed_commit", $sformatf("an ACTIVE frame with count %0d", reslot_full_count));
    shed_wait_count(reslot_full_count, 1'b1, "degrade_shed_down");
    if (!found || shed_active_eff > reslot_full_count) begin
      shed_finish();
      return;
    end
    shed_wait_frames(8);

    // one follower with active phases, one shed if there is such a die
    victim = -1;
    for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN && !die_leader[d] && die_active[d] != 0 &&
          (victim < 0 || (die_active[victim] == die_live[victim] && die_active[d] != die_live[d])))
        victim = d;
    check(victim >= 0, "degrade_die", $sformatf("follower die %0d with active phases", victim));
    if (victim < 0) begin
      shed_finish();
      return;
    end
    victim_limit = slot_limit;
    if (release_degrade == "fallback") begin
      sync_pin_open[victim] = 1'b1;
      victim_limit = FALLBACK_LIMIT;
      entered = 1'b0;
      limit = g_die[0].cycle + 64 * FRAME_CYCLES;
      while (!entered && g_die[0].cycle < limit) begin
        wait_cycles(FRAME_CYCLES);
        read_reg(victim, KVR_REG_STATUS, status);
        entered = status[KVR_STATUS_FALLBACK];
      end
      check(entered, "degrade_fallback_entered", $sformatf("die %0d STATUS 0x%08h", victim, status));
    end else begin
      sync_mark_lost[victim] = 1'b1;
    end
    shed_hold_allowed[victim] = 1'b1;
    degrade_victim = victim;
    $display("tb_stack: die %0d degraded (%s), active %b of live %b, leader frame %0d", victim,
             release_degrade, die_active[victim], die_live[victim], leader_frames);
    shed_wait_frames(16);
    reslot_full_model(live);
    check(live == shed_live_total, "degrade_model_live", $sformatf(
          "%0d live phases in the model, %0d in the stack", live, shed_live_total));

    // load step
    for (int d = 0; d < DIES; d++) detect_ns[d] = -1.0;
    for (int g = 0; g < PHASES; g++) first_high_ns[g] = -1.0;
    step_first_ns = -1.0;
    step_armed = 1'b1;
    shed_worst_error = -256;
    shed_uv_watch = 1'b1;
    reslot_full_ons.delete();
    foreach (reslot_full_offs[g]) reslot_full_offs[g].delete();
    reslot_full_rises.delete();
    reslot_full_rise_frames.delete();
    for (int p = 0; p < P; p++) begin
      degrade_pin_at[p].delete();
      degrade_pin_value[p].delete();
      degrade_pin_at[p].push_back($realtime);
      degrade_pin_value[p].push_back(die_pwm[2*(victim*P+p)+:2]);
    end
    reslot_full_record = 1'b1;
    $display("tb_stack: load step to %0.1f A a phase at %0.2f A/ns, count %0d, leader frame %0d",
             reslot_full_amps, reslot_full_slew, shed_active_eff, leader_frames);
    u_plant.set_load_current(reslot_full_amps * PHASES - shed_load_amps, reslot_full_slew);
    repeat (4000) begin
      @(posedge g_die[0].clk);
      if (step_first_ns >= 0.0) break;
    end
    check(step_first_ns >= 0.0, "degrade_step_detected", "a die saw two samples beyond the step window");
    if (step_first_ns < 0.0) begin
      step_armed = 1'b0;
      shed_uv_watch = 1'b0;
      reslot_full_record = 1'b0;
      shed_finish();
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
          if (delay > STEP_LIMIT) late++;
        end
    measure("degrade_step_to_high_side_cycles", worst, STEP_LIMIT);

    // the full switch, as the stack's other dies see it
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (alert_low && g_die[0].cycle < limit) wait_cycles(16);
    check(!alert_low, "degrade_alert_released", "ALERT high again within 200 frames");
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
    check(switch_frame >= 0 && switch_at > 0.0, "degrade_switch_seen", $sformatf(
          "full set in force from leader frame %0d", switch_frame));
    if (switch_frame < 0 || switch_at <= 0.0) begin
      reslot_full_record = 1'b0;
      shed_uv_watch = 1'b0;
      shed_finish();
      return;
    end

    // Frames one by one until the die has been back for 16 frames, and 32
    // frames outside an all-on are checked, or the bound has passed by 16. The die takes
    // the full set at D + 6 of the wait for the mark, and its D is no later
    // than the leader's full switch.
    bound_frame = switch_frame + ((release_hold_frames >= 0) ? release_hold_frames : 6);
    back = 1'b0;
    back_frame = -1;
    k = switch_frame;
    limit = g_die[0].cycle + longint'(4 * KVR_COMMIT_LEAD) * FRAME_CYCLES;
    release_budget(longint'(5 * KVR_COMMIT_LEAD) * FRAME_CYCLES);
    while (g_die[0].cycle < limit && leader_die >= 0 &&
           !(back && k >= back_frame + 16 && degrade_frames >= 32) &&
           !(bound_frame >= 0 && k >= bound_frame + 16 && degrade_frames >= 32)) begin
      while (reslot_full_rise_of(k + 1) < 0.0 && g_die[0].cycle < limit) wait_cycles(FRAME_CYCLES / 4);
      if (reslot_full_rise_of(k + 1) < 0.0) break;
      wait_cycles(FRAME_CYCLES / 8);
      degrade_frame(reslot_full_rise_of(k), reslot_full_rise_of(k + 1), live, k, k == switch_frame, back,
                    victim_limit, switched, skipped);
      if (!back && switched) begin
        back = 1'b1;
        back_frame = k;
        $display("degrade: die %0d switching again from leader frame %0d, %0d frames after the switch", victim,
                 k, k - switch_frame);
      end
      while (reslot_full_ons.size() > 0 && reslot_full_ons[0].at < reslot_full_rise_of(k) - 2 * PERIOD_COUNTS * tick)
        void'(reslot_full_ons.pop_front());
      k++;
    end
    reslot_full_record = 1'b0;
    shed_uv_watch = 1'b0;

    report("degrade_switch_leader_frame", switch_frame);
    report("degrade_hold_frames", back ? back_frame - switch_frame : -1);
    report("degrade_turn_ons_checked", degrade_checked);
    report("degrade_frames_in_an_all_on", degrade_skipped);
    report("degrade_turn_ons_held_at_the_switch", degrade_lost);
    report("degrade_turn_ons_skipped_by_release", degrade_released);
    report("degrade_slot_error_worst_counts", degrade_worst);
    report("degrade_slot_error_worst_degraded_die_counts", degrade_worst_victim);
    check(back && bound_frame >= 0 && back_frame <= bound_frame, "degrade_hold_ends", $sformatf(
          "die %0d back at leader frame %0d, switch %0d, bound %0d", victim, back_frame, switch_frame,
          bound_frame));
    if (release_degrade == "fallback")
      check(back_frame != switch_frame, "degrade_held_at_switch", $sformatf(
            "die %0d in fallback held %0d frames from the switch", victim, degrade_held));
    check(degrade_frames >= 32 && degrade_missing == 0 && degrade_extra == 0, "degrade_every_phase_a_frame",
          $sformatf("%0d frames checked, %0d in an all-on, %0d turn-ons missing, %0d extra",
                    degrade_frames, degrade_skipped, degrade_missing, degrade_extra));
    check(degrade_wrong == 0, "degrade_full_set_slots", $sformatf(
          "%0d turn-ons beyond their limit from their full-set slot", degrade_wrong));
    check(degrade_driven == 0 && degrade_partial == 0 && degrade_rehold == 0, "degrade_hold_whole_die",
          $sformatf("%0d held frames with a pin driven, %0d frames with part of the die, %0d holds after the return",
                    degrade_driven, degrade_partial, degrade_rehold));
    measure("degrade_worst_error_lsb", shed_worst_error, SHED_UV_LIMIT - 1);
    for (int d = 0; d < DIES; d++)
      if (die_rst_n[d] === 1'b1) begin
        read_reg(d, KVR_REG_FAULT, fault);
        check(fault == 0, $sformatf("degrade_die%0d_no_fault", d), $sformatf("FAULT 0x%08h", fault));
      end
    sync_pin_open[victim] = 1'b0;
    sync_mark_lost[victim] = 1'b0;
    shed_hold_allowed[victim] = 1'b0;
    degrade_victim = -1;
    release_near_finish("degrade");
    shed_finish();
  endtask

  // LEADER RESET IN AN ALL-ON
  // Shed to +full_count as in full_degraded, then a load step, and the
  // leader is reset once ALERT is low and released 100 cycles later.
  // From the step until the stack is whole again, with the reset die back
  // in RUN, no span longer than +rail_gap_periods (1.05, the fallback
  // limit added to one period) may pass without a turn-on of some phase.
  // A span that overlaps an all-on is left out, since its phases are held on.
  real release_rail_gap_periods = 1.05;
  bit rail_any_watch = 1'b0;
  real rail_any_last = -1.0;
  real rail_any_worst = 0.0;
  real rail_any_worst_at = -1.0;
  logic [2*PHASES-1:0] rail_any_pins_last = '0;

  always @(die_pwm) begin
    if (rail_any_watch)
      for (int g = 0; g < PHASES; g++)
        if (die_pwm[2*g+:2] === KVR_PWM_HIGH && rail_any_pins_last[2*g+:2] !== KVR_PWM_HIGH) begin
          if (rail_any_last >= 0.0 && $realtime - rail_any_last > rail_any_worst &&
              !under_all_on(rail_any_last, $realtime, CLK_NS)) begin
            rail_any_worst = $realtime - rail_any_last;
            rail_any_worst_at = rail_any_last;
          end
          rail_any_last = $realtime;
        end
    rail_any_pins_last = die_pwm;
  end

  task automatic run_full_leader_reset();
    int leader, old_epoch;
    bit found, whole;
    longint limit;
    real gap;
    void'($value$plusargs("full_count=%d", reslot_full_count));
    void'($value$plusargs("full_amps=%f", reslot_full_amps));
    void'($value$plusargs("full_slew=%f", reslot_full_slew));
    void'($value$plusargs("rail_gap_periods=%f", release_rail_gap_periods));
    shed_start(1'b0);

    // shed down to the count and hold it
    shed_program(1'b1);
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
    check(found, "lead_reset_shed_commit", $sformatf("an ACTIVE frame with count %0d", reslot_full_count));
    shed_wait_count(reslot_full_count, 1'b1, "lead_reset_shed_down");
    if (!found || shed_active_eff > reslot_full_count) begin
      shed_finish();
      return;
    end
    shed_wait_frames(8);
    leader = leader_die;
    check(leader >= 0, "lead_reset_leader", $sformatf("die %0d leads", leader));
    if (leader < 0) begin
      shed_finish();
      return;
    end
    old_epoch = die_epoch[leader];

    // step, then the leader reset inside the all-on
    for (int d = 0; d < DIES; d++) detect_ns[d] = -1.0;
    step_first_ns = -1.0;
    step_armed = 1'b1;
    rail_any_last = -1.0;
    rail_any_worst = 0.0;
    rail_any_watch = 1'b1;
    release_near = 1'b1;
    stack_transient = 1'b1;
    $display("tb_stack: load step to %0.1f A a phase at %0.2f A/ns, count %0d, leader frame %0d",
             reslot_full_amps, reslot_full_slew, shed_active_eff, leader_frames);
    u_plant.set_load_current(reslot_full_amps * PHASES - shed_load_amps, reslot_full_slew);
    repeat (4000) begin
      @(posedge g_die[0].clk);
      if (step_first_ns >= 0.0) break;
    end
    check(step_first_ns >= 0.0, "lead_reset_step_detected", "a die saw two samples beyond the step window");
    step_armed = 1'b0;
    repeat (200) begin
      if (alert_low) break;
      @(posedge g_die[0].clk);
    end
    check(alert_low, "lead_reset_in_all_on", "ALERT low when the leader is reset");
    reset_die(leader, 1'b0);

    // the stack whole again
    release_budget(2 * release_settle_cycles() + 4 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES);
    release_wait_whole_shed(release_settle_cycles() + longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES, leader,
                            old_epoch, whole);
    rail_any_watch = 1'b0;
    stack_transient = 1'b0;
    check(whole, "lead_reset_rejoined", $sformatf(
          "die %0d back in RUN with a live phase switching, every die on one epoch, one leader", leader));
    gap = rail_any_worst / (PERIOD_COUNTS * CLK_NS);
    $display("tb_stack: longest span without a turn-on %0.3f periods from %0.3f us", gap,
             rail_any_worst_at / 1000.0);
    measure("lead_reset_rail_gap_periods", gap, release_rail_gap_periods);
    release_near_finish("lead_reset");
    shed_finish();
  endtask

  // DISPATCH
  task automatic run_release_scenario(output bit handled);
    void'($value$plusargs("settle_frames=%d", release_settle_frames));
    handled = 1'b1;
    case (scenario)
      "twins_drift": run_twins_drift();
      "leader_deaf": run_leader_deaf();
      "join_busy": run_join_busy();
      "reset_values": run_reset_values();
      "full_degraded": run_full_degraded();
      "full_leader_reset": run_full_leader_reset();
      default: handled = 1'b0;
    endcase
  endtask
