  // SHEDDING SETTINGS
  // The dwell offset and the new STACK fields are named here until the
  // register map include defines them.
  localparam logic [11:0] SHED_DWELL_OFFSET = 12'h04c;
  localparam int SHED_STACK_LEADER_LSB = 16;
  localparam int SHED_STACK_COUNT_LSB = 20;
  localparam int SHED_POLL_DELAY = 24;  // cycles after the leader's SYNC pull
  localparam int SHED_INTERVAL_FRAMES = 62;  // 32,768 cycles at the default period
  localparam int SHED_UV_LIMIT = 128;  // PROT.UV reset value, error LSB
  localparam int SHED_OC_CODE = 1000;  // above the OC reset limit of 960
  localparam real SHED_AMPS_PER_CODE = 0.1;

  int  shed_drop = 30;  // current code a phase
  int  shed_add = 40;
  int  shed_dwell = 16;  // frames
  int  shed_low_count = 2;  // the down ramp ends at this count or below
  int  shed_ramp_frames = 400;
  int  shed_step_offset = 0;  // frames from F of the shed commit
  real shed_high_amps = 5.0;  // a phase
  real shed_low_amps = 0.05;  // a phase
  real shed_release_amps = 1.5;  // before a release, a phase
  real shed_step_amps = 3.0;  // after a step, a phase
  real shed_gain_spread = 0.0;  // stage current gain within this fraction of 1
  real shed_share_limit = -1.0;  // stated share figure in codes, none below 0
  int  shed_share_frames = 8 * SHED_INTERVAL_FRAMES;
  int  shed_share_gain = -1;  // SHARE.GAIN left at reset unless set
  bit  shed_adc_pm1 = 1'b0;  // ADC offsets of +1 and -1 LSB on alternate dies

  initial shed_adc_pm1 = $test$plusargs("adc_pm1");

  // FRAME POLL STATE
  int shed_epoch[DIES];
  int shed_count[DIES];  // STACK.ACTIVE_COUNT, 0 for every live phase
  int shed_leader_index[DIES];
  int shed_frame_number[DIES];
  bit [3:0] shed_removed[DIES];  // latched OC faults the test caused
  bit [3:0] shed_before[DIES];  // shed at the last two polls
  bit [3:0] shed_previous[DIES];  // shed at the last poll
  bit shed_hold_allowed[DIES];  // die that may hold its phases off after an unseen full switch
  bit shed_watch = 1'b0;
  int shed_polls = 0;
  int shed_agree_errors = 0;
  int shed_count_errors = 0;
  int shed_order_errors = 0;
  int shed_span_errors = 0;
  int shed_pin_errors = 0;
  int shed_frame_errors = 0;
  int shed_fewest = 99;  // smallest active count seen
  int shed_full_polls = 0;  // polls in a full set of a shed epoch
  int shed_live_total = 0;  // live phases of the members at the last complete poll
  int shed_active_eff = 0;  // active count in force at the last complete poll
  bit shed_complete = 1'b0;
  longint shed_ref_leader = -1;  // leader_frames at the last poll
  int shed_ref_number = 0;  // the leader's FRAME_NUM at that poll
  bit [3:0] shed_pins_now[DIES];
  bit [3:0] shed_active_seen[DIES];

  typedef struct {
    int     epoch;
    int     count;
    int     leader_index;
    longint leader_frame;
    real    at;
  } shed_config_t;

  shed_config_t shed_history[$];

  typedef struct {
    frame_t frame;
    longint leader_frame;
    real    at;
  } shed_frame_t;

  shed_frame_t shed_frames[$];

  typedef struct {
    int  die;
    int  phase;
    real at;
  } shed_pin_t;

  shed_pin_t shed_pin_events[$];

  // RUN FRAMES ON DATA
  // Taken from the testbench's own frame queue at every poll. A frame's end
  // is placed by the decoder's cycle count on the first die's clock.
  int shed_frames_read = 0;

  function automatic void shed_collect();
    shed_frame_t item;
    longint ago;
    while (shed_frames_read < data_frames.size()) begin
      item.frame = data_frames[shed_frames_read];
      shed_frames_read++;
      ago = u_data_decoder.cycle - item.frame.end_cycle;
      item.at = $realtime - ago * clock_ns[0];
      item.leader_frame = leader_frames - ago / FRAME_CYCLES;
      if (item.frame.crc_ok && !item.frame.flagged &&
          (item.frame.ftype == KVR_FT_ACTIVE || item.frame.ftype == KVR_FT_CONFIG ||
           item.frame.ftype == KVR_FT_REPORT || item.frame.ftype == KVR_FT_LEADER_CLAIM)) begin
        shed_frames.push_back(item);
        if (shed_watch && item.frame.ftype == KVR_FT_ACTIVE)
          $display(
              "shed: ACTIVE leader %0d epoch %0d count %0d at leader frame %0d",
              item.frame.id[7:5],
              item.frame.id[4:0],
              item.frame.payload[23:18],
              item.leader_frame
          );
      end
    end
  endfunction

  // PER-DIE HELPERS
  // Stage gain mismatch and the OC fault are imposed through the stage
  // model's sensed code, and only in the scenarios that ask for them.
  real shed_stage_gain[PHASES];
  int shed_forced_sense[PHASES];
  bit shed_sense_override = 1'b0;
  bit shed_uv_watch = 1'b0;
  int shed_worst_error = -256;

  for (genvar d = 0; d < DIES; d++) begin : g_shed_die
    initial begin
      wait (setup_done);
      #(1);
      if (shed_adc_pm1) g_die[d].u_adc.offset_v = ((d % 2 == 0) ? 1.0 : -1.0) * ADC_LSB;
    end

    initial begin
      wait (setup_done);
      forever begin
        wait (shed_uv_watch);
        @(posedge g_die[d].clk);
        if (g_die[d].verr_valid === 1'b1 && die_rst_n[d] === 1'b1 && g_die[d].verr > shed_worst_error)
          shed_worst_error = g_die[d].verr;
      end
    end

    for (genvar p = 0; p < P; p++) begin : g_shed_phase
      initial begin
        real code;
        wait (setup_done);
        wait (shed_sense_override);
        forever begin
          @(negedge g_die[d].clk);
          code = phase_current[d*P+p] * shed_stage_gain[d*P+p] / SHED_AMPS_PER_CODE;
          if (shed_forced_sense[d*P+p] >= 0)
            g_die[d].g_stage[p].u_stage.forced_code = shed_forced_sense[d*P+p];
          else if (code < 0.0) g_die[d].g_stage[p].u_stage.forced_code = 0;
          else if (code > 1022.0) g_die[d].g_stage[p].u_stage.forced_code = 1022;
          else g_die[d].g_stage[p].u_stage.forced_code = int'(code);
        end
      end
    end
  end

  // Shed phases must stay tri-stated outside all-on. A pin that leaves
  // tri-state is held here and judged at the next poll, because the ALERT
  // pull of the detecting die can come after its own pins.
  always @(die_pwm) begin
    if (shed_watch)
      for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++)
      if (shed_before[d][p] && die_pwm[2*(d*P+p)+:2] !== KVR_PWM_TRI) begin
        shed_pin_t item;
        item.die = d;
        item.phase = p;
        item.at = $realtime;
        shed_pin_events.push_back(item);
      end
  end

  // SHED ORDER MODEL
  // Live phases of the members are shed highest local index first, and among
  // equal local indices the leader's phase first, then the highest die index.
  // The local index is the position among the die's present table entries,
  // which are its live phases at enumeration or join less those whose OC
  // fault has written the absent code.
  function automatic int shed_local_index(input int d, input int p);
    int k;
    k = 0;
    for (int q = 0; q < p; q++) if (die_live[d][q] && !shed_removed[d][q]) k++;
    return k;
  endfunction

  function automatic int shed_rank(input int d, input int p, input int leader);
    return shed_local_index(d, p) * 16 + ((d == leader) ? 15 : die_index[d]);
  endfunction

  function automatic bit [3:0] shed_live(input int d);
    return die_live[d] & ~shed_removed[d];
  endfunction

  function automatic bit shed_is_live(input int d, input int p);
    bit [3:0] mask;
    mask = shed_live(d);
    return mask[p];
  endfunction

  task automatic shed_expected(input int count, input int leader, output bit [3:0] mask[DIES]);
    int live_total, ahead;
    live_total = 0;
    for (int d = 0; d < DIES; d++) begin
      mask[d] = '0;
      if (die_state[d] == KVR_ST_RUN) live_total += $countones(shed_live(d));
    end
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++)
        if (die_state[d] == KVR_ST_RUN && shed_is_live(d, p)) begin
          ahead = 0;
          for (int e = 0; e < DIES; e++)
          for (int q = 0; q < P; q++)
          if (die_state[e] == KVR_ST_RUN && shed_is_live(e, q))
            if (shed_rank(e, q, leader) > shed_rank(d, p, leader)) ahead++;
          mask[d][p] = ahead >= live_total - count;
        end
  endtask

  // FRAME POLL
  task automatic shed_poll_die(input int d);
    logic [31:0] status, stack, slots, frame;
    if (die_rst_n[d] !== 1'b1) begin
      die_state[d]  = -1;
      die_index[d]  = -1;
      die_leader[d] = 1'b0;
      die_active[d] = '0;
      shed_epoch[d] = -1;
      return;
    end
    read_reg(d, KVR_REG_STATUS, status);
    read_reg(d, KVR_REG_STACK, stack);
    read_reg(d, KVR_REG_SLOTS, slots);
    read_reg(d, KVR_REG_FRAME_NUM, frame);
    die_state[d] = status[2:0];
    die_index[d] = status[7] ? int'(status[6:4]) : -1;
    die_leader[d] = status[8];
    die_regulating[d] = status[11];
    die_live[d] = status[19:16];
    die_active[d] = status[23:20];
    die_dies[d] = stack[3:0];
    die_phases[d] = stack[9:4];
    die_perm_valid[d] = stack[15];
    shed_epoch[d] = stack[14:10];
    shed_leader_index[d] = stack[SHED_STACK_LEADER_LSB+:3];
    shed_count[d] = stack[SHED_STACK_COUNT_LSB+:6];
    shed_frame_number[d] = frame[15:0];
    for (int p = 0; p < 4; p++) die_slot[d][p] = (p < P) ? int'(slots[8*p+:5]) : -1;
  endtask

  task automatic shed_poll_all();
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        shed_poll_die(dd);
      join_none
    end
    wait fork;
    update_leader();
  endtask

  function automatic int shed_active_frame_count(input int leader_index, input int epoch);
    for (int i = shed_frames.size() - 1; i >= 0; i--)
    if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE && shed_frames[i].frame.id[7:5] == leader_index &&
        shed_frames[i].frame.id[4:0] == epoch)
      return int'(shed_frames[i].frame.payload[23:18]);
    return -1;
  endfunction

  task automatic shed_report(inout int errors, input string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("shed monitor: %s, leader frame %0d", what, leader_frames);
      for (int d = 0; d < DIES; d++)
      $display(
          "  %s epoch %0d count %0d leader index %0d",
          die_line(
              d
          ),
          shed_epoch[d],
          shed_count[d],
          shed_leader_index[d]
      );
    end
  endtask

  // LEADER NAMED BY A DIE
  // A die's leader index moves at the win, at a lower LEADER_CLAIM it
  // follows and at the first CONFIG of a new leader. Until that CONFIG has
  // reached a die, it may still name the leader that committed its epoch or
  // any die whose LEADER_CLAIM came after that commit's GO. Once the leader's
  // own epoch is in force, every die names it.
  function automatic bit shed_leader_ok(input int d, input int leader);
    int owner, go_at;
    if (shed_leader_index[d] == die_index[leader]) return 1'b1;
    owner = 0;
    go_at = -1;
    for (int i = shed_frames.size() - 1; i >= 0 && go_at < 0; i--)
    if (shed_frames[i].frame.ftype == KVR_FT_CONFIG && shed_frames[i].frame.payload[23] &&
        shed_frames[i].frame.id[4:0] == shed_epoch[d]) begin
      owner = shed_frames[i].frame.id[7:5];
      go_at = i;
    end
    if (owner == die_index[leader]) return 1'b0;
    if (shed_leader_index[d] == owner) return 1'b1;
    for (int i = go_at + 1; i < shed_frames.size(); i++)
    if (shed_frames[i].frame.ftype == KVR_FT_LEADER_CLAIM &&
        shed_frames[i].frame.id[7:5] == shed_leader_index[d])
      return 1'b1;
    return 1'b0;
  endfunction

  // Checks of one poll, on the dies in RUN.
  task automatic shed_check();
    int leader, live_total, active_total, active_dies, live_dies, count, frame_count;
    real tick;
    bit [3:0] expect_mask[DIES];
    bit same;
    shed_polls++;
    shed_collect();
    leader = leader_die;
    shed_complete = 1'b0;

    // tri-state of shed phases since the last poll
    tick = (leader >= 0) ? clock_ns[leader] : CLK_NS;
    while (shed_pin_events.size() > 0) begin
      shed_pin_t item;
      item = shed_pin_events.pop_front();
      // a phase added at this frame start can turn on a little before the
      // leader's SYNC pull
      if (leader >= 0 && die_active[item.die][item.phase] && leader_rises.size() > 0)
        if (item.at >= leader_rises[$] - 16 * tick) continue;
      if (!under_all_on(item.at, item.at, tick))
        shed_report(
            shed_pin_errors, $sformatf(
            "shed phase %0d of die %0d left tri-state at %0.1f ns", item.phase, item.die, item.at));
    end
    if (leader < 0) begin
      for (int d = 0; d < DIES; d++) begin
        shed_before[d]   = '0;
        shed_previous[d] = '0;
      end
      return;
    end

    // active masks as they change
    for (int d = 0; d < DIES; d++) begin
      if (die_active[d] != shed_active_seen[d])
        $display(
            "shed: die %0d state %0d active %b to %b at leader frame %0d",
            d,
            die_state[d],
            shed_active_seen[d],
            die_active[d],
            leader_frames
        );
      shed_active_seen[d] = die_active[d];
    end

    // agreement on the configuration in force
    // A die that holds its phases off can take the full set a frame before
    // the others.
    same = 1'b1;
    for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN &&
        (shed_epoch[d] != shed_epoch[leader] ||
         (shed_count[d] != shed_count[leader] && !(hold_allowed(d) && shed_count[d] == 0)) ||
         !shed_leader_ok(d, leader)))
        same = 1'b0;
    if (!same)
      shed_report(shed_agree_errors, "dies in RUN differ in epoch, active count or leader");
    shed_ref_leader = leader_frames;
    shed_ref_number = shed_frame_number[leader];
    if (shed_history.size() == 0 || shed_history[$].epoch != shed_epoch[leader] ||
        shed_history[$].leader_index != die_index[leader] ||
        shed_history[$].count != shed_count[leader]) begin
      shed_config_t item;
      item.epoch = shed_epoch[leader];
      item.count = shed_count[leader];
      item.leader_index = die_index[leader];
      item.leader_frame = leader_frames;
      item.at = $realtime;
      shed_history.push_back(item);
      $display("shed: epoch %0d count %0d N %0d leader index %0d from leader frame %0d (%0d)",
               item.epoch, item.count, die_phases[leader], item.leader_index, leader_frames,
               shed_frame_number[leader]);
    end

    // the active set against the shed order, once every die with an index runs
    live_total = 0;
    active_total = 0;
    active_dies = 0;
    live_dies = 0;
    for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN) begin
        live_total += $countones(shed_live(d));
        if (shed_live(d) != 0) live_dies++;
      end
    for (int d = 0; d < DIES; d++) shed_pins_now[d] = '0;
    if (stack_complete && !stack_transient && same) begin
      shed_complete = 1'b1;
      count = (shed_count[leader] == 0) ? live_total : shed_count[leader];
      shed_live_total = live_total;
      shed_active_eff = count;
      if (count < shed_fewest) shed_fewest = count;
      shed_expected(count, leader, expect_mask);
      for (int d = 0; d < DIES; d++)
        if (die_state[d] == KVR_ST_RUN) begin
          if (hold_allowed(d) && die_active[d] == 0) begin
            active_total += $countones(expect_mask[d]);
            if (expect_mask[d] != 0) active_dies++;
          end else begin
            active_total += $countones(die_active[d]);
            if (die_active[d] != 0) active_dies++;
          end
        end
      if (count > live_total || active_total != count || die_phases[leader] != count)
        shed_report(shed_count_errors, $sformatf(
                    "active count %0d, %0d phases active, N %0d, %0d live",
                    count,
                    active_total,
                    die_phases[leader],
                    live_total
                    ));
      same = 1'b1;
      for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN && die_active[d] != expect_mask[d] &&
          !(hold_allowed(d) && die_active[d] == 0))
        same = 1'b0;
      if (!same) begin
        string detail;
        detail = "";
        for (int d = 0; d < DIES; d++) detail = {detail, $sformatf(" %b", expect_mask[d])};
        shed_report(shed_order_errors, {"active phases differ from the shed order, expected", detail
                    });
      end
      if (live_dies >= 2 && active_dies < 2)
        shed_report(shed_span_errors, $sformatf("active phases on %0d die", active_dies));
      // A full switch sets the count to 0 in the epoch of the last commit.
      if (shed_epoch[leader] != 0) begin
        frame_count = shed_active_frame_count(die_index[leader], shed_epoch[leader]);
        if (shed_count[leader] == 0 && frame_count > 0 && frame_count < live_total) shed_full_polls++;
        else if (frame_count < 0 || ((frame_count == 0) ? live_total : frame_count) != count)
          shed_report(
              shed_frame_errors, $sformatf(
              "ACTIVE frame of the epoch in force gives count %0d, %0d in force", frame_count, count
              ));
      end
      for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN) shed_pins_now[d] = shed_live(d) & ~die_active[d];
    end
    for (int d = 0; d < DIES; d++) begin
      shed_before[d]   = shed_pins_now[d] & shed_previous[d];
      shed_previous[d] = shed_pins_now[d];
    end

    // a shed phase left low or high since its last pulse
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++)
        if (shed_before[d][p] && die_pwm[2*(d*P+p)+:2] !== KVR_PWM_TRI && !under_all_on(
                $realtime - 2 * FRAME_CYCLES * tick, $realtime, tick
            ))
          shed_report(shed_pin_errors, $sformatf(
                      "shed phase %0d of die %0d drives code %b", p, d, die_pwm[2*(d*P+p)+:2]));
  endtask

  // One poll a leader frame, a few cycles after the leader's SYNC pull, so
  // that every die has passed the frame start and no switch falls inside
  // the poll. Without a leader the poll runs every two frame times.
  initial begin
    longint seen, limit;
    wait (setup_done);
    forever begin
      wait (shed_watch);
      seen  = leader_frames;
      limit = g_die[0].cycle + 2 * FRAME_CYCLES;
      wait (leader_frames != seen || g_die[0].cycle >= limit || !shed_watch);
      wait_cycles(SHED_POLL_DELAY);
      if (shed_watch) begin
        shed_poll_all();
        check_agreement(1'b0);
        shed_check();
      end
    end
  end

  // SCENARIO STEPS
  task automatic shed_watch_on();
    poll_enable = 1'b0;
    wait_cycles(2 * FRAME_CYCLES);
    shed_poll_all();
    pins_on(1'b0);
    shed_watch = 1'b1;
  endtask

  task automatic shed_program(input bit enable);
    for (int d = 0; d < DIES; d++)
      if (die_rst_n[d] === 1'b1) begin
        if (enable) begin
          write_reg(d, KVR_REG_SHED, (shed_add << 16) | shed_drop);
          write_reg(d, SHED_DWELL_OFFSET, shed_dwell);
        end
        if (shed_share_gain >= 0)
          write_reg(d, KVR_REG_SHARE, (KVR_SHARE_RESET & ~32'hff) | shed_share_gain);
      end
  endtask

  // LOAD
  // A resistor, changed once a frame along a ramp.
  real shed_load_amps = 0.0;
  int  shed_ramp_id = 0;

  task automatic shed_set_load(input real amps, input int ramp_frames);
    real from;
    int  id;
    shed_ramp_id++;
    id   = shed_ramp_id;
    from = shed_load_amps;
    if (ramp_frames <= 0) begin
      shed_load_amps = amps;
      u_plant.connect_load(VREF / (amps > 0.05 ? amps : 0.05));
      return;
    end
    fork
      begin
        for (int k = 1; k <= ramp_frames && shed_ramp_id == id; k++) begin
          wait_cycles(FRAME_CYCLES);
          if (shed_ramp_id == id) begin
            shed_load_amps = from + (amps - from) * k / ramp_frames;
            u_plant.connect_load(VREF / (shed_load_amps > 0.05 ? shed_load_amps : 0.05));
          end
        end
      end
    join_none
  endtask

  // Waits until every die in RUN has sent two SHARE frames from now on. The
  // second was requested after the first was sent, so the table then holds
  // currents taken after the call.
  task automatic shed_wait_reports(output bit fresh);
    int first, sent[8];
    longint limit;
    first = data_frames.size();
    limit = g_die[0].cycle + longint'(4 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    fresh = 1'b0;
    while (!fresh && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      for (int i = 0; i < 8; i++) sent[i] = 0;
      for (int i = first; i < data_frames.size(); i++)
      if (data_frames[i].ftype == KVR_FT_SHARE && data_frames[i].crc_ok && !data_frames[i].flagged)
        sent[data_frames[i].id[7:5]]++;
      fresh = 1'b1;
      for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN && die_index[d] >= 0 && sent[die_index[d]] < 2) fresh = 1'b0;
    end
  endtask

  task automatic shed_start(input bit enable);
    bit reached, fresh;
    wait_regulating(400000, reached);
    shed_load_amps = VREF / walk_load_ohm;
    shed_set_load(shed_high_amps * PHASES, 64);

    // The table still holds the SHARE frames of soft-start, and the leader
    // would drop a phase on them at the first frame, so the thresholds go in
    // once every die has reported at the high load.
    if (enable) begin
      wait_cycles(64 * FRAME_CYCLES);
      shed_wait_reports(fresh);
      check(fresh, "shed_table_at_high_load",
            "every die in RUN sends two SHARE frames after the ramp");
    end
    shed_program(enable);
    wait_cycles(64 * FRAME_CYCLES);
    shed_watch_on();
    wait_cycles(4 * FRAME_CYCLES);
  endtask

  task automatic shed_wait_frames(input int frames);
    longint limit;
    limit = g_die[0].cycle + longint'(frames) * FRAME_CYCLES;
    wait_cycles(limit - g_die[0].cycle);
  endtask

  // Waits until the count in force reaches the target from the given side.
  // Each configuration change restarts the timeout, which allows one commit
  // with its dwell and a few share intervals.
  task automatic shed_wait_count(input int target, input bit down, input string name);
    longint limit;
    int seen;
    bit reached;
    seen = shed_history.size();
    limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 4 * SHED_INTERVAL_FRAMES) *
        FRAME_CYCLES;
    reached = 1'b0;
    while (!reached && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      if (shed_history.size() != seen) begin
        seen = shed_history.size();
        limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 4 * SHED_INTERVAL_FRAMES) *
            FRAME_CYCLES;
      end
      reached = shed_complete && (down ? shed_active_eff <= target : shed_active_eff >= target);
    end
    check(reached, name, $sformatf(
          "active count %0d of %0d live, target %0d", shed_active_eff, shed_live_total, target));
  endtask

  // Waits until no commit is pending and none has started for the dwell and
  // two share intervals. Each commit seen restarts the timeout.
  task automatic shed_wait_settled(input string name);
    longint quiet, limit;
    int seen, last_epoch;
    bit settled;
    seen = shed_frames.size();
    last_epoch = -1;
    for (int i = seen - 1; i >= 0 && last_epoch < 0; i--)
      if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE) last_epoch = shed_frames[i].frame.id[4:0];
    quiet = g_die[0].cycle;
    limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 4 * SHED_INTERVAL_FRAMES) *
        FRAME_CYCLES;
    settled = 1'b0;
    while (!settled && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      for (int i = seen; i < shed_frames.size(); i++)
      if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE) begin
        last_epoch = shed_frames[i].frame.id[4:0];
        quiet = g_die[0].cycle;
        limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 4 * SHED_INTERVAL_FRAMES) *
            FRAME_CYCLES;
      end
      seen = shed_frames.size();
      if (last_epoch >= 0 && leader_die >= 0 && last_epoch != shed_epoch[leader_die])
        quiet = g_die[0].cycle;
      settled = g_die[0].cycle - quiet >= longint'(shed_dwell + 2 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    end
    check(settled, name, $sformatf(
          "active count %0d of %0d live, last ACTIVE epoch %0d",
          shed_active_eff,
          shed_live_total,
          last_epoch
          ));
  endtask

  // Counts in force move one way during a ramp.
  function automatic bit shed_monotonic(input int from, input bit down);
    int earlier, later;
    for (int i = from + 1; i < shed_history.size(); i++) begin
      earlier = shed_count_eff(shed_history[i-1].count);
      later   = shed_count_eff(shed_history[i].count);
      if (down ? later > earlier : later < earlier) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The next shed commit: its ACTIVE frame and the F of its CONFIG, as a
  // leader frame count.
  task automatic shed_wait_commit(output bit found, output int epoch, output int count,
                                  output longint switch_frame);
    longint limit;
    int first, distance;
    first = shed_frames.size();
    found = 1'b0;
    switch_frame = -1;
    limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 6 * SHED_INTERVAL_FRAMES) *
        FRAME_CYCLES;
    while (!found && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      for (int i = first; i < shed_frames.size() && !found; i++)
      if (shed_frames[i].frame.ftype == KVR_FT_CONFIG && !shed_frames[i].frame.payload[23]) begin
        epoch = shed_frames[i].frame.id[4:0];
        count = shed_active_frame_count(shed_frames[i].frame.id[7:5], epoch);
        if (count > 0 && count < shed_active_eff && shed_ref_leader >= 0) begin
          distance = (int'({shed_frames[i].frame.payload[6:0], 3'b000}) - shed_ref_number) & 1023;
          switch_frame = shed_ref_leader + distance;
          found = 1'b1;
        end
      end
    end
    check(found, "shed_commit_seen", found ? $sformatf(
          "epoch %0d to count %0d at leader frame %0d", epoch, count, switch_frame
          ) : "no CONFIG with a smaller ACTIVE count");
  endtask

  task automatic shed_wait_leader_frame(input longint frame);
    longint limit;
    limit = g_die[0].cycle + (frame - leader_frames + 4) * FRAME_CYCLES;
    while (leader_frames < frame && g_die[0].cycle < limit) wait_cycles(4);
  endtask

  // First frame of the latest run of history entries with the epoch, since
  // a full switch adds an entry in the same epoch.
  function automatic longint shed_switched_at(input int epoch);
    for (int i = shed_history.size() - 1; i >= 0; i--)
    if (shed_history[i].epoch == epoch) begin
      while (i > 0 && shed_history[i-1].epoch == epoch &&
             shed_history[i-1].leader_index == shed_history[i].leader_index)
        i--;
      return shed_history[i].leader_frame;
    end
    return -1;
  endfunction

  // Leader frame count at the first leader frame start after the time given.
  task automatic shed_first_rise_after(input real at, output longint frame);
    longint seen;
    frame = -1;
    while (frame < 0 && leader_die >= 0) begin
      for (int i = 0; i < leader_rises.size() && frame < 0; i++)
      if (leader_rises[i] > at) frame = leader_frames - (leader_rises.size() - 1 - i);
      if (frame < 0) begin
        seen = leader_frames;
        wait (leader_frames != seen || leader_die < 0);
      end
    end
  endtask

  function automatic int shed_count_eff(input int count);
    return (count == 0) ? shed_live_total : count;
  endfunction

  task automatic shed_finish();
    pins_off();
    shed_watch = 1'b0;
    wait_cycles(4 * FRAME_CYCLES);
    check(shed_polls > 0, "shed_monitor_ran", $sformatf("%0d polls", shed_polls));
    check(shed_agree_errors == 0, "shed_agreement", $sformatf(
          "%0d polls with dies in RUN on different epochs, counts or leaders", shed_agree_errors));
    check(shed_count_errors == 0, "shed_active_count", $sformatf(
          "%0d polls with active phases or N not equal to the count in force", shed_count_errors));
    check(shed_order_errors == 0, "shed_order", $sformatf(
          "%0d polls with an active set off the shed order", shed_order_errors));
    check(shed_span_errors == 0, "shed_two_dies", $sformatf(
          "%0d polls with active phases on one die of several", shed_span_errors));
    check(shed_pin_errors == 0, "shed_tristate", $sformatf(
          "%0d shed phases driven outside all-on", shed_pin_errors));
    check(shed_frame_errors == 0, "shed_active_frame", $sformatf(
          "%0d polls whose count differs from the ACTIVE frame of the epoch", shed_frame_errors));
    report("shed_fewest_active", shed_fewest);
    report("shed_configurations", shed_history.size());
    report("shed_polls_after_a_full_switch", shed_full_polls);
  endtask

  // SCENARIOS
  task automatic run_shed_ramp();
    int from;
    shed_start(1'b1);
    check(shed_active_eff == shed_live_total && shed_live_total > 0, "shed_full_at_start",
          $sformatf("count %0d of %0d live", shed_active_eff, shed_live_total));

    from = shed_history.size() - 1;
    shed_set_load(shed_low_amps * PHASES, shed_ramp_frames);
    shed_wait_frames(shed_ramp_frames);
    shed_wait_count(shed_low_count, 1'b1, "shed_down");

    // Above the two-die minimum more drops can follow, one a commit, and the
    // rise starts only once they have ended.
    if (shed_active_eff > 2) shed_wait_settled("shed_down_settled");
    check(shed_monotonic(from, 1'b1), "shed_down_monotonic", "no add while the load falls");
    shed_wait_frames(SHED_INTERVAL_FRAMES);

    from = shed_history.size() - 1;
    shed_set_load(shed_high_amps * PHASES, shed_ramp_frames);
    shed_wait_frames(shed_ramp_frames);
    shed_wait_count(shed_live_total, 1'b0, "shed_up");
    check(shed_monotonic(from, 1'b0), "shed_up_monotonic", "no drop while the load rises");
    shed_wait_frames(2 * SHED_INTERVAL_FRAMES);
    shed_finish();
  endtask

  // A release while a shed commit is pending: the leader decides again only
  // after the commit's F.
  task automatic run_shed_release();
    bit found;
    int epoch, count, skips;
    longint switch_frame;
    real release_at;
    shed_start(1'b1);
    shed_set_load(shed_release_amps * PHASES, shed_ramp_frames / 4);
    shed_wait_commit(found, epoch, count, switch_frame);
    if (found) begin
      shed_wait_leader_frame(switch_frame - 8);
      skips = skip_starts.size();
      release_at = $realtime;
      shed_set_load(shed_low_amps * PHASES, 0);
      shed_wait_leader_frame(switch_frame + 2);
      check(skip_starts.size() > skips, "release_seen", "a die skipped pulses after the release");
      check(shed_switched_at(epoch) == switch_frame, "release_switch_at_f", $sformatf(
            "epoch %0d in force from leader frame %0d, F at %0d",
            epoch,
            shed_switched_at(
                epoch
            ),
            switch_frame
            ));
      begin
        bit early;
        early = 1'b0;
        foreach (shed_frames[i])
        if (shed_frames[i].at > release_at && shed_frames[i].leader_frame < switch_frame &&
            (shed_frames[i].frame.ftype == KVR_FT_ACTIVE || shed_frames[i].frame.ftype == KVR_FT_CONFIG) &&
            shed_frames[i].frame.id[4:0] != epoch)
          early = 1'b1;
        check(!early, "release_waits_for_commit", "no new commit before F of the pending one");
      end
      shed_wait_count(shed_low_count, 1'b1, "release_shed_continues");
    end
    shed_finish();
  endtask

  // A load step at frame F + shed_step_offset of a shed commit.
  task automatic run_shed_step();
    bit found;
    int epoch, count, late, first_die, configs, step_epoch;
    longint switch_frame, mark_frame, full_frame, full_expected, limit;
    real first_ns, tick, worst, alert_end;
    shed_start(1'b1);
    shed_set_load(shed_low_amps * PHASES, shed_ramp_frames / 4);
    shed_wait_commit(found, epoch, count, switch_frame);
    if (!found) begin
      shed_finish();
      return;
    end
    shed_wait_leader_frame(switch_frame + shed_step_offset);
    wait_cycles(100);

    // step and every live phase on
    for (int d = 0; d < DIES; d++) detect_ns[d] = -1.0;
    for (int g = 0; g < PHASES; g++) first_high_ns[g] = -1.0;
    step_first_ns = -1.0;
    step_armed = 1'b1;
    configs = shed_history.size();
    step_epoch = (leader_die >= 0) ? shed_epoch[leader_die] : -1;
    shed_set_load(shed_step_amps * PHASES, 0);
    repeat (3000) begin
      @(posedge g_die[0].clk);
      if (step_first_ns >= 0.0) break;
    end
    check(step_first_ns >= 0.0, "shed_step_detected", $sformatf(
          "step at F%s%0d",
          shed_step_offset < 0 ? "-" : "+",
          shed_step_offset < 0 ? -shed_step_offset : shed_step_offset
          ));
    if (step_first_ns < 0.0) begin
      step_armed = 1'b0;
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
    measure("shed_step_to_high_side_cycles", worst, STEP_LIMIT);
    check(late == 0, "shed_step_every_live_phase", $sformatf(
          "%0d live phases, shed ones included, later than %0d cycles", late, STEP_LIMIT));

    // The leader marks the first frame start after the all-on and every die
    // switches to the full set at the next one, in the epoch in force. A
    // drop pending there is cancelled, also when its F is that frame start.
    // The leader then commits the full set once more.
    limit = g_die[0].cycle + 200 * FRAME_CYCLES;
    while (alert_low && g_die[0].cycle < limit) wait_cycles(16);
    alert_end = alert_ends.size() > 0 ? alert_ends[$] : $realtime;
    shed_first_rise_after(alert_end + 8 * clock_ns[leader_die >= 0 ? leader_die : 0], mark_frame);
    begin
      string starts;
      starts = "";
      foreach (leader_rises[i])
        starts = {starts, $sformatf(" %0.1f", (leader_rises[i] - alert_end) / CLK_NS)};
      $display("shed: ALERT high at %0.3f us, leader frame %0d, last SYNC pulls at%s cycles from it",
               alert_end / 1000.0, leader_frames, starts);
    end
    full_expected = mark_frame + 1;
    shed_wait_leader_frame((full_expected > switch_frame ? full_expected : switch_frame) + 2);
    begin
      int in_force;
      bit stays;
      in_force = -1;
      stays = 1'b1;
      full_frame = -1;
      for (int i = (configs > 0 ? configs - 1 : 0); i < shed_history.size(); i++)
        if (shed_history[i].leader_frame <= full_expected) begin
          in_force = shed_history[i].count;
          if (i >= configs && in_force == 0 && full_frame < 0) full_frame = shed_history[i].leader_frame;
        end else if (shed_history[i].count != 0) stays = 1'b0;
      report("shed_step_mark_frame_from_f", mark_frame - switch_frame);
      report("shed_step_full_frame_from_f", full_frame < 0 ? -999 : full_frame - switch_frame);
      check(in_force == 0 && stays, "shed_step_full_switch", $sformatf(
            "count %0d in force at leader frame %0d (mark at %0d, F of the drop at %0d), %s after",
            in_force, full_expected, mark_frame, switch_frame, stays ? "full" : "shed again"));
    end
    if (switch_frame >= mark_frame + 1)
      check(shed_switched_at(epoch) < 0, "shed_step_drop_cancelled", $sformatf(
            "epoch %0d of the drop in force from leader frame %0d, full switch at or before its F %0d",
            epoch, shed_switched_at(epoch), switch_frame));
    else
      check(shed_switched_at(epoch) == switch_frame, "shed_step_switch_at_f", $sformatf(
            "epoch %0d in force from leader frame %0d, F at %0d",
            epoch, shed_switched_at(epoch), switch_frame));
    begin
      bit step_config;
      step_config = 1'b0;
      for (int i = configs; i < shed_history.size(); i++)
      if (shed_history[i].at <= alert_end && shed_history[i].epoch != epoch &&
          shed_history[i].epoch != step_epoch)
        step_config = 1'b1;
      check(!step_config, "shed_step_no_config", "no configuration from the step during all-on");
    end

    // the confirming commit
    begin
      int  add_epoch, add_count;
      real add_at;
      bit  other;
      add_epoch = -1;
      other = 1'b0;
      limit = g_die[0].cycle + longint'(shed_dwell + KVR_COMMIT_LEAD + 6 * SHED_INTERVAL_FRAMES) *
          FRAME_CYCLES;
      while (add_epoch < 0 && g_die[0].cycle < limit) begin
        wait_cycles(FRAME_CYCLES);
        for (int i = configs; i < shed_history.size() && add_epoch < 0; i++)
        if (shed_history[i].epoch != epoch && shed_history[i].epoch != step_epoch) begin
          add_epoch = shed_history[i].epoch;
          add_count = shed_history[i].count;
        end
      end
      add_at = -1.0;
      foreach (shed_frames[i])
      if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE && shed_frames[i].frame.id[4:0] == add_epoch &&
          add_at < 0.0)
        add_at = shed_frames[i].at;
      check(add_epoch >= 0 && add_count == 0, "shed_step_confirm", $sformatf(
            "next epoch %0d with count %0d after the step", add_epoch, add_count));
      check(add_at > alert_end, "shed_step_add_after_all_on", $sformatf(
            "ACTIVE of the confirming commit at %0.1f us, all-on ended at %0.1f us",
            add_at / 1000.0,
            alert_end / 1000.0
            ));
    end
    shed_wait_frames(SHED_INTERVAL_FRAMES);
    shed_finish();
  endtask

  // Leader reset at the fewest active phases. The survivors lose SYNC and
  // enter fallback, and must follow again once the new leader pulls SYNC,
  // before its first commit switches. Each die's lock status is read every
  // frame by the frame monitor, which also sets the limit of each turn-on.
  function automatic bit shed_any_fallback(input int skip);
    for (int d = 0; d < DIES; d++)
      if (d != skip && die_rst_n[d] === 1'b1 && mode_count[d] > 0 &&
          mode_fallback[d][(mode_count[d]-1)%MODE_POLLS])
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic real shed_frames_since(input longint from, input longint to);
    return (from < 0 || to < 0) ? -1.0 : real'(to - from) / FRAME_CYCLES;
  endfunction

  function automatic bit shed_all_locked(input int skip);
    for (int d = 0; d < DIES; d++)
      if (d != skip && die_rst_n[d] === 1'b1 && die_state[d] == KVR_ST_RUN &&
          (mode_count[d] == 0 || !mode_locked[d][(mode_count[d]-1)%MODE_POLLS]))
        return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_shed_leader_reset();
    int old_leader, old_epoch, new_leader;
    bit committed, fell_back;
    longint limit, reset_cycle, leader_cycle, follow_cycle, locked_cycle, commit_cycle;
    logic [31:0] fault;
    shed_start(1'b1);
    shed_set_load(shed_low_amps * PHASES, shed_ramp_frames);
    shed_wait_frames(shed_ramp_frames);
    shed_wait_count(shed_low_count, 1'b1, "shed_down");
    shed_wait_frames(8);
    old_leader = leader_die;
    if (old_leader < 0 || shed_active_eff > shed_low_count) begin
      shed_finish();
      return;
    end
    old_epoch = shed_epoch[old_leader];

    shed_worst_error = -256;
    shed_uv_watch = 1'b1;
    while (apb_busy[old_leader]) #(1);
    apb_busy[old_leader] = 1'b1;
    $display("tb_stack: leader die %0d reset at count %0d, %0.1f us", old_leader, shed_active_eff,
             $realtime / 1000.0);
    reset_cycle = g_die[0].cycle;
    stack_transient = 1'b1;
    die_rst_n[old_leader] = 1'b0;
    wait_cycles(100);
    die_rst_n[old_leader] = 1'b1;
    apb_busy[old_leader]  = 1'b0;
    configure(old_leader);
    shed_program(1'b1);

    // a new leader, the survivors following it, and its first commit
    committed = 1'b0;
    fell_back = 1'b0;
    new_leader = -1;
    leader_cycle = -1;
    follow_cycle = -1;
    locked_cycle = -1;
    commit_cycle = -1;
    limit = g_die[0].cycle + longint'(KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    while (!committed && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      if (shed_any_fallback(old_leader)) fell_back = 1'b1;
      if (leader_die >= 0 && leader_die != old_leader && leader_cycle < 0) begin
        leader_cycle = g_die[0].cycle;
        $display("tb_stack: die %0d leads from leader frame %0d", leader_die, leader_frames);
      end
      if (leader_cycle >= 0 && follow_cycle < 0 && !shed_any_fallback(old_leader))
        follow_cycle = g_die[0].cycle;
      if (follow_cycle >= 0 && locked_cycle < 0 && shed_all_locked(old_leader))
        locked_cycle = g_die[0].cycle;
      if (leader_die >= 0 && leader_die != old_leader && shed_epoch[leader_die] != old_epoch) begin
        committed  = 1'b1;
        new_leader = leader_die;
        for (int d = 0; d < DIES; d++)
        if (d != old_leader && die_state[d] == KVR_ST_RUN &&
            (shed_epoch[d] != shed_epoch[new_leader] || shed_leader_index[d] != die_index[new_leader]))
          committed = 1'b0;
        if (committed) commit_cycle = g_die[0].cycle;
      end
    end
    check(committed, "new_leader_commits", $sformatf(
          "leader die %0d, reset die %0d", leader_die, old_leader));
    report("shed_leader_reset_fallback_seen", fell_back);
    // frames from the reset to each step, -1 for a step not seen
    report("shed_leader_reset_new_leader_frames", shed_frames_since(reset_cycle, leader_cycle));
    report("shed_leader_reset_following_frames", shed_frames_since(reset_cycle, follow_cycle));
    report("shed_leader_reset_locked_frames", shed_frames_since(reset_cycle, locked_cycle));
    report("shed_leader_reset_commit_frames", shed_frames_since(reset_cycle, commit_cycle));
    // The new leader's first CONFIG follows its win, and every follower
    // leaves fallback at the frame start after it.
    check(leader_cycle >= 0 && follow_cycle >= 0 &&
          follow_cycle - leader_cycle <= SHED_INTERVAL_FRAMES * FRAME_CYCLES,
          "followers_leave_fallback", $sformatf(
          "no survivor in fallback %0.0f frames after the new leader is seen",
          shed_frames_since(leader_cycle, follow_cycle)));
    check(locked_cycle >= 0, "followers_lock_new_leader",
          "every survivor reads LOCKED before the new leader's first switch");
    check(follow_cycle >= 0 && (commit_cycle < 0 || follow_cycle < commit_cycle),
          "followers_follow_new_leader", $sformatf(
          "no survivor in fallback from %0.0f frames after the reset, the new leader's first switch seen at %0.0f",
          shed_frames_since(reset_cycle, follow_cycle), shed_frames_since(reset_cycle, commit_cycle)));
    wait_cycles(4 * FRAME_CYCLES);
    shed_uv_watch = 1'b0;
    measure("shed_leader_reset_worst_error_lsb", shed_worst_error, SHED_UV_LIMIT - 1);
    for (int d = 0; d < DIES; d++)
      if (d != old_leader) begin
        read_reg(d, KVR_REG_FAULT, fault);
        check(!fault[KVR_FAULT_UV_BIT], $sformatf("die%0d_no_uv", d), $sformatf(
              "FAULT 0x%08h", fault));
      end
    stack_transient = 1'b0;
    shed_wait_frames(16);
    shed_finish();
  endtask

  // A follower reset under load, and its phases back once it has reported.
  task automatic run_shed_dropout();
    int victim, full, old_epoch;
    bit dropped, back;
    longint limit;
    real report_at, add_at;
    shed_start(1'b1);
    full   = shed_live_total;
    victim = -1;
    for (int d = DIES - 1; d >= 0 && victim < 0; d--)
      if (die_state[d] == KVR_ST_RUN && !die_leader[d]) victim = d;
    if (victim < 0) begin
      check(1'b0, "dropout_follower", "no follower in RUN");
      shed_finish();
      return;
    end
    old_epoch = shed_epoch[victim];
    while (apb_busy[victim]) #(1);
    apb_busy[victim] = 1'b1;
    $display("tb_stack: follower die %0d reset at %0.1f us", victim, $realtime / 1000.0);
    stack_transient   = 1'b1;
    die_rst_n[victim] = 1'b0;
    wait_cycles(100);
    die_rst_n[victim] = 1'b1;
    apb_busy[victim]  = 1'b0;
    configure(victim);
    shed_program(1'b1);

    // drop commit
    dropped = 1'b0;
    limit   = g_die[0].cycle + longint'(KVR_COMMIT_LEAD + 6 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    while (!dropped && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      dropped = leader_die >= 0 && shed_epoch[leader_die] != old_epoch;
    end
    check(dropped, "dropout_commit", "the survivors switch to a configuration without the die");

    // rejoin
    back = 1'b0;
    limit = g_die[0].cycle + longint'(2 * KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    while (!back && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      back = die_state[victim] == KVR_ST_RUN && die_active[victim] == shed_live(victim) &&
          shed_live(victim) != 0;
    end
    stack_transient = 1'b0;
    check(back, "dropout_rejoined", $sformatf("%s", die_line(victim)));
    shed_wait_frames(4);
    check(shed_complete && shed_active_eff == full, "dropout_full_set", $sformatf(
          "count %0d of %0d", shed_active_eff, full));
    report_at = -1.0;
    add_at = -1.0;
    foreach (shed_frames[i]) begin
      if (shed_frames[i].frame.ftype == KVR_FT_REPORT && shed_frames[i].frame.id[7:5] == die_index[victim]
          && report_at < 0.0)
        report_at = shed_frames[i].at;
      if (shed_frames[i].frame.ftype == KVR_FT_ACTIVE &&
          shed_frames[i].frame.id[4:0] == shed_epoch[victim])
        add_at = shed_frames[i].at;
    end
    check(report_at >= 0.0 && add_at > report_at, "dropout_add_after_report", $sformatf(
          "REPORT at %0.1f us, ACTIVE of the add at %0.1f us", report_at / 1000.0, add_at / 1000.0
          ));
    shed_wait_frames(SHED_INTERVAL_FRAMES);
    shed_finish();
  endtask

  // A phase whose OC fault latches leaves the set like a dropout.
  task automatic run_shed_oc();
    int victim, phase, first, old_epoch, full, frames, oc_count;
    bit latched, removed;
    longint limit;
    logic [31:0] fault, counts;
    for (int g = 0; g < PHASES; g++) begin
      shed_stage_gain[g]   = 1.0;
      shed_forced_sense[g] = -1;
    end
    shed_sense_override = 1'b1;
    shed_start(1'b1);
    full   = shed_live_total;
    victim = -1;
    phase  = -1;
    // an active phase, so that the commit that removes it changes the set
    for (int d = DIES - 1; d >= 0 && victim < 0; d--)
      if (die_state[d] == KVR_ST_RUN && !die_leader[d] && |die_active[d]) victim = d;
    if (victim < 0) begin
      check(1'b0, "oc_follower", "no follower in RUN with an active phase");
      shed_finish();
      return;
    end
    first = $urandom_range(P - 1);
    for (int k = 0; k < P && phase < 0; k++)
      if (die_active[victim][(first+k)%P]) phase = (first + k) % P;
    old_epoch = shed_epoch[victim];
    $display("tb_stack: phase %0d of die %0d senses code %0d from %0.1f us", phase, victim,
             SHED_OC_CODE, $realtime / 1000.0);
    // Every sample over the limit is an event, on or off time, and a frame
    // holds at least 8 samples, so the fault latches at the OC count's
    // frame start after the first event. One more frame covers the frame
    // in progress when the code is forced, and one the poll.
    read_reg(victim, KVR_REG_PROT_COUNT, counts);
    oc_count = counts[KVR_PROT_COUNT_OC_LSB+:KVR_PROT_COUNT_OC_W];
    if (oc_count == 0) oc_count = 1;
    stack_transient = 1'b1;
    shed_forced_sense[victim*P+phase] = SHED_OC_CODE;
    latched = 1'b0;
    frames = 0;
    limit = g_die[0].cycle + 32 * FRAME_CYCLES;
    while (!latched && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      frames++;
      read_reg(victim, KVR_REG_FAULT, fault);
      latched = fault[KVR_FAULT_OC_LSB+phase];
    end
    check(latched, "oc_latched", $sformatf("FAULT 0x%08h", fault));
    report("oc_frames_to_latch", frames);
    check(latched && frames <= oc_count + 2, "oc_latched_in_count", $sformatf(
          "latched after %0d frames with the OC count at %0d", frames, oc_count));
    shed_removed[victim][phase] = 1'b1;
    shed_forced_sense[victim*P+phase] = -1;

    removed = 1'b0;
    limit = g_die[0].cycle + longint'(KVR_COMMIT_LEAD + 6 * SHED_INTERVAL_FRAMES) * FRAME_CYCLES;
    while (!removed && g_die[0].cycle < limit) begin
      wait_cycles(FRAME_CYCLES);
      removed = leader_die >= 0 && shed_epoch[leader_die] != old_epoch &&
          shed_epoch[victim] == shed_epoch[leader_die] && !die_active[victim][phase];
    end
    stack_transient = 1'b0;
    check(removed, "oc_phase_removed", $sformatf(
          "a commit without phase %0d of die %0d: %s", phase, victim, die_line(victim)));
    shed_wait_frames(4);
    check(shed_complete && shed_live_total == full - 1 && shed_active_eff == full - 1,
          "oc_rest_active", $sformatf(
          "count %0d, %0d live, %0d before", shed_active_eff, shed_live_total, full));
    check(die_pwm[2*(victim*P+phase)+:2] === KVR_PWM_TRI, "oc_phase_tristate", $sformatf(
          "pins %b", die_pwm[2*(victim*P+phase)+:2]));
    shed_wait_frames(SHED_INTERVAL_FRAMES);
    shed_finish();
  endtask

  // Current share with stage gain mismatch, inductance spread and ADC
  // offsets. The figure is the largest difference between two dies' mean
  // phase currents over shed_share_frames frames in steady state.
  task automatic run_shed_share_accuracy();
    real sum[PHASES], die_mean[DIES], spread, phase_spread, low, high, stated;
    longint samples, limit;
    logic [31:0] ki, share;
    int gain;
    for (int g = 0; g < PHASES; g++) begin
      shed_stage_gain[g] = 1.0 + shed_gain_spread * (real'($urandom_range(2000)) / 1000.0 - 1.0);
      shed_forced_sense[g] = -1;
      sum[g] = 0.0;
    end
    for (int d = 0; d < DIES; d++)
      $display(
          "tb_stack: die %0d ADC offset %0.2f LSB, stage gains %s",
          d,
          shed_adc_offset(
              d
          ) / ADC_LSB,
          shed_gains_line(
              d
          )
      );
    shed_sense_override = shed_gain_spread > 0.0;
    shed_start(1'b0);
    shed_wait_frames(6 * SHED_INTERVAL_FRAMES);

    samples = 0;
    limit   = g_die[0].cycle + longint'(shed_share_frames) * FRAME_CYCLES;
    while (g_die[0].cycle < limit) begin
      #(7.1);
      for (int g = 0; g < PHASES; g++) sum[g] += u_plant.current[g];
      samples++;
    end
    spread = 0.0;
    phase_spread = 0.0;
    for (int d = 0; d < DIES; d++) begin
      die_mean[d] = 0.0;
      low = 1.0e9;
      high = -1.0e9;
      for (int p = 0; p < P; p++) begin
        real mean;
        mean = sum[d*P+p] / samples;
        die_mean[d] += mean / P;
        if (mean < low) low = mean;
        if (mean > high) high = mean;
      end
      if (high - low > phase_spread) phase_spread = high - low;
      $display("tb_stack: die %0d mean phase current %0.3f A, phases %0.3f to %0.3f A", d,
               die_mean[d], low, high);
    end
    for (int a = 0; a < DIES; a++)
      for (int b = 0; b < DIES; b++)
        if (die_mean[a] - die_mean[b] > spread) spread = die_mean[a] - die_mean[b];
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] fault;
      read_reg(d, KVR_REG_FAULT, fault);
      check(fault == 0, $sformatf("die%0d_no_fault", d), $sformatf("FAULT 0x%08h", fault));
    end
    check(samples > 1000, "share_samples", $sformatf("%0d samples", samples));
    report("share_die_mean_spread_amps", spread);
    report("share_phase_spread_in_die_amps", phase_spread);

    // stated figure, from the programmed SHARE.GAIN and the load a phase
    // carries, whatever KI is
    read_reg(0, KVR_REG_KI, ki);
    read_reg(0, KVR_REG_SHARE, share);
    gain = share[KVR_SHARE_GAIN_LSB+:KVR_SHARE_GAIN_W];
    check(gain != 0, "share_gain_set", $sformatf("SHARE 0x%08h, KI %0d", share, ki));
    stated = (shed_share_limit >= 0.0) ? shed_share_limit : 64.0 / ((gain != 0) ? gain : 1) + 4.0 +
        2.0 * shed_gain_spread * shed_high_amps / SHED_AMPS_PER_CODE;
    measure("share_die_mean_spread_codes", spread / SHED_AMPS_PER_CODE, stated);
    shed_finish();
  endtask

  function automatic real shed_adc_offset(input int d);
    return shed_adc_pm1 ? ((d % 2 == 0) ? 1.0 : -1.0) * ADC_LSB : adc_offset_v[d];
  endfunction

  function automatic string shed_gains_line(input int d);
    string line;
    line = "";
    for (int p = 0; p < P; p++) line = {line, $sformatf(" %0.3f", shed_stage_gain[d*P+p])};
    return line;
  endfunction

  // DISPATCH
  task automatic run_shed_scenario(output bit handled);
    void'($value$plusargs("shed_drop=%d", shed_drop));
    void'($value$plusargs("shed_add=%d", shed_add));
    void'($value$plusargs("shed_dwell=%d", shed_dwell));
    void'($value$plusargs("shed_low_count=%d", shed_low_count));
    void'($value$plusargs("shed_ramp=%d", shed_ramp_frames));
    void'($value$plusargs("step_offset=%d", shed_step_offset));
    void'($value$plusargs("low_amps=%f", shed_low_amps));
    void'($value$plusargs("high_amps=%f", shed_high_amps));
    void'($value$plusargs("gain_spread=%f", shed_gain_spread));
    void'($value$plusargs("share_limit=%f", shed_share_limit));
    void'($value$plusargs("share_frames=%d", shed_share_frames));
    void'($value$plusargs("share_gain=%d", shed_share_gain));
    void'($value$plusargs("step_amps=%f", shed_step_amps));
    void'($value$plusargs("release_amps=%f", shed_release_amps));
    // The watchdog allows one commit with its dwell for every live phase in
    // each direction, unless the list sets it.
    if (!$test$plusargs("watchdog="))
      watchdog_cycles = g_die[0].cycle + longint'(4 * shed_ramp_frames + (2 * PHASES + 4) *
          (shed_dwell + KVR_COMMIT_LEAD + 8 * SHED_INTERVAL_FRAMES)) * FRAME_CYCLES;
    handled = 1'b1;
    case (scenario)
      "shed_ramp": run_shed_ramp();
      "shed_release": run_shed_release();
      "shed_step": run_shed_step();
      "shed_leader_reset": run_shed_leader_reset();
      "shed_dropout": run_shed_dropout();
      "shed_oc": run_shed_oc();
      "share_accuracy": run_shed_share_accuracy();
      default: handled = 1'b0;
    endcase
  endtask
