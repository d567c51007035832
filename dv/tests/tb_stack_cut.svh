  // CUT RECEIVERS
  // The DATA input of one die, or of every die, reads high while every pull
  // still reaches the line. A die that cannot hear sends only probes after
  // the frame it sent into the cut, so the others drop it or elect without
  // it, and a cut of every input ends with a read-back at each die.
  localparam int CUT_FRAME_BITS = 51;  // a frame and its idle gap
  localparam int CUT_WAIT_BITS = 16384;  // longest probe wait
  localparam int CUT_SHED_DWELL = 16;  // frames
  localparam int CUT_SHED_DROP = 4094;  // sheds down to the minimum
  localparam int CUT_SHED_ADD = 4095;
  localparam int CUT_POLL_CYCLES = 2000;

  function automatic longint cut_interval_cycles();
    return 256 * longint'(share_interval);
  endfunction

  function automatic real cut_interval_ns();
    return cut_interval_cycles() * CLK_NS;
  endfunction

  function automatic real cut_frames_ns(input int frames);
    return real'(frames) * CUT_FRAME_BITS * bit_cycles * CLK_NS;
  endfunction

  // FRAMES EACH DIE SENDS
  // A decoder on each die's own pull gives the frames the die sends, whether
  // the line delivers them or not. A die whose input reads high never loses
  // arbitration, so its frames are sent whole.
  bit cut_watch = 1'b0;
  frame_t cut_sent[DIES][$];
  real cut_sent_ns[DIES][$];  // end of the end bit

  for (genvar cd = 0; cd < DIES; cd++) begin : g_cut_sent
    wire sent_line = !die_data_pull[cd];

    kvr_frame_decoder #(
        .RING(1'b0),
        .NAME("sent")
    ) u_sent (
        .clk(g_die[cd].clk),
        .enable(cut_watch),
        .line(sent_line),
        .bit_cycles(8'(bit_cycles))
    );

    initial
      forever begin
        @(u_sent.frame_done);
        cut_sent[cd].push_back(u_sent.last);
        cut_sent_ns[cd].push_back($realtime);
      end
  end

  // Sent frames that start after a time: the first is the frame sent into
  // the cut, and every later one must be a probe. Each starts a probe wait
  // after the last bit of the one before, so the starts lie that wait and a
  // frame without its error window and end bit apart.
  task automatic cut_sent_check(input string name, input int d, input real from_ns,
                                input real wait_cycles);
    real start_ns, last_ns, period, widest, narrowest, expected;
    int frames, others, probes;
    frames = 0;
    others = 0;
    probes = 0;
    last_ns = -1.0;
    widest = 0.0;
    narrowest = 1.0e12;
    foreach (cut_sent[d][i]) begin
      start_ns = cut_sent_ns[d][i] - TOTAL_BITS * bit_cycles * CLK_NS;
      if (start_ns < from_ns) continue;
      frames++;
      if (frames > 1 && !is_probe(cut_sent[d][i])) others++;
      if (frames > 1 && is_probe(cut_sent[d][i])) probes++;
      if (last_ns >= 0.0) begin
        period = (start_ns - last_ns) / CLK_NS;
        if (period > widest) widest = period;
        if (period < narrowest) narrowest = period;
      end
      last_ns = start_ns;
    end
    report({name, "_probes_sent"}, probes);
    check(frames > 0 && others == 0, {name, "_only_probes_after_cut"}, $sformatf(
          "die %0d sent %0d frames after the input stuck, %0d of them after the first were not probes",
          d,
          frames,
          others
          ));
    if (probes == 0) return;
    expected = wait_cycles + KVR_FRAME_BITS * bit_cycles;
    report({name, "_probe_period_shortest_cycles"}, narrowest);
    measure({name, "_probe_period_longest_cycles"}, widest, expected + bit_cycles);
    check(narrowest >= expected - bit_cycles, {name, "_probe_period_kept"}, $sformatf(
          "shortest start to start %0.0f cycles, expected %0.0f", narrowest, expected));
  endtask

  // Probe wait of a die that hears nothing: a quarter interval, within 256
  // and 16,384 bit times
  function automatic real cut_probe_wait_cycles();
    real wait_cycles;
    wait_cycles = 64.0 * share_interval;
    if (wait_cycles > real'(CUT_WAIT_BITS) * bit_cycles)
      wait_cycles = real'(CUT_WAIT_BITS) * bit_cycles;
    if (wait_cycles < 256.0 * bit_cycles) wait_cycles = 256.0 * bit_cycles;
    return wait_cycles;
  endfunction

  task automatic cut_budget(input longint cycles);
    if (!$test$plusargs("watchdog=")) watchdog_cycles = g_die[0].cycle + cycles;
  endtask

  function automatic int cut_die_at(input int index);
    for (int d = 0; d < DIES; d++)
    if (die_state[d] == KVR_ST_RUN && die_index[d] == index) return d;
    return -1;
  endfunction

  // Delivered frame of a type that carries its sender's index
  function automatic bit cut_sent_by(input frame_t frame, input int index);
    if (!frame.crc_ok || frame.flagged || int'(frame.id[7:5]) != index) return 1'b0;
    return frame.ftype == KVR_FT_SHARE || frame.ftype == KVR_FT_ACK ||
        frame.ftype == KVR_FT_LEADER_CLAIM || frame.ftype == KVR_FT_ACTIVE ||
        frame.ftype == KVR_FT_CONFIG;
  endfunction

  // Frames of an index delivered from a log position on, and the end of the
  // last one up to a time
  function automatic int cut_frames_heard(input int index, input int from, input real until_ns,
                                          output real last_ns);
    int count;
    count   = 0;
    last_ns = -1.0;
    foreach (data_frames[i])
    if (cut_sent_by(data_frames[i], index)) begin
      if (i >= from) count++;
      if (data_frame_ns[i] <= until_ns) last_ns = data_frame_ns[i];
    end
    return count;
  endfunction

  task automatic cut_after_share(input int index, output bit seen);
    int first;
    longint limit;
    first = data_frames.size();
    seen  = 1'b0;
    limit = g_die[0].cycle + 3 * cut_interval_cycles();
    while (!seen && g_die[0].cycle < limit) begin
      @(posedge g_die[0].clk);
      for (int i = first; i < data_frames.size(); i++)
      if (data_frames[i].ftype == KVR_FT_SHARE && cut_sent_by(data_frames[i], index)) seen = 1'b1;
      first = data_frames.size();
    end
  endtask

  // Every die in RUN that is not cut off has left the epoch given, seen
  // by a poll once a frame
  task automatic cut_wait_switch(input int old_epoch, input longint timeout, output real at_ns);
    longint limit;
    int running;
    bit done;
    limit = g_die[0].cycle + timeout;
    at_ns = -1.0;
    while (at_ns < 0.0 && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      poll_all();
      running = 0;
      done = 1'b1;
      for (int d = 0; d < DIES; d++)
      if (!die_isolated[d] && die_state[d] == KVR_ST_RUN) begin
        running++;
        if (die_epoch[d] == old_epoch) done = 1'b0;
      end
      if (done && running > 0) at_ns = $realtime;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
  endtask

  task automatic cut_load();
    bit reached;
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    wait_cycles(20000);
    poll_all();
  endtask

  // STUCK INPUT, right after the die's own SHARE is delivered
  task automatic cut_stick(input string name, input int victim, output real fault_ns,
                           output int first);
    bit seen;
    cut_after_share(die_index[victim], seen);
    check(seen, {name, "_after_heartbeat"}, $sformatf(
          "SHARE of index %0d delivered", die_index[victim]));
    cut_watch = 1'b1;
    stack_transient = 1'b1;
    near_check = 1'b1;
    die_isolated[victim] = 1'b1;
    first = data_frames.size();
    fault_ns = $realtime;
    data_deaf[victim] = 1'b1;
    $display("tb_stack: DATA input of die %0d (index %0d) stuck high at %0.1f us, pull kept",
             victim, die_index[victim], fault_ns / 1000.0);
  endtask

  // The die that cannot hear sends the frame it holds into the cut and
  // nothing after it but probes, so the others miss its heartbeats from
  // there. The drop switch must come within the given intervals of the last
  // frame of its index delivered, a commit lead and the bus wait.
  task automatic cut_drop(input string name, input int index, input int old_epoch, input int first,
                          input real fault_ns, input real intervals, output bit done);
    real switch_ns, last_ns, limit;
    int heard;
    cut_wait_switch(old_epoch,
                    longint'((intervals + 2.0) * cut_interval_cycles()) +
                    longint'(KVR_COMMIT_LEAD + 24) * FRAME_CYCLES,
                    switch_ns);
    done = switch_ns >= 0.0;
    check(done, {name, "_drop_switched"}, "every other die in RUN on a new epoch");
    heard = cut_frames_heard(index, first, done ? switch_ns : $realtime, last_ns);
    report({name, "_frames_heard_after_cut"}, heard);
    report({name, "_probes_seen"}, probe_ns.size());
    if (!done) return;
    if (last_ns < 0.0) last_ns = fault_ns;
    limit = intervals + (KVR_COMMIT_LEAD + 8 + 8) * PERIOD_COUNTS * CLK_NS / cut_interval_ns();
    measure({name, "_drop_after_last_frame_intervals"}, (switch_ns - last_ns) / cut_interval_ns(),
            limit);
  endtask

  // SHED COMMIT
  // Shedding thresholds that drop a phase at every dwell make the leader
  // commit once more. Every die in RUN that is not cut off must switch to
  // one epoch with one phase shed.
  task automatic cut_shed(input string name);
    logic [31:0] stack;
    int old_epoch, live, count, counts;
    real switch_ns, start_ns;
    bit same;
    poll_all();
    old_epoch = die_epoch[pick_running()];
    live = 0;
    for (int d = 0; d < DIES; d++)
      if (!die_isolated[d] && die_state[d] == KVR_ST_RUN) live += $countones(die_live[d]);
    for (int d = 0; d < DIES; d++)
      if (die_rst_n[d] === 1'b1) begin
        write_reg(d, KVR_REG_SHED, (CUT_SHED_ADD << 16) | CUT_SHED_DROP);
        write_reg(d, KVR_REG_SHED_DWELL, CUT_SHED_DWELL);
      end
    start_ns = $realtime;
    cut_wait_switch(
        old_epoch,
        2 * cut_interval_cycles() + longint'(CUT_SHED_DWELL + KVR_COMMIT_LEAD + 24) * FRAME_CYCLES,
        switch_ns);
    check(switch_ns >= 0.0, {name, "_shed_switched"},
          "every die in RUN on the epoch of a shed commit");
    if (switch_ns < 0.0) return;
    report({name, "_shed_frames"}, (switch_ns - start_ns) / (PERIOD_COUNTS * CLK_NS));
    same   = 1'b1;
    count  = -1;
    counts = 0;
    for (int d = 0; d < DIES; d++)
      if (!die_isolated[d] && die_state[d] == KVR_ST_RUN) begin
        read_reg(d, KVR_REG_STACK, stack);
        counts++;
        if (count < 0) count = int'(stack[KVR_STACK_ACTIVE_COUNT_LSB+:KVR_STACK_ACTIVE_COUNT_W]);
        else if (count != int'(stack[KVR_STACK_ACTIVE_COUNT_LSB+:KVR_STACK_ACTIVE_COUNT_W]))
          same = 1'b0;
      end
    check(same && count == live - 1, {name, "_shed_count"}, $sformatf(
          "%0d dies in RUN with active count %0d, one count %0d, expected %0d",
          counts,
          count,
          same,
          live - 1
          ));
  endtask

  // FOLLOWER OR LEADER CUT
  // A follower (+scenario=cut_follower) or the leader (cut_leader) loses its
  // DATA input. The leader drops a follower once its count reaches 4, at
  // most four intervals after the last frame of its index delivered, and
  // the followers replace a leader after four intervals and a claim window
  // of two. The rest switch on without it, and a shed commit afterwards
  // must complete too.
  task automatic run_cut_one(input bit on_leader);
    string name;
    int victim, index, old_epoch, old_n, first;
    real fault_ns;
    bit  done;
    name = on_leader ? "cut_leader" : "cut_follower";
    cut_budget(
        longint'(12) * cut_interval_cycles() + 3 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES +
               400000);
    cut_load();
    victim = on_leader ? leader_die : pick_follower();
    check(victim >= 0, {name, "_victim"}, $sformatf("die %0d", victim));
    if (victim < 0) return;
    index = die_index[victim];
    old_epoch = die_epoch[victim];
    old_n = die_phases[victim];
    if (!on_leader) rail_start(all_dies() & ~die_mask(victim));
    cut_stick(name, victim, fault_ns, first);

    cut_drop(name, index, old_epoch, first, fault_ns, on_leader ? 6.0 : 4.0, done);
    if (!on_leader) rail_stop(name);
    if (done) cut_after_drop(name, on_leader, victim, old_n, first);
    cut_sent_check(name, victim, fault_ns, cut_probe_wait_cycles());
  endtask

  task automatic cut_after_drop(input string name, input bit on_leader, input int victim,
                                input int old_n, input int first);
    int new_leader;
    poll_all();
    new_leader = leader_die;
    if (on_leader)
      check(new_leader >= 0 && new_leader != victim, {name, "_new_leader"}, $sformatf(
            "die %0d leads, cut die %0d", new_leader, victim));
    report({name, "_leader_claims"}, count_frames(first, KVR_FT_LEADER_CLAIM));
    stack_transient = 1'b0;
    check_survivors({name, "_survivors"}, old_n - P);
    check_agreement(1'b1);
    observe(20, 1'b1);

    cut_shed(name);
    check_agreement(1'b1);
  endtask

  // CUT OF EVERY INPUT
  // Every die's DATA input reads high for half an interval centred on the
  // heartbeats, which every die sends into the cut. Once the line returns,
  // a probe's start fall ends every die's wait within a probe wait and the
  // probe itself, and the held frames follow in index order. Two frame
  // periods more cover the leader's timed point. Every die must read back
  // before its deaf limit, so no die leaves the rail.
  task automatic run_cut_common();
    real burst_ns, last_share_ns, start_ns, cut_ns, back_ns, limit, first_back[DIES], first_start;
    int read, found;
    bit pulled[DIES];
    longint limit_cycles;
    cut_budget(longint'(16) * cut_interval_cycles() + 900000);
    cut_load();

    // first SHARE of a burst
    read = data_frames.size();
    burst_ns = -1.0;
    last_share_ns = -1.0;
    limit_cycles = g_die[0].cycle + 3 * cut_interval_cycles();
    while (burst_ns < 0.0 && g_die[0].cycle < limit_cycles) begin
      wait_cycles(16);
      for (; read < data_frames.size(); read++)
      if (data_frames[read].ftype == KVR_FT_SHARE && data_frames[read].crc_ok &&
            !data_frames[read].flagged) begin
        start_ns = data_frame_ns[read] - (TOTAL_BITS - 1) * bit_cycles * CLK_NS;
        if (burst_ns < 0.0 && last_share_ns >= 0.0 &&
              start_ns - last_share_ns > cut_interval_ns() / 2.0)
          burst_ns = start_ns;
        last_share_ns = start_ns;
      end
    end
    check(burst_ns >= 0.0, "cut_common_burst", "SHARE frames once an interval");
    if (burst_ns < 0.0) return;

    // cut
    cut_ns  = burst_ns + 0.75 * cut_interval_ns();
    back_ns = burst_ns + 1.25 * cut_interval_ns();
    if (cut_ns > $realtime) #(cut_ns - $realtime);
    rail_start(all_dies());
    read = data_frames.size();
    for (int d = 0; d < DIES; d++) begin
      pulled[d] = 1'b0;
      data_deaf[d] = 1'b1;
    end
    $display("tb_stack: every DATA input stuck high at %0.1f us until %0.1f us", cut_ns / 1000.0,
             back_ns / 1000.0);
    while ($realtime < back_ns) begin
      @(posedge g_die[0].clk);
      for (int d = 0; d < DIES; d++) if (die_data_pull[d] === 1'b1) pulled[d] = 1'b1;
    end
    for (int d = 0; d < DIES; d++) data_deaf[d] = 1'b0;
    for (int d = 0; d < DIES; d++)
      check(pulled[d], $sformatf("cut_common_die%0d_sent_into_cut", d), "DATA pulled in the cut");
    report("cut_common_frames_in_cut", data_frames.size() - read);

    // read-backs after the return
    foreach (first_back[d]) first_back[d] = -1.0;
    found = 0;
    read = data_frames.size();
    limit_cycles = g_die[0].cycle + 3 * cut_interval_cycles();
    while (found < DIES && g_die[0].cycle < limit_cycles) begin
      wait_cycles(64);
      for (; read < data_frames.size(); read++) begin
        if (data_frame_ns[read] - (TOTAL_BITS - 1) * bit_cycles * CLK_NS < back_ns) continue;
        for (int d = 0; d < DIES; d++)
        if (first_back[d] < 0.0 && die_index[d] >= 0 && cut_sent_by(
                data_frames[read], die_index[d]
            )) begin
          first_back[d] = data_frame_ns[read];
          found++;
        end
      end
    end
    report("cut_common_probes_seen", probe_ns.size());

    // A probe on the line at the return starts the next wait, so the first
    // start comes within a frame and a wait.
    first_start = -1.0;
    foreach (probe_ns[i]) begin
      start_ns = probe_ns[i] - TOTAL_BITS * bit_cycles * CLK_NS;
      if (start_ns >= back_ns && (first_start < 0.0 || start_ns < first_start))
        first_start = start_ns;
    end
    foreach (data_frame_ns[i]) begin
      start_ns = data_frame_ns[i] - TOTAL_BITS * bit_cycles * CLK_NS;
      if (start_ns >= back_ns && (first_start < 0.0 || start_ns < first_start))
        first_start = start_ns;
    end
    measure("cut_common_first_start_after_return_cycles",
            (first_start < 0.0) ? 3.0 * cut_interval_cycles() : (first_start - back_ns) / CLK_NS,
            cut_probe_wait_cycles() + (KVR_FRAME_BITS + 1) * bit_cycles);
    limit = (cut_probe_wait_cycles() + TOTAL_BITS * bit_cycles) / cut_interval_cycles() +
        cut_frames_ns(DIES + 2) / cut_interval_ns();
    for (int d = 0; d < DIES; d++)
      measure($sformatf("cut_common_die%0d_read_back_intervals", d),
              (first_back[d] < 0.0) ? 3.0 : (first_back[d] - back_ns) / cut_interval_ns(), limit);

    // no die deaf, up to two intervals after the last read-back
    wait_cycles(2 * cut_interval_cycles());
    rail_stop("cut_common");
    poll_all();
    check_survivors("cut_common_one_configuration", PHASES);
    check_agreement(1'b1);
    observe(20, 1'b1);
  endtask

  // REJOIN AT THE INDEX OF A CUT DIE
  // The die at index 1 loses its DATA input and is dropped. The die at
  // index 2 is then reset, is dropped, and joins at the lowest index that is
  // not a member, index 1. While the cut lasts the die at index 1 sends only
  // probes, so the own-index rule never sends the joined die out of RUN.
  // It is watched for a longest probe wait and two intervals more.
  task automatic run_cut_rejoin();
    int victim, rejoiner, old_epoch, old_n, first;
    real fault_ns;
    cut_budget(
        longint'(24) * cut_interval_cycles() + 5 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES +
               longint'(CUT_WAIT_BITS) * bit_cycles + 400000);
    cut_load();
    victim   = cut_die_at(1);
    rejoiner = cut_die_at(2);
    check(victim >= 0 && rejoiner >= 0, "cut_rejoin_dies", $sformatf(
          "die %0d at index 1, die %0d at index 2", victim, rejoiner));
    if (victim < 0 || rejoiner < 0) return;
    old_epoch = die_epoch[victim];
    old_n = die_phases[victim];

    cut_stick("cut_rejoin", victim, fault_ns, first);
    cut_rejoin_after(victim, rejoiner, old_epoch, old_n, first, fault_ns);
    cut_sent_check("cut_rejoin", victim, fault_ns, cut_probe_wait_cycles());
  endtask

  task automatic cut_rejoin_after(input int victim, input int rejoiner, input int old_epoch,
                                  input int old_n, input int first, input real fault_ns);
    int drop_epoch, leader;
    real joined_ns, left_ns;
    longint limit, hold;
    bit done, joined, stayed;
    cut_drop("cut_rejoin", 1, old_epoch, first, fault_ns, 4.0, done);
    if (!done) return;
    check_survivors("cut_rejoin_survivors", old_n - P);
    drop_epoch = die_epoch[pick_running()];

    // reset and join
    die_isolated[rejoiner] = 1'b1;
    reset_die(rejoiner, 1'b0);
    joined = 1'b0;
    limit = g_die[0].cycle + 7 * cut_interval_cycles() + PHASES * 1224 +
        3 * longint'(KVR_COMMIT_LEAD + 8) * FRAME_CYCLES;
    while (!joined && g_die[0].cycle < limit) begin
      wait_cycles(CUT_POLL_CYCLES);
      poll_all();
      leader = leader_die;
      joined = die_state[rejoiner] == KVR_ST_RUN && die_index[rejoiner] >= 0 &&
          die_active[rejoiner] != 0 && leader >= 0 && leader != rejoiner &&
          die_epoch[rejoiner] == die_epoch[leader] && die_epoch[leader] != drop_epoch;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
    check(joined, "cut_rejoin_joined", $sformatf(
          "die %0d in RUN with its phases on, on the leader's epoch", rejoiner));
    if (!joined) return;
    joined_ns = $realtime;
    check(die_index[rejoiner] == 1, "cut_rejoin_index", $sformatf(
          "die %0d granted index %0d, the cut die's index 1", rejoiner, die_index[rejoiner]));
    die_isolated[rejoiner] = 1'b0;
    stack_transient = 1'b0;

    // the joined die keeps its index
    hold = longint'(CUT_WAIT_BITS) * bit_cycles + 2 * cut_interval_cycles();
    if (hold < 12 * 256 * SHARE_INTERVAL_RESET) hold = 12 * 256 * SHARE_INTERVAL_RESET;
    limit   = g_die[0].cycle + hold;
    stayed  = 1'b1;
    left_ns = -1.0;
    while (stayed && g_die[0].cycle < limit) begin
      wait_cycles(CUT_POLL_CYCLES);
      poll_die(rejoiner);
      if (die_state[rejoiner] != KVR_ST_RUN || die_index[rejoiner] != 1) begin
        stayed  = 1'b0;
        left_ns = $realtime;
      end
    end
    check(stayed, "cut_rejoin_stays_in_run", stayed ? $sformatf(
          "die %0d in RUN at index 1 for %0.1f intervals",
          rejoiner,
          hold / real'(cut_interval_cycles())
          ) : $sformatf(
          "die %0d left RUN or index 1 after %0.2f intervals (%s)",
          rejoiner,
          (left_ns - joined_ns) / cut_interval_ns(),
          die_line(
              rejoiner
          )
          ));
    if (!stayed) return;
    poll_all();
    check_survivors("cut_rejoin_one_configuration", old_n - P);
    check_agreement(1'b1);
    observe(20, 1'b1);
  endtask

  // STUCK FROM POWER-UP
  // The last die's DATA input reads high from reset, and it leaves reset
  // first so that its CLAIM is the first frame and the others follow it.
  // Before RUN its wait stays at 16,384 bit times, so the start-up timers of
  // the others run out between its frames and they reach RUN without it.
  // The start-up model does not cover a die that cannot hear, so its check
  // is left out.
  int cut_blind = -1;

  function automatic bit cut_startup_modelled();
    return scenario != "cut_power_up";
  endfunction

  initial begin
    wait (setup_done);
    if (scenario == "cut_power_up") begin
      cut_blind = DIES - 1;
      for (int d = 0; d < DIES; d++) if (d != cut_blind) release_delay_ns[d] = 8000.0;
      data_deaf[cut_blind] = 1'b1;
      die_isolated[cut_blind] = 1'b1;
      cut_watch = 1'b1;
      $display("tb_stack: DATA input of die %0d stuck high from power-up", cut_blind);
    end
  end

  task automatic run_cut_power_up();
    int running, leaders, indices, sent;
    longint limit;
    bit agreed, whole;
    // A die that the start-up left in JOIN joins the others.
    cut_budget(
        6 * cut_interval_cycles() + 3 * longint'(KVR_COMMIT_LEAD + 8) * FRAME_CYCLES + 400000);
    limit = g_die[0].cycle + 5 * cut_interval_cycles() + PHASES * 1224 +
        2 * longint'(KVR_COMMIT_LEAD + 8) * FRAME_CYCLES;
    whole = 1'b0;
    while (!whole) begin
      poll_all();
      running = 0;
      leaders = 0;
      indices = 0;
      agreed  = 1'b1;
      for (int d = 0; d < DIES; d++)
      if (d != cut_blind && die_state[d] == KVR_ST_RUN) begin
        running++;
        if (die_leader[d]) leaders++;
        if (die_index[d] >= 0) indices |= 1 << die_index[d];
        if (die_phases[d] != (DIES - 1) * P || die_active[d] == 0) agreed = 1'b0;
      end
      whole = running == DIES - 1 && leaders == 1 && agreed;
      if (g_die[0].cycle >= limit) break;
      if (!whole) wait_cycles(CUT_POLL_CYCLES);
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
    check(running == DIES - 1 && leaders == 1 && $countones(indices) == DIES - 1,
          "cut_power_up_others_run", $sformatf(
          "%0d of %0d hearing dies in RUN, %0d leaders, %0d distinct indices",
          running,
          DIES - 1,
          leaders,
          $countones(
              indices
          )
          ));
    check(agreed, "cut_power_up_stack_without_cut_die", $sformatf(
          "every hearing die in RUN with N %0d and its phases on", (DIES - 1) * P));
    report("cut_power_up_cut_die_state", die_state[cut_blind]);
    sent = cut_sent[cut_blind].size();
    report("cut_power_up_cut_die_frames_sent", sent);
    check(die_active[cut_blind] == 0 && last_turn_on[cut_blind] < 0.0, "cut_power_up_cut_die_off",
          die_line(cut_blind));
    check_agreement(1'b1);
    observe(20, 1'b1);
  endtask

  task automatic run_cut_scenario(output bit handled);
    handled = 1'b1;
    case (scenario)
      "cut_follower": run_cut_one(1'b0);
      "cut_leader": run_cut_one(1'b1);
      "cut_common": run_cut_common();
      "cut_rejoin": run_cut_rejoin();
      "cut_power_up": run_cut_power_up();
      default: handled = 1'b0;
    endcase
  endtask
