`timescale 1ns / 1fs
module tb_enum #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8,
    parameter DUTS = 1
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"

  localparam P = PHASES_PER_DIE;
  localparam real PERIOD_NS = 2.352941;
  localparam FRAME_CYCLES = 1152;
  localparam RING_CYCLES = 1152;  // one token hop
  localparam TOGGLE_CYCLES = 64;
  localparam LIMIT_CYCLES = 1500000;
  localparam SHARE_UNITS = 128;  // SHARE_INTERVAL in units of 256 cycles
  localparam SHARE_INTERVAL = SHARE_UNITS * 256;
  localparam SEARCH_CYCLES = 147510;  // worst permutation search at N = 32
  localparam COMMIT_LEAD = 672;  // frames, from the protocol specification

  // SCENARIOS
  localparam TEST_SINGLE = 0;
  localparam TEST_COMMON = 1;
  localparam TEST_STUCK_STARTER = 2;
  localparam TEST_STUCK_OTHER = 3;
  localparam TEST_RESET_MID = 4;
  localparam TEST_P1 = 5;
  localparam TEST_P2 = 6;
  localparam TEST_SINGLE_STUCK = 7;
  localparam TEST_P3 = 8;
  localparam TEST_P5 = 9;
  localparam TEST_P9 = 10;
  localparam TEST_DROP = 11;
  localparam TEST_ABSENT = 12;
  localparam TEST_P4 = 13;
  localparam TEST_GO_LOST = 14;
  localparam TEST_JOIN_FOLLOWER = 15;
  localparam TEST_JOIN_LEADER = 16;
  localparam TEST_JOIN_COLLIDE = 17;
  localparam TEST_MISMATCH = 18;
  localparam TEST_SHED = 19;
  localparam TEST_ACTIVE_LOST = 20;
  localparam TEST_JOIN_GO_LOST = 21;
  localparam TEST_P11 = 22;
  localparam TEST_P12 = 23;
  localparam TEST_P13 = 24;
  localparam TEST_P14 = 25;
  localparam TEST_OUTAGE = 26;
  localparam TEST_OWN_INDEX = 27;
  localparam TEST_PULL_CUT = 28;
  localparam TEST_LEADER_OUTAGE = 29;
  localparam TEST_LEADER_RETURN = 30;
  localparam TEST_TWINS = 31;
  localparam TEST_CLAIM_MISSED = 32;
  localparam TEST_SHED_FULL = 33;
  localparam TEST_RECOMMIT = 34;
  localparam TEST_UNKNOWN = -1;

  string scenario;
  int test;
  int dpwm_period;  // frame period of the timebase stand-in, cycles
  longint commit_cycles;

  function automatic int test_number(input string name);
    case (name)
      "single": return TEST_SINGLE;
      "common": return TEST_COMMON;
      "stuck_starter": return TEST_STUCK_STARTER;
      "stuck_other": return TEST_STUCK_OTHER;
      "reset_mid": return TEST_RESET_MID;
      "starter_reset": return TEST_P1;
      "late_contender": return TEST_P2;
      "single_stuck": return TEST_SINGLE_STUCK;
      "claim_lost": return TEST_P3;
      "two_leaders": return TEST_P5;
      "data_open": return TEST_P9;
      "drop": return TEST_DROP;
      "absent": return TEST_ABSENT;
      "commit_replaced": return TEST_P4;
      "go_lost": return TEST_GO_LOST;
      "join_follower": return TEST_JOIN_FOLLOWER;
      "join_leader": return TEST_JOIN_LEADER;
      "join_collide": return TEST_JOIN_COLLIDE;
      "checksum": return TEST_MISMATCH;
      "shed": return TEST_SHED;
      "active_lost": return TEST_ACTIVE_LOST;
      "join_go_lost": return TEST_JOIN_GO_LOST;
      "join_same_id": return TEST_P11;
      "join_same_id_lost": return TEST_P12;
      "table_lost": return TEST_P13;
      "grant_leader_reset": return TEST_P14;
      "outage": return TEST_OUTAGE;
      "own_index": return TEST_OWN_INDEX;
      "pull_cut": return TEST_PULL_CUT;
      "leader_outage": return TEST_LEADER_OUTAGE;
      "leader_return": return TEST_LEADER_RETURN;
      "twin_starters": return TEST_TWINS;
      "claim_missed": return TEST_CLAIM_MISSED;
      "shed_full": return TEST_SHED_FULL;
      "recommit": return TEST_RECOMMIT;
      default: return TEST_UNKNOWN;
    endcase
  endfunction

  // STIMULUS
  logic [DUTS-1:0] rst_n;
  logic [DUTS-1:0] clk;
  logic [DUTS-1:0] enable;
  logic [DUTS-1:0][P-1:0] phase_en;
  logic [DUTS-1:0][P-1:0] share_absent;
  logic [DUTS-1:0][P-1:0] phase_fault;
  logic [DUTS-1:0] rin_stuck;
  logic [DUTS-1:0] rin_stuck_level;
  logic [DUTS-1:0][DUTS-1:0] lose;
  logic isense_noise;
  real period[DUTS];
  real offset[DUTS];
  int seq_delay[DUTS];
  int charge_absent;  // phases the sequencer stand-in reports absent
  logic [15:0] lose_types;
  logic faults_on;  // a run-time fault has been injected
  logic [DUTS-1:0] share_stop;
  logic [DUTS-1:0] open_pin;
  logic bus_hold;
  logic drop_arm;
  logic [3:0] drop_type;
  int drop_sender;
  int drop_receiver;
  logic [23:0] drop_mask;
  logic [23:0] drop_value;
  logic drop_done;
  int sent_by[DUTS][16];
  int errors;
  int seed;
  logic lock_on;  // lock stand-in answers acquire, only in the join tests
  logic [DUTS-1:0] corrupt;  // change one table entry of the die once
  logic [DUTS-1:0] entry_write;  // the die writes its first entry absent once, as for an OC latch
  logic [DUTS-1:0] shed_req;
  logic [DUTS-1:0][5:0] shed_count;
  logic [DUTS-1:0] same_id;  // entropy forced so that the JOIN ids are equal
  logic [DUTS-1:0] twin_pool;  // entropy forced equal until the nonce is drawn
  logic twin_merge;
  logic twin_hold;  // the index properties wait for the void of the twin starters
  int void_frames;
  bit twins_seen;
  int twin_first;  // the two dies that share clock, reset and pool
  int twin_second;
  string twin_fault;  // none, enum_lost or reset
  logic grant_check;  // two joiners never hold one granted index
  logic [DUTS-1:0] lock_hold;  // lock stand-in held off
  logic [DUTS-1:0] mute;  // requests of the die kept out of arbitration
  logic [DUTS-1:0] cut;  // pull cut: nothing the die sends reaches the line, it still receives
  logic [DUTS-1:0] own_fail;
  logic [DUTS-1:0] spoof;  // the SHARE stand-in sends with spoof_index
  int spoof_index;
  logic watch_on;  // fail on a second JOIN that answers a GRANT of another
  int watch_die;
  logic [7:0] watch_id;  // id of the JOIN lost at the leader
  logic two_starters = 1'b0;  // two dies in RING with the leader flag at once
  int full_at[DUTS];  // frame begun by the die's next full switch, -1 for none
  logic [5:0] full_phases;  // N of the full set

  // DUT SIGNALS
  logic [DUTS-1:0] tx_req;
  logic [DUTS-1:0][3:0] tx_type;
  logic [DUTS-1:0][7:0] tx_id;
  logic [DUTS-1:0][23:0] tx_payload;
  logic [DUTS-1:0] tx_done;
  logic [DUTS-1:0] rx_valid;
  logic [DUTS-1:0][3:0] rx_type;
  logic [DUTS-1:0][7:0] rx_id;
  logic [DUTS-1:0][23:0] rx_payload;
  logic [DUTS-1:0] rx_own;
  logic [DUTS-1:0] rin_sync;
  logic [DUTS-1:0] ring_toggle;
  logic [DUTS-1:0] ring_req;
  logic [DUTS-1:0][7:0] ring_id;
  logic [DUTS-1:0][23:0] ring_payload;
  logic [DUTS-1:0] ring_done;
  logic [DUTS-1:0] ring_rx_valid;
  logic [DUTS-1:0][7:0] ring_rx_id;
  logic [DUTS-1:0][23:0] ring_rx_payload;
  logic [DUTS-1:0] frame_start;
  logic [DUTS-1:0] frame_align;
  logic [DUTS-1:0] charge_start;
  logic [DUTS-1:0] charge_abort;
  int abort_count[DUTS];  // walks stopped by the die leaving CHARGE or START
  logic [DUTS-1:0] seq_done;
  logic [DUTS-1:0][2:0] state;
  logic [DUTS-1:0][2:0] index;
  logic [DUTS-1:0] index_valid;
  logic [DUTS-1:0] leader;
  logic [DUTS-1:0][3:0] dies;
  logic [DUTS-1:0][5:0] phases;
  logic [DUTS-1:0][4:0] first_phase;
  logic [DUTS-1:0][P-1:0] live_mask;
  logic [DUTS-1:0][P-1:0] active_mask;
  logic [DUTS-1:0][15:0] frame_num;
  logic [DUTS-1:0] run;
  logic [DUTS-1:0] softstart;
  logic [DUTS-1:0][4:0] epoch;
  logic [DUTS-1:0] cfg_start;
  logic [DUTS-1:0][MAX_DIES-1:0] cfg_members;
  logic [DUTS-1:0] cfg_switch;
  logic [DUTS-1:0][5:0] seq_phases;
  logic [DUTS-1:0][5:0] seq_next_phases;
  logic [DUTS-1:0] next_ready;
  logic [DUTS-1:0] acquire;
  logic [DUTS-1:0] locked;
  logic [DUTS-1:0][5:0] cfg_active;
  logic [DUTS-1:0][2:0] cfg_leader;
  logic [DUTS-1:0][17:0] cfg_ontime;
  logic [DUTS-1:0][5:0] active_count;
  logic [DUTS-1:0][MAX_DIES-1:0] members;
  logic [DUTS-1:0] commit_busy;
  logic [DUTS-1:0] cfg_cancel;
  logic [DUTS-1:0] exchange;
  logic [DUTS-1:0] shed_held;
  logic [DUTS-1:0] full_switch;
  logic [DUTS-1:0] on_full;  // full-set slots since the last full switch, no commit switch since
  int full_count[DUTS];  // full switches served at the die
  int cancel_count[DUTS];
  int cancel_frame[DUTS];  // frame number begun by the frame start of the last cancel
  int full_frame[DUTS];  // and of the last full switch
  int cfg_starts[DUTS];  // pending configurations taken
  int pending_f[DUTS];  // F of the last CONFIG a follower took
  logic [7:0] lead_config_id[DUTS];  // id of the leader's own last CONFIG
  logic [7:0] lead_acked[DUTS];  // indices whose ACK of that CONFIG the leader has
  logic [DUTS-1:0] lead_acks_full;  // every ACK in at the last frame start
  logic [DUTS-1:0] full_keep;  // every ACK in at the frame start before the last full switch
  logic [DUTS-1:0] full_ack_near;  // an ACK within a cycle of that frame start
  int go_count[DUTS];  // CONFIG frames with GO delivered, own included
  logic [7:0] go_id[DUTS];  // and the id of the last
  int off_count[DUTS];  // falls of the active mask to 0 in RUN
  int epoch_frame[DUTS];  // frame in which the epoch last changed
  int held_errors[DUTS];  // cycles in which enum_shed_held_o differed from the rule
  logic [DUTS-1:0] sync_off;  // deaf leader, SYNC released
  longint join_time[DUTS];  // last cycle in JOIN
  logic [DUTS-1:0] table_send;
  logic [DUTS-1:0] joining;
  logic [DUTS-1:0] join_add;
  logic [DUTS-1:0][2:0] join_index;
  logic [DUTS-1:0][5:0] join_live;
  logic [DUTS-1:0] table_sent;
  logic [DUTS-1:0][7:0] table_sum;
  int active_rx[DUTS];  // ACTIVE frames delivered to each die
  int active_rx_count[DUTS];  // A of the last ACTIVE delivered
  int active_rx_epoch[DUTS];  // and its epoch
  int join_adds[DUTS];
  int cfg_active_seen[DUTS];
  int cfg_leader_seen[DUTS];
  int cfg_ontime_seen[DUTS];
  int switch_count[DUTS];
  int switch_frame[DUTS];
  int commit_count[DUTS];
  longint commit_time[DUTS];  // bus cycle of the last commit start as leader
  int commit_frame[DUTS];
  logic [MAX_DIES-1:0] commit_members[DUTS];
  longint off_time[DUTS];  // bus cycle the active mask last fell to 0 in RUN
  longint now;
  logic [DUTS-1:0][P*KVR_ISENSE_W-1:0] isense;
  logic [DUTS-1:0][P-1:0] isense_valid;
  int align_count[DUTS];
  int acquire_rises[DUTS];
  int nogo_checks[DUTS];  // frame starts of F checked on a die without GO
  int softstart_count[DUTS];
  int charge_count[DUTS];

  // REFERENCE CLOCK OF THE BUS MODEL
  logic bus_clk;
  initial begin
    bus_clk = 1'b0;
    forever #(PERIOD_NS / 2.0) bus_clk = ~bus_clk;
  end

  always @(posedge bus_clk) now <= now + 1;

  // CONFIG EPOCHS BY LEADER INDEX
  // Every epoch named by a CONFIG of each leader index, from the frames
  // handed to any receiver, and the bus cycle of the last one.
  logic [7:0][31:0] config_epochs;
  logic [7:0] config_go;
  longint config_time[8];
  int config_seen[DUTS];
  initial begin
    config_epochs = '0;
    config_go = '0;
    for (int i = 0; i < 8; i++) config_time[i] = -1;
    for (int d = 0; d < DUTS; d++) config_seen[d] = 0;
  end
  always @(posedge bus_clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (delivered[d] != config_seen[d]) begin
        config_seen[d] = delivered[d];
        if (last_type[d] == KVR_FT_CONFIG) begin
          config_epochs[last_id[d][7:5]][last_id[d][4:0]] = 1'b1;
          config_time[last_id[d][7:5]] = now;
          if (last_payload[d][23]) config_go[last_id[d][7:5]] = 1'b1;
        end
      end
    end
  end

  // SHARED TIMEBASE
  // Lock keeps every die's frame starts together, so the stand-in takes
  // them from one counter on the reference clock, restarted by any align.
  int   frame_count;
  logic frame_toggle;
  always @(posedge bus_clk) begin
    if (|(frame_align & rst_n) || frame_count == dpwm_period - 1) frame_count <= 0;
    else frame_count <= frame_count + 1;
    if (frame_count == dpwm_period - 1) frame_toggle <= ~frame_toggle;
  end

  logic bus_idle;
  logic bus_active;
  logic [DUTS-1:0] active_seen;
  int delivered[DUTS];
  logic [3:0] last_type[DUTS];
  logic [7:0] last_id[DUTS];
  logic [23:0] last_payload[DUTS];
  logic last_own[DUTS];
  int done_count[3*DUTS];
  logic [DUTS-1:0] table_req;
  logic [DUTS-1:0][3:0] table_type;
  logic [DUTS-1:0][7:0] table_id;
  logic [DUTS-1:0][23:0] table_payload;
  logic [DUTS-1:0] share_req;
  logic [DUTS-1:0][3:0] share_type;
  logic [DUTS-1:0][7:0] share_id;
  logic [DUTS-1:0][23:0] share_payload;
  int first_claim_sender;
  int frames_sent;

  tb_enum_bus #(
      .DUTS(DUTS),
      .REQS(3 * DUTS),
      .FRAME_CYCLES(FRAME_CYCLES)
  ) u_bus (
      .clk               (bus_clk),
      .tx_req            ({table_req & rst_n & ~cut, share_req & rst_n & ~cut,
                           tx_req & rst_n & ~mute & ~cut}),
      .tx_type           ({table_type, share_type, tx_type}),
      .tx_id             ({table_id, share_id, tx_id}),
      .tx_payload        ({table_payload, share_payload, tx_payload}),
      .lose              (lose),
      .lose_types        (lose_types),
      .open_pin          (open_pin),
      .hold              (bus_hold),
      .merge             (twin_merge),
      .drop_arm          (drop_arm),
      .drop_type         (drop_type),
      .drop_sender       (drop_sender),
      .drop_receiver     (drop_receiver),
      .drop_mask         (drop_mask),
      .drop_value        (drop_value),
      .drop_done         (drop_done),
      .sent_by           (sent_by),
      .bus_idle          (bus_idle),
      .bus_active        (bus_active),
      .active_seen       (active_seen),
      .delivered         (delivered),
      .last_type         (last_type),
      .last_id           (last_id),
      .last_payload      (last_payload),
      .last_own          (last_own),
      .done_count        (done_count),
      .first_claim_sender(first_claim_sender),
      .frames_sent       (frames_sent)
  );

  // TWIN STARTERS
  int frames_counted = 0;
  int hold_release = 0;
  always @(posedge bus_clk) begin
    int starters;
    if (frames_sent != frames_counted) begin
      frames_counted = frames_sent;
      if (u_bus.best[35:32] == KVR_FT_ENUM && u_bus.best[23:20] == 4'd0) begin
        void_frames++;
        hold_release = 100;
      end
    end
    // the dies take the void a few cycles after the bus delivers it
    if (hold_release > 0) begin
      hold_release--;
      if (hold_release == 0) twin_hold = 1'b0;
    end
    starters = 0;
    for (int d = 0; d < DUTS; d++) if (state[d] == KVR_ST_RING && leader[d]) starters++;
    if (starters > 1) twins_seen = 1'b1;
  end

  // RING, die i drives the RIN of die i + 1
  int token_sent[DUTS];
  logic [7:0] token_id[DUTS];
  logic [23:0] token_payload[DUTS];
  logic [DUTS-1:0] rout_level;

  for (genvar d = 0; d < DUTS; d++) begin : g_die
    localparam int UP = (d + DUTS - 1) % DUTS;

    initial begin
      #(offset[d]);
      clk[d] = 1'b0;
      forever begin
        #(period[d] / 2.0) clk[d] = ~clk[d];
      end
    end

    // ROUT toggles while listening and stays put while a token is sent
    int toggle_count;
    int ring_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        rout_level[d] <= 1'b1;
        toggle_count <= 0;
        ring_count <= 0;
        ring_done[d] <= 1'b0;
      end else begin
        ring_done[d] <= 1'b0;
        if (ring_req[d] && !ring_done[d]) begin
          ring_count <= ring_count + 1;
          if (ring_count == RING_CYCLES - 1) begin
            ring_count   <= 0;
            ring_done[d] <= 1'b1;
            token_id[d] = ring_id[d];
            token_payload[d] = ring_payload[d];
            token_sent[d]++;
          end
        end else if (ring_toggle[d]) begin
          toggle_count <= toggle_count + 1;
          if (toggle_count == TOGGLE_CYCLES - 1) begin
            toggle_count  <= 0;
            rout_level[d] <= ~rout_level[d];
          end
        end
      end
    end

    // RIN through a two-flop synchronizer, or held by a stuck pin
    logic rin_meta;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        rin_meta <= 1'b1;
        rin_sync[d] <= 1'b1;
      end else begin
        rin_meta <= rin_stuck[d] ? rin_stuck_level[d] : rout_level[UP];
        rin_sync[d] <= rin_meta;
      end
    end

    // token delivery to this die, lost behind a stuck pin
    int token_seen;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        token_seen <= token_sent[UP];
        ring_rx_valid[d] <= 1'b0;
        ring_rx_id[d] <= '0;
        ring_rx_payload[d] <= '0;
      end else begin
        ring_rx_valid[d] <= 1'b0;
        if (token_seen != token_sent[UP]) begin
          token_seen <= token_sent[UP];
          if (!rin_stuck[d]) begin
            ring_rx_valid[d] <= 1'b1;
            ring_rx_id[d] <= token_id[UP];
            ring_rx_payload[d] <= token_payload[UP];
          end
        end
      end
    end

    // bus frames in this die's clock
    int frame_seen;
    int done_seen;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        frame_seen <= delivered[d];
        done_seen <= done_count[d];
        rx_valid[d] <= 1'b0;
        rx_type[d] <= '0;
        rx_id[d] <= '0;
        rx_payload[d] <= '0;
        rx_own[d] <= 1'b0;
        tx_done[d] <= 1'b0;
      end else begin
        rx_valid[d] <= 1'b0;
        tx_done[d]  <= 1'b0;
        if (frame_seen != delivered[d]) begin
          frame_seen <= delivered[d];
          rx_valid[d] <= 1'b1;
          rx_type[d] <= last_type[d];
          rx_id[d] <= last_id[d];
          rx_payload[d] <= last_payload[d];
          rx_own[d] <= last_own[d];
        end
        if (done_seen != done_count[d]) begin
          done_seen  <= done_count[d];
          tx_done[d] <= 1'b1;
        end
      end
    end

    // SHARE heartbeat stand-in of a running die
    int share_count;
    int share_done_seen;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        share_count <= 0;
        share_done_seen <= done_count[DUTS+d];
        share_req[d] <= 1'b0;
        share_type[d] <= KVR_FT_SHARE;
        share_id[d] <= '0;
        share_payload[d] <= '0;
      end else begin
        if (share_done_seen != done_count[DUTS+d]) begin
          share_done_seen <= done_count[DUTS+d];
          share_req[d] <= 1'b0;
        end else if (!run[d]) begin
          share_req[d] <= 1'b0;
        end
        if (run[d]) begin
          share_count <= (share_count == SHARE_INTERVAL - 1) ? 0 : share_count + 1;
          if (share_count == SHARE_INTERVAL - 1 && !share_req[d] && !share_stop[d]) begin
            share_req[d] <= 1'b1;
            share_id[d]  <= {spoof[d] ? 3'(spoof_index) : index[d], epoch[d]};
          end
        end
      end
    end

    // A frame of a die whose pull is cut fails to read back once a frame time.
    int fail_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        fail_count  <= 0;
        own_fail[d] <= 1'b0;
      end else begin
        own_fail[d] <= 1'b0;
        if (cut[d] && (tx_req[d] || share_req[d] || table_req[d])) begin
          fail_count <= (fail_count == FRAME_CYCLES - 1) ? 0 : fail_count + 1;
          own_fail[d] <= fail_count == FRAME_CYCLES - 1;
        end
      end
    end

    // sequencer stand-in, done a fixed time after each charge start, and
    // ready with the next configuration a worst-case search after its start
    int seq_count;
    int next_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        seq_done[d] <= 1'b0;
        seq_count <= 0;
        seq_phases[d] <= '0;
        next_ready[d] <= 1'b0;
        next_count <= 0;
        seq_next_phases[d] <= '0;
      end else begin
        if (charge_start[d]) begin
          seq_done[d] <= 1'b0;
          seq_count <= seq_delay[d];
          seq_phases[d] <= phases[d] - 6'(charge_absent);
        end else if (charge_abort[d] && seq_count > 0) begin
          seq_count <= 0;
          abort_count[d]++;
        end else if (seq_count > 1) begin
          seq_count <= seq_count - 1;
        end else if (seq_count == 1) begin
          seq_count   <= 0;
          seq_done[d] <= 1'b1;
        end
        if (cfg_start[d]) begin
          next_ready[d] <= 1'b0;
          next_count <= SEARCH_CYCLES;
          seq_next_phases[d] <= 6'(members_phases(cfg_members[d]));
        end else if (next_count > 1) begin
          next_count <= next_count - 1;
        end else if (next_count == 1) begin
          next_count <= 0;
          next_ready[d] <= 1'b1;
        end
      end
    end

    // charge-time table of the sequencer stand-in, the leader's TABLE
    // sender and the join add
    int tbl_owner[32];
    int tbl_time[32];
    int tbl_len;
    int send_next;  // next entry to send, -1 when idle
    int table_done_seen;
    logic corrupted;
    logic entry_written;
    logic joining_prev;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        corrupted <= 1'b0;
        entry_written <= 1'b0;
        joining_prev <= 1'b0;
        tbl_len <= 0;
        send_next <= -1;
        table_done_seen <= done_count[2*DUTS+d];
        table_req[d] <= 1'b0;
        table_type[d] <= KVR_FT_TABLE;
        table_id[d] <= '0;
        table_payload[d] <= '0;
        table_sent[d] <= 1'b0;
        join_adds[d] <= 0;
      end else begin
        table_sent[d] <= 1'b0;
        // every die builds the same table at START, one entry per live phase
        if (softstart[d]) begin
          automatic int total = 0;
          for (int e = 0; e < DUTS; e++) begin
            if (!index_valid[e]) continue;
            for (int k = 0; k < live_count(e); k++) begin
              tbl_owner[int'(first_phase[e])+k] <= int'(index[e]);
              tbl_time[int'(first_phase[e])+k]  <= 1000 + 13 * (int'(first_phase[e]) + k);
            end
            total += live_count(e);
          end
          tbl_len <= total;
        end
        joining_prev <= joining[d];
        if (joining[d] && !joining_prev) tbl_len <= 0;
        if (corrupt[d] && !corrupted) begin
          corrupted   <= 1'b1;
          tbl_time[0] <= tbl_time[0] + 1;
        end
        if (rx_valid[d] && rx_type[d] == KVR_FT_TABLE && (run[d] || joining[d])) begin
          tbl_owner[rx_payload[d][23:19]] <= int'(rx_id[d][7:5]);
          tbl_time[rx_payload[d][23:19]]  <= int'(rx_payload[d][18:1]);
          if (rx_payload[d][0]) tbl_len <= int'(rx_payload[d][23:19]) + 1;
        end
        if (join_add[d]) begin
          join_adds[d] <= join_adds[d] + 1;
          for (int k = 0; k < 32; k++) begin
            if (k >= tbl_len && k < tbl_len + int'(join_live[d])) begin
              tbl_owner[k] <= int'(join_index[d]);
              tbl_time[k]  <= 1500;
            end
          end
          tbl_len <= tbl_len + int'(join_live[d]);
        end
        if (table_done_seen != done_count[2*DUTS+d]) begin
          table_done_seen <= done_count[2*DUTS+d];
          table_req[d] <= 1'b0;
          if (send_next >= tbl_len) begin
            send_next <= -1;
            table_sent[d] <= 1'b1;
          end
        end else if (table_send[d]) begin
          send_next <= 0;
        end else if (entry_write[d] && !entry_written && !table_req[d] && send_next < 0) begin
          entry_written <= 1'b1;
          table_req[d] <= 1'b1;
          table_id[d] <= {index[d], epoch[d]};
          table_payload[d] <= {first_phase[d], KVR_CHARGE_ABSENT, 1'b0};
        end else if (send_next >= 0 && send_next < tbl_len && !table_req[d] && !join_add[d]) begin
          table_req[d] <= 1'b1;
          table_id[d] <= {3'(tbl_owner[send_next]), epoch[d]};
          table_payload[d] <= {5'(send_next), 18'(tbl_time[send_next]), send_next == tbl_len - 1};
          send_next <= send_next + 1;
        end
      end
    end

    // checksum of the table, one cycle behind it
    always @(posedge clk[d]) begin
      int sum;
      sum = 0;
      for (int k = 0; k < tbl_len; k++) sum += tbl_owner[k] * 37 + tbl_time[k] + k * 11;
      table_sum[d] <= 8'(sum);
    end

    // lock stand-in, locked eight frames after acquire
    int lock_frames;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        lock_frames <= 0;
        locked[d]   <= 1'b0;
      end else if (lock_on && acquire[d] && frame_start[d] && !lock_hold[d]) begin
        lock_frames <= lock_frames + 1;
        if (lock_frames >= 7) locked[d] <= 1'b1;
      end
    end

    // ACTIVE frames delivered, and the pending ACTIVE fields at each start
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        active_rx[d] <= 0;
      end else begin
        if (rx_valid[d] && !rx_own[d] && rx_type[d] == KVR_FT_ACTIVE) begin
          active_rx[d] <= active_rx[d] + 1;
          active_rx_count[d] <= int'(rx_payload[d][KVR_PL_ACTIVE_COUNT_LSB+:6]);
          active_rx_epoch[d] <= int'(rx_id[d][4:0]);
        end
        if (cfg_start[d]) begin
          cfg_active_seen[d] <= int'(cfg_active[d]);
          cfg_leader_seen[d] <= int'(cfg_leader[d]);
          cfg_ontime_seen[d] <= int'(cfg_ontime[d]);
        end
      end
    end

    // SYNC release of a deaf leader
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        join_time[d] <= -1;
      end else begin
        if (state[d] == KVR_ST_JOIN) join_time[d] <= now;
        if (sync_off[d] && !(leader[d] && run[d]))
          fail($sformatf("die %0d releases SYNC but does not lead", d));
        if (sync_off[d] && active_mask[d] != '0)
          fail($sformatf("die %0d switches with SYNC off", d));
      end
    end

    // switches, commits and tri-states seen at this die
    logic [P-1:0] active_prev;
    logic [4:0] epoch_prev;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        switch_count[d] <= 0;
        commit_count[d] <= 0;
        active_prev <= '0;
        off_count[d] <= 0;
        epoch_prev <= '0;
        epoch_frame[d] <= -1;
      end else begin
        active_prev <= active_mask[d];
        epoch_prev  <= epoch[d];
        if (epoch[d] != epoch_prev) epoch_frame[d] <= int'(frame_num[d]);
        if (frame_start[d] && cfg_switch[d]) begin
          switch_count[d] <= switch_count[d] + 1;
          switch_frame[d] <= int'(frame_num[d]) + 1;
          $display("%0t die %0d: switch to frame %0d", $time, d, frame_num[d] + 1);
          if (!next_ready[d]) fail($sformatf("die %0d switched before its permutation", d));
        end
        if (cfg_start[d]) begin
          $display("%0t die %0d: pending configuration, members %b", $time, d, cfg_members[d]);
          if (leader[d]) begin
            commit_count[d] <= commit_count[d] + 1;
            commit_time[d] <= now;
            commit_frame[d] <= int'(frame_num[d]);
            commit_members[d] <= cfg_members[d];
          end
        end
        if (run[d] && active_mask[d] == '0 && active_prev != '0) begin
          off_time[d]  <= now;
          off_count[d] <= off_count[d] + 1;
          $display("%0t die %0d: phases tri-stated", $time, d);
        end
      end
    end

    // LIVE MASK IN JOIN
    // In JOIN the live mask is 0, except while the die holds a grant and in
    // the cycle after its switch.
    logic join_switched;
    logic join_masked;  // reported once for each time it happens
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        join_switched <= 1'b0;
        join_masked   <= 1'b0;
      end else begin
        join_switched <= joining[d] && frame_start[d] && cfg_switch[d];
        join_masked   <= state[d] == KVR_ST_JOIN && !joining[d] && !join_switched &&
            (live_mask[d] != '0 || active_mask[d] != '0);
        if (state[d] == KVR_ST_JOIN && !joining[d] && !join_switched &&
            (live_mask[d] != '0 || active_mask[d] != '0) && !join_masked)
          fail($sformatf(
               "die %0d in JOIN with live mask %b, active mask %b", d, live_mask[d], active_mask[d]
               ));
      end
    end

    // ACQUIRE
    // Acquire stays high until the die is in RUN, which enables SYNC at the
    // lock unit.
    logic acquire_prev;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        acquire_prev <= 1'b0;
      end else begin
        acquire_prev <= acquire[d];
        if (acquire_prev && !acquire[d] && state[d] != KVR_ST_RUN)
          fail($sformatf("die %0d dropped acquire in state %0d", d, state[d]));
        if (acquire[d] && !acquire_prev) acquire_rises[d]++;
      end
    end

    // CONFIG WITHOUT GO
    // A follower that holds a CONFIG without its GO tri-states in the frame
    // start cycle that begins F, so no phase turns on in F. F is decoded
    // from the CONFIG as the next frame number after the delivery with
    // F[9:3] from the payload.
    logic nogo_held;
    logic nogo_go;
    logic [7:0] nogo_id;
    logic [15:0] nogo_f;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        nogo_held <= 1'b0;
        nogo_go <= 1'b0;
        nogo_id <= '0;
        nogo_f <= '0;
      end else begin
        if (cfg_start[d] && !leader[d] && rx_type[d] == KVR_FT_CONFIG) begin
          logic [15:0] low;
          logic [15:0] ahead;
          low   = {frame_num[d][15:10], rx_payload[d][KVR_PL_CONFIG_FRAME_LSB+:7], 3'b000};
          ahead = low - frame_num[d];
          nogo_held <= 1'b1;
          nogo_go <= 1'b0;
          nogo_id <= rx_id[d];
          nogo_f <= (ahead[15] || ahead == 16'd0) ? low + 16'd1024 : low;
        end
        if (rx_valid[d] && !rx_own[d] && rx_type[d] == KVR_FT_CONFIG &&
            rx_payload[d][KVR_PL_CONFIG_GO] && rx_id[d] == nogo_id)
          nogo_go <= 1'b1;
        if (nogo_held && frame_start[d] && frame_num[d] + 16'd1 == nogo_f) begin
          nogo_held <= 1'b0;
          if (!nogo_go && run[d]) begin
            nogo_checks[d]++;
            if (active_mask[d] != '0)
              fail($sformatf(
                   "die %0d without GO has phases on at the frame start of F %0d", d, nogo_f));
          end
        end
        if (state[d] != KVR_ST_RUN && !joining[d]) nogo_held <= 1'b0;
        if (cfg_cancel[d]) nogo_held <= 1'b0;
      end
    end

    // LOCK STAND-IN OF THE FULL SWITCH
    // The test names the frame that each die's full switch begins, so the
    // dies can switch at one frame start or a frame apart.
    assign full_switch[d] = frame_start[d] && run[d] && full_at[d] == int'(frame_num[d]) + 1;

    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        full_count[d] <= 0;
        cancel_count[d] <= 0;
        cfg_starts[d] <= 0;
        on_full[d] <= 1'b0;
      end else begin
        if (full_switch[d]) begin
          full_count[d] <= full_count[d] + 1;
          full_frame[d] <= int'(frame_num[d]) + 1;
          on_full[d] <= 1'b1;
        end else if (frame_start[d] && cfg_switch[d]) begin
          on_full[d] <= 1'b0;
        end
        if (cfg_cancel[d]) begin
          cancel_count[d] <= cancel_count[d] + 1;
          cancel_frame[d] <= int'(frame_num[d]) + 1;
          if (!full_switch[d])
            fail($sformatf("die %0d cancels a commit away from a full switch", d));
        end
        if (cfg_start[d]) cfg_starts[d] <= cfg_starts[d] + 1;
        if (cfg_start[d] && !leader[d] && rx_type[d] == KVR_FT_CONFIG)
          pending_f[d] <= config_f(frame_num[d], rx_payload[d]);
      end
    end

    // LEADER'S ACKS AND THE GO
    // The leader keeps its own shed commit at a full switch only if every
    // ACK was in at its frame start before the switch. An ACK delivered
    // within a cycle of that frame start leaves the rule undecided, and the
    // test reports it as a scenario not reached.
    logic ack_prev;
    logic start_prev;
    logic ack_near;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        lead_config_id[d] <= '0;
        lead_acked[d] <= '0;
        lead_acks_full[d] <= 1'b0;
        full_keep[d] <= 1'b0;
        full_ack_near[d] <= 1'b0;
        go_count[d] <= 0;
        go_id[d] <= '0;
        ack_prev <= 1'b0;
        start_prev <= 1'b0;
        ack_near <= 1'b0;
      end else begin
        logic ack_now;
        ack_now = leader[d] && rx_valid[d] && !rx_own[d] && rx_type[d] == KVR_FT_ACK &&
            !rx_payload[d][KVR_PL_ACK_READD] &&
            rx_payload[d][KVR_PL_EPOCH_LSB+:5] == lead_config_id[d][4:0] &&
            rx_payload[d][KVR_PL_ACK_LEADER_LSB+:3] == index[d];
        if (cfg_start[d] && leader[d]) lead_acked[d] <= '0;
        if (rx_valid[d] && rx_own[d] && rx_type[d] == KVR_FT_CONFIG && leader[d] &&
            !rx_payload[d][KVR_PL_CONFIG_GO] && rx_id[d] != lead_config_id[d]) begin
          lead_config_id[d] <= rx_id[d];
          lead_acked[d] <= '0;
        end
        if (ack_now) lead_acked[d][rx_id[d][7:5]] <= 1'b1;
        if (rx_valid[d] && rx_type[d] == KVR_FT_CONFIG && rx_payload[d][KVR_PL_CONFIG_GO]) begin
          go_count[d] <= go_count[d] + 1;
          go_id[d] <= rx_id[d];
        end
        ack_prev   <= ack_now;
        start_prev <= frame_start[d];
        if (frame_start[d]) begin
          lead_acks_full[d] <= ((lead_acked[d] | 8'(index_bit(d))) & 8'(cfg_members[d])) ==
              8'(cfg_members[d]);
          ack_near <= ack_now || ack_prev;
        end else if (start_prev && ack_now) begin
          ack_near <= 1'b1;
        end
        if (full_switch[d]) begin
          full_keep[d] <= lead_acks_full[d];
          full_ack_near[d] <= ack_near || ack_now;
        end
      end
    end

    // PENDING SHED COMMIT
    // enum_shed_held_o follows a pending commit of the members in force with
    // A not 0, from its start to a full switch, its switch or its F. Each
    // edge may come a cycle either way, so the check skips the two cycles
    // after a frame start, a commit start or a change of enum_run_o.
    logic held_expected;
    int held_f;
    logic [1:0] held_event;
    logic run_prev;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        held_expected <= 1'b0;
        held_f <= -1;
        held_event <= '1;
        run_prev <= 1'b0;
        held_errors[d] <= 0;
      end else begin
        logic event_now;
        event_now = frame_start[d] || cfg_start[d] || run[d] != run_prev;
        run_prev <= run[d];
        held_event <= {held_event[0], event_now};
        if (!run[d]) begin
          held_expected <= 1'b0;
        end else if (cfg_start[d]) begin
          held_expected <= cfg_members[d] == members[d] && cfg_active[d] != '0;
          held_f <= (!leader[d] && rx_type[d] == KVR_FT_CONFIG) ?
              config_f(frame_num[d], rx_payload[d]) : -1;
        end else if (full_switch[d] ||
                     (frame_start[d] && (cfg_switch[d] || int'(frame_num[d]) + 1 == held_f))) begin
          held_expected <= 1'b0;
        end
        if (rx_valid[d] && rx_own[d] && rx_type[d] == KVR_FT_CONFIG && leader[d] && !cfg_start[d])
          held_f <= config_f(frame_num[d], rx_payload[d]);
        if (!event_now && held_event == '0 && shed_held[d] !== (run[d] && held_expected)) begin
          held_errors[d] <= held_errors[d] + 1;
          if (held_errors[d] < 4)
            fail($sformatf("die %0d enum_shed_held_o %b in frame %0d, expected %b", d,
                           shed_held[d], frame_num[d], run[d] && held_expected));
        end
      end
    end

    // frame starts from the shared timebase, and one at each align
    logic toggle_seen;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        toggle_seen <= frame_toggle;
        frame_start[d] <= 1'b1;
      end else begin
        toggle_seen <= frame_toggle;
        frame_start[d] <= frame_align[d] || (toggle_seen != frame_toggle);
      end
    end

    // current samples every 32 cycles
    int sample_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        sample_count <= 0;
        isense_valid[d] <= '0;
        isense[d] <= '0;
      end else begin
        sample_count <= (sample_count + 1) % 32;
        isense_valid[d] <= (sample_count == 0) ? '1 : '0;
        if (sample_count == 0 && isense_noise) isense[d] <= {P{10'($urandom_range(0, 7))}};
      end
    end

    // Twin starters share one pool, and so one backoff and one nonce.
    // The pool register is written at every falling edge, as for equal JOIN
    // ids below, because a force of it did not take in Verilator.
    always @(negedge clk[d]) begin
      if (twin_pool[d]) u_enum.u_start.u_entropy.entropy_lfsr_q = 32'h00c3_5a96;
    end

    // Equal low bits of the nonce drawn on entering JOIN give equal JOIN
    // ids, with different upper bits. The pool register is written again at
    // every falling edge, so every rising edge samples the chosen value. A
    // force of the register or of the join block's input port did not take
    // in Verilator.
    always @(negedge clk[d]) begin
      if (same_id[d]) u_enum.u_start.u_entropy.entropy_lfsr_q = 32'h000a_aa55 ^ (32'(d + 1) << 12);
    end

    always @(posedge clk[d]) begin
      if (rst_n[d] && ring_rx_valid[d])
        $display(
            "%0t ring: die %0d token id %02h payload %06h",
            $time,
            d,
            ring_rx_id[d],
            ring_rx_payload[d]
        );
      if (rst_n[d] && state[d] != $past(state[d]))
        $display("%0t die %0d: state %0d", $time, d, state[d]);
      if (rst_n[d] && run[d] && leader[d] != $past(leader[d]))
        $display("%0t die %0d: leader %0d", $time, d, leader[d]);
    end

    // pulse counts
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        align_count[d] <= 0;
        softstart_count[d] <= 0;
        charge_count[d] <= 0;
      end else begin
        align_count[d] <= align_count[d] + int'(frame_align[d]);
        softstart_count[d] <= softstart_count[d] + int'(softstart[d]);
        charge_count[d] <= charge_count[d] + int'(charge_start[d]);
      end
    end

    kvr_enum #(
        .PHASES_PER_DIE(P),
        .MAX_DIES      (MAX_DIES)
    ) u_enum (
        .clk                (clk[d]),
        .rst_n              (rst_n[d]),
        .enable_i           (enable[d]),
        .phase_en_i         (phase_en[d]),
        .share_absent_i     (share_absent[d]),
        .prot_phase_fault_i (phase_fault[d]),
        .isense_i           (isense[d]),
        .isense_valid_i     (isense_valid[d]),
        .rx_valid_i         (rx_valid[d]),
        .rx_type_i          (rx_type[d]),
        .rx_id_i            (rx_id[d]),
        .rx_payload_i       (rx_payload[d]),
        .rx_own_i           (rx_own[d]),
        .link_own_fail_i    (own_fail[d]),
        .link_bus_idle_i    (bus_idle || !active_seen[d]),
        .link_bus_active_i  (active_seen[d]),
        .tx_req_o           (tx_req[d]),
        .tx_type_o          (tx_type[d]),
        .tx_id_o            (tx_id[d]),
        .tx_payload_o       (tx_payload[d]),
        .tx_done_i          (tx_done[d]),
        .rin_sync_i         (rin_sync[d]),
        .ring_toggle_o      (ring_toggle[d]),
        .ring_tx_req_o      (ring_req[d]),
        .ring_tx_id_o       (ring_id[d]),
        .ring_tx_payload_o  (ring_payload[d]),
        .ring_tx_done_i     (ring_done[d]),
        .ring_rx_valid_i    (ring_rx_valid[d]),
        .ring_rx_id_i       (ring_rx_id[d]),
        .ring_rx_payload_i  (ring_rx_payload[d]),
        .dpwm_frame_start_i (frame_start[d]),
        .enum_frame_align_o (frame_align[d]),
        .seq_charge_start_o (charge_start[d]),
        .seq_charge_abort_o (charge_abort[d]),
        .seq_done_i         (seq_done[d]),
        .seq_phases_i       (seq_phases[d]),
        .seq_next_phases_i  (seq_next_phases[d]),
        .seq_table_sum_i    (table_sum[d]),
        .seq_table_sent_i   (table_sent[d]),
        .seq_local_charge_i ({P{18'h3ffff}}),
        .share_interval_i   (16'(SHARE_UNITS)),
        .share_shed_req_i   (shed_req[d]),
        .share_shed_count_i (shed_count[d]),
        .vloop_ontime_i     (18'(32'h0002_3400 + d)),
        .lock_locked_i      (locked[d]),
        .enum_acquire_o     (acquire[d]),
        .enum_state_o       (state[d]),
        .enum_index_o       (index[d]),
        .enum_index_valid_o (index_valid[d]),
        .enum_leader_o      (leader[d]),
        .enum_dies_o        (dies[d]),
        .enum_phases_o      (phases[d]),
        .enum_first_phase_o (first_phase[d]),
        .enum_live_mask_o   (live_mask[d]),
        .enum_active_mask_o (active_mask[d]),
        .enum_epoch_o       (epoch[d]),
        .enum_frame_num_o   (frame_num[d]),
        .enum_run_o         (run[d]),
        .enum_softstart_o   (softstart[d]),
        .enum_cfg_start_o   (cfg_start[d]),
        .enum_cfg_members_o (cfg_members[d]),
        .enum_cfg_switch_o  (cfg_switch[d]),
        .enum_cfg_active_o  (cfg_active[d]),
        .enum_cfg_leader_o  (cfg_leader[d]),
        .enum_cfg_ontime_o  (cfg_ontime[d]),
        .enum_active_count_o(active_count[d]),
        .enum_members_o     (members[d]),
        .enum_commit_busy_o (commit_busy[d]),
        .lock_full_switch_i (full_switch[d]),
        .seq_full_phases_i  (full_phases),
        .enum_cfg_cancel_o  (cfg_cancel[d]),
        .enum_exchange_o    (exchange[d]),
        .enum_shed_held_o   (shed_held[d]),
        .enum_sync_off_o    (sync_off[d]),
        .enum_table_send_o  (table_send[d]),
        .enum_joining_o     (joining[d]),
        .enum_join_add_o    (join_add[d]),
        .enum_join_index_o  (join_index[d]),
        .enum_join_live_o   (join_live[d])
    );
  end

  // REFERENCE
  // Expected results follow the start-up rules: the starter is the die whose
  // CLAIM reaches the bus first, indices follow the ring from it, and the
  // ring stops at the first die that cannot receive the token.
  int exp_state  [DUTS];
  int exp_index  [DUTS];
  int exp_first  [DUTS];
  int exp_dies;
  int exp_phases;

  function automatic int live_count(int d);
    int n = 0;
    for (int p = 0; p < P; p++)
    n += int'(phase_en[d][p] && !share_absent[d][p] && !phase_fault[d][p]);
    return n;
  endfunction

  function automatic logic [P-1:0] live_expected(int d);
    return phase_en[d] & ~share_absent[d] & ~phase_fault[d];
  endfunction

  task automatic reference(input int starter);
    int die_at;
    int sum = 0;
    exp_dies = 0;
    for (int d = 0; d < DUTS; d++) exp_state[d] = KVR_ST_JOIN;
    for (int k = 0; k < DUTS && k < MAX_DIES; k++) begin
      die_at = (starter + k) % DUTS;
      if (k > 0 && rin_stuck[die_at]) break;
      exp_state[die_at] = KVR_ST_RUN;
      exp_index[die_at] = k;
      exp_first[die_at] = sum;
      sum += live_count(die_at);
      exp_dies++;
    end
    exp_phases = sum - charge_absent;
  endtask

  // N of a configuration from the live phases of its member dies
  function automatic int members_phases(logic [MAX_DIES-1:0] map);
    int n = 0;
    for (int d = 0; d < DUTS; d++)
    if ((index_valid[d] || joining[d]) && map[index[d]]) n += live_count(d);
    return n;
  endfunction

  // F of a CONFIG delivered in frame `frame`, the next frame number with
  // F[9:3] from the payload
  function automatic int config_f(input logic [15:0] frame, input logic [23:0] payload);
    logic [15:0] low;
    logic [15:0] ahead;
    low   = {frame[15:10], payload[KVR_PL_CONFIG_FRAME_LSB+:7], 3'b000};
    ahead = low - frame;
    return int'((ahead[15] || ahead == 16'd0) ? low + 16'd1024 : low);
  endfunction

  function automatic int die_of_index(int i);
    for (int d = 0; d < DUTS; d++) if (index_valid[d] && index[d] == i) return d;
    return -1;
  endfunction

  function automatic logic [MAX_DIES-1:0] index_bit(int d);
    return MAX_DIES'(1) << index[d];
  endfunction

  // CHECKS
  task automatic fail(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endtask

  task automatic check_invariants();
    int leaders = 0;
    int running = 0;
    for (int a = 0; a < DUTS; a++) begin
      if (state[a] != KVR_ST_RUN && state[a] != KVR_ST_JOIN)
        fail($sformatf("die %0d ended in state %0d", a, state[a]));
      if (state[a] != KVR_ST_RUN) continue;
      running++;
      if (!run[a]) fail($sformatf("die %0d in RUN without enum_run_o", a));
      if (active_mask[a] != live_mask[a])
        fail($sformatf("die %0d active mask differs from live", a));
      if (live_mask[a] != live_expected(a)) fail($sformatf("die %0d live mask wrong", a));
      if (index[a] >= dies[a])
        fail($sformatf("die %0d index %0d not below D %0d", a, index[a], dies[a]));
      if (align_count[a] != 1) fail($sformatf("die %0d saw %0d aligns", a, align_count[a]));
      if (softstart_count[a] != 1)
        fail($sformatf("die %0d saw %0d soft-starts", a, softstart_count[a]));
      if (index[a] == 0) begin
        leaders++;
        if (!leader[a]) fail($sformatf("index-0 die %0d is not the leader", a));
      end else if (leader[a]) begin
        fail($sformatf("die %0d leads with index %0d", a, index[a]));
      end
      for (int b = 0; b < a; b++) begin
        if (state[b] != KVR_ST_RUN) continue;
        if (index[a] == index[b])
          fail($sformatf("dies %0d and %0d share index %0d", a, b, index[a]));
        if (dies[a] != dies[b] || phases[a] != phases[b])
          fail($sformatf("dies %0d and %0d disagree on D or N", a, b));
        if (frame_num[a] != frame_num[b])
          fail($sformatf("dies %0d and %0d disagree on the frame number", a, b));
      end
    end
    if (running == 0) fail("no die reached RUN");
    if (leaders != 1) fail($sformatf("%0d index-0 dies in RUN", leaders));
  endtask

  task automatic check_reference(input int starter);
    reference(starter);
    $display("reference: starter %0d, D %0d, N %0d", starter, exp_dies, exp_phases);
    for (int d = 0; d < DUTS; d++) begin
      $display("die %0d: state %0d index %0d first %0d D %0d N %0d live %b frame %0d", d, state[d],
               index[d], first_phase[d], dies[d], phases[d], live_mask[d], frame_num[d]);
      if (state[d] != exp_state[d])
        fail($sformatf("die %0d state %0d, expected %0d", d, state[d], exp_state[d]));
      if (exp_state[d] != KVR_ST_RUN || state[d] != KVR_ST_RUN) continue;
      if (index[d] != exp_index[d])
        fail($sformatf("die %0d index %0d, expected %0d", d, index[d], exp_index[d]));
      if (first_phase[d] != exp_first[d])
        fail($sformatf("die %0d first phase %0d, expected %0d", d, first_phase[d], exp_first[d]));
      if (dies[d] != exp_dies) fail($sformatf("die %0d D %0d, expected %0d", d, dies[d], exp_dies));
      if (phases[d] != exp_phases)
        fail($sformatf("die %0d N %0d, expected %0d", d, phases[d], exp_phases));
    end
  endtask

  function automatic bit settled();
    for (int d = 0; d < DUTS; d++) begin
      if (!rst_n[d] || (state[d] != KVR_ST_RUN && state[d] != KVR_ST_JOIN)) return 1'b0;
    end
    return !(|tx_req) && bus_idle;
  endfunction

  task automatic wait_settled();
    int cycles = 0;
    while (!settled() && cycles < LIMIT_CYCLES) begin
      @(posedge bus_clk);
      cycles++;
    end
    if (!settled()) fail("start-up did not finish");
    // let the frame counters run, then sample them mid-frame
    repeat (20 * dpwm_period + dpwm_period / 2) @(posedge bus_clk);
  endtask

  task automatic release_all(input int gap_cycles, input int first);
    rst_n[first] = 1'b1;
    repeat (gap_cycles) @(posedge bus_clk);
    for (int d = 0; d < DUTS; d++) rst_n[d] = 1'b1;
  endtask

  task automatic pulse_reset(input int d, input int cycles);
    $display("%0t: reset die %0d", $time, d);
    rst_n[d] = 1'b0;
    repeat (cycles) @(posedge bus_clk);
    rst_n[d] = 1'b1;
  endtask


  // RUN-TIME CHECKS
  task automatic wait_cycles(input longint cycles);
    repeat (cycles) @(posedge bus_clk);
  endtask

  task automatic wait_switched(input logic [DUTS-1:0] dies, input int count, input longint limit);
    longint start = now;
    bit done = 1'b0;
    while (!done && now - start < limit) begin
      @(posedge bus_clk);
      done = 1'b1;
      for (int d = 0; d < DUTS; d++) if (dies[d] && switch_count[d] < count) done = 1'b0;
    end
    if (!done) fail("the commit did not switch every member");
    wait_cycles(4 * dpwm_period);
  endtask

  // Every member of the new configuration switched at the same frame F, the
  // commit lead from the leader's commit start, into the expected epoch, N
  // and member map. Dies outside it never switched.
  task automatic check_commit(input int lead, input logic [DUTS-1:0] dies, input int new_epoch,
                              input logic [MAX_DIES-1:0] members);
    int f = -1;
    int n = members_phases(members);
    $display("commit by die %0d at frame %0d, members %b, expected N %0d", lead,
             commit_frame[lead], commit_members[lead], n);
    if (commit_members[lead] != members)
      fail($sformatf("commit members %b, expected %b", commit_members[lead], members));
    for (int d = 0; d < DUTS; d++) begin
      if (!dies[d]) begin
        if (switch_count[d] != 0) fail($sformatf("die %0d outside the commit switched", d));
        continue;
      end
      $display("die %0d: switched at %0d, epoch %0d, N %0d, active %b", d, switch_frame[d],
               epoch[d], phases[d], active_mask[d]);
      if (f < 0) f = switch_frame[d];
      if (switch_frame[d] != f)
        fail($sformatf("die %0d switched at frame %0d, not %0d", d, switch_frame[d], f));
      if (epoch[d] != new_epoch) fail($sformatf("die %0d epoch %0d", d, epoch[d]));
      if (phases[d] != n) fail($sformatf("die %0d N %0d, expected %0d", d, phases[d], n));
      if (active_mask[d] != live_mask[d]) fail($sformatf("die %0d is still tri-stated", d));
    end
    if (f - commit_frame[lead] < COMMIT_LEAD || f - commit_frame[lead] > COMMIT_LEAD + 8)
      fail($sformatf("activation frame %0d is not the commit lead after %0d", f, commit_frame[lead]
           ));
  endtask

  // ACTIVE or CONFIG of a commit waits in the die's transmit register
  function automatic bit commit_queued(int d);
    return tx_req[d] && (tx_type[d] == KVR_FT_CONFIG || tx_type[d] == KVR_FT_ACTIVE);
  endfunction

  function automatic int leaders_running();
    int n = 0;
    for (int d = 0; d < DUTS; d++) n += int'(run[d] && leader[d]);
    return n;
  endfunction

  // Two dies with phases on must hold the same configuration, or two phases
  // share a slot. Two dies on the full-set slots of a full switch hold the
  // same slots whatever their epochs, as after an overridden commit whose
  // GO one of them missed.
  always @(posedge bus_clk) begin
    for (int a = 0; a < DUTS; a++) begin
      for (int b = 0; b < a; b++) begin
        if (rst_n[a] && rst_n[b] && active_mask[a] != '0 && active_mask[b] != '0 &&
            (epoch[a] != epoch[b] || phases[a] != phases[b]) &&
            !(on_full[a] && on_full[b] && phases[a] == phases[b]))
          fail($sformatf("dies %0d and %0d switch on different configurations", a, b));
      end
    end
  end

  function automatic logic [DUTS-1:0] all_dies();
    return '1;
  endfunction

  function automatic logic [MAX_DIES-1:0] all_indices();
    return ~(MAX_DIES'('1) << DUTS);
  endfunction

  task automatic start_stack();
    release_all(0, 0);
    wait_settled();
    check_invariants();
    check_reference(first_claim_sender);
    wait_cycles(2 * SHARE_INTERVAL);
    faults_on = 1'b1;
  endtask

  // The leader drops a die after three missed heartbeats, counted at the
  // ticks of its own interval timer, so the commit starts two to four
  // intervals after the die's last heartbeat.
  task automatic check_drop_time(input int lead, input longint t0);
    longint after = commit_time[lead] - t0;
    $display("drop commit %0d cycles after the fault", after);
    if (commit_count[lead] < 1) fail("no drop commit");
    else if (after < 2 * SHARE_INTERVAL || after > 4 * SHARE_INTERVAL + 4096)
      fail($sformatf("drop commit %0d cycles after the fault", after));
  endtask

  // JOIN AND SHED CHECKS
  task automatic wait_running(input logic [DUTS-1:0] dies, input longint limit);
    longint start = now;
    bit done = 1'b0;
    while (!done && now - start < limit) begin
      @(posedge bus_clk);
      done = 1'b1;
      for (int d = 0; d < DUTS; d++)
      if (dies[d] && !(run[d] && state[d] == KVR_ST_RUN && active_mask[d] != '0)) done = 1'b0;
    end
    if (!done) fail("a joiner did not reach RUN with its phases on");
    else $display("%0t: joiners running after %0d cycles", $time, now - start);
  endtask

  // Every die runs on one configuration with the same table and frame
  // number, sampled mid-frame.
  task automatic check_stack(input int lead);
    while (frame_count != dpwm_period / 2) @(posedge bus_clk);
    for (int a = 0; a < DUTS; a++) begin
      $display(
          "die %0d: state %0d index %0d first %0d leader %0d epoch %0d N %0d members %b frame %0d sum %02h",
          a, state[a], index[a], first_phase[a], leader[a], epoch[a], phases[a], members[a],
          frame_num[a], table_sum[a]);
      if (state[a] != KVR_ST_RUN || !run[a]) fail($sformatf("die %0d is not in RUN", a));
      if (active_mask[a] != live_mask[a] || live_mask[a] != live_expected(a))
        fail($sformatf("die %0d phases are not all on", a));
      if (members[a] != all_indices()) fail($sformatf("die %0d members %b", a, members[a]));
      if (leader[a] != (a == lead)) fail($sformatf("die %0d leader flag %0d", a, leader[a]));
      if (phases[a] != members_phases(all_indices()))
        fail($sformatf("die %0d N %0d, expected %0d", a, phases[a], members_phases(all_indices())));
      for (int b = 0; b < a; b++) begin
        if (index[a] == index[b])
          fail($sformatf("dies %0d and %0d share index %0d", a, b, index[a]));
        if (epoch[a] != epoch[b]) fail($sformatf("dies %0d and %0d hold different epochs", a, b));
        if (frame_num[a] != frame_num[b])
          fail($sformatf(
               "dies %0d and %0d frame numbers %0d and %0d", a, b, frame_num[a], frame_num[b]));
        if (table_sum[a] != table_sum[b])
          fail($sformatf("dies %0d and %0d table checksums differ", a, b));
      end
    end
  endtask

  task automatic shed(input int lead, input int count);
    @(posedge clk[lead]);
    shed_count[lead] <= 6'(count);
    shed_req[lead]   <= 1'b1;
    @(posedge clk[lead]);
    shed_req[lead] <= 1'b0;
  endtask

  // SHED COMMIT AT A FULL SWITCH
  // One shed commit a round and a full switch of the lock stand-in placed
  // against it. A full switch overrides a pending shed commit of the
  // members in force: the sequencer's permutation is dropped there
  // (enum_cfg_cancel_o), and at F a die with the GO takes the epoch with A
  // 0 and the full set, without enum_cfg_switch_o, while a die without it
  // drops the commit. No die tri-states. The leader cancels its own commit
  // instead when an ACK was missing at its frame start before the switch.
  // A commit that no switch meets switches at F and leaves phases shed for
  // the next round.
  localparam FULL_BEFORE_GO = 0;  // every die, right after every die took the CONFIG
  localparam FULL_AFTER_GO = 1;  // every die, once the leader's GO is out
  localparam FULL_AT_F = 2;  // every die, at the frame start of F
  localparam FULL_NONE = 3;
  localparam FULL_FOLLOWERS_FIRST = 4;  // followers at F, the leader a frame later
  localparam FULL_GO_LOST = 5;  // as FULL_AFTER_GO, with the GO lost at index 1
  localparam FULL_ACK_MISSING = 6;  // every die, with the ACK of index 2 lost at the leader
  localparam FULL_LEADER_FIRST = 7;  // the leader at F, the followers a frame later
  localparam FULL_LATE_ACK = 8;  // every die, at the frame start after the last ACK came in

  localparam OUT_SWITCH = 0;  // the drop switches at F
  localparam OUT_SWITCH_FULL = 1;  // the drop switches at F, the full switch comes after
  localparam OUT_TAKE = 2;  // overridden, GO held, the epoch taken at F
  localparam OUT_DROP = 3;  // overridden without GO, dropped at F
  localparam OUT_CANCEL = 4;  // the leader's own commit cancelled

  task automatic wait_frame(input int head, input int frame);
    while (int'(frame_num[head]) < frame) @(posedge bus_clk);
  endtask

  task automatic mid_frame();
    while (frame_count != dpwm_period / 2) @(posedge bus_clk);
  endtask

  function automatic string outcome_name(int outcome);
    case (outcome)
      OUT_SWITCH: return "switch at F";
      OUT_SWITCH_FULL: return "switch at F, full switch after";
      OUT_TAKE: return "override, epoch taken at F";
      OUT_DROP: return "override, dropped at F";
      default: return "cancel";
    endcase
  endfunction

  task automatic shed_full_round(input int head, input int round, input int place);
    int n;
    int a_before;
    int target;
    int f;
    int f_new;
    int one;
    int two;
    int first_full;
    int sample;
    int outcome[DUTS];
    int full_round[DUTS];  // frame of the die's full switch, -1 for none
    bit all_hold;
    bit keep;
    bit leader_kept;
    logic [7:0] commit_id;
    logic [7:0] full_id;
    logic [4:0] epoch_before[DUTS];
    int switches_before[DUTS];
    int cancels_before[DUTS];
    int starts_before[DUTS];
    int fulls_before[DUTS];
    int offs_before[DUTS];
    int gos_before[DUTS];
    int offs_at_f[DUTS];
    longint t0;
    string tag;
    n = members_phases(all_indices());
    a_before = int'(active_count[head]);
    target = (a_before == n - 2) ? n - 3 : n - 2;
    one = die_of_index(1);
    two = die_of_index(2);
    tag = $sformatf("round %0d", round);
    for (int d = 0; d < DUTS; d++) begin
      epoch_before[d] = epoch[d];
      switches_before[d] = switch_count[d];
      cancels_before[d] = cancel_count[d];
      starts_before[d] = cfg_starts[d];
      fulls_before[d] = full_count[d];
      offs_before[d] = off_count[d];
      gos_before[d] = go_count[d];
      full_round[d] = -1;
    end

    // a GO lost at index 1, or an ACK of index 2 lost at the leader
    if (place == FULL_GO_LOST || place == FULL_ACK_MISSING) begin
      drop_type = place == FULL_GO_LOST ? KVR_FT_CONFIG : KVR_FT_ACK;
      drop_sender = place == FULL_GO_LOST ? head : two;
      drop_receiver = place == FULL_GO_LOST ? one : head;
      drop_mask = place == FULL_GO_LOST ? 24'h800000 : 24'h000000;
      drop_value = drop_mask;
      drop_arm = 1'b1;
    end
    shed(head, target);

    // every die takes the pending configuration
    t0 = now;
    all_hold = 1'b0;
    while (!all_hold && now - t0 < commit_cycles) begin
      @(posedge bus_clk);
      all_hold = 1'b1;
      for (int d = 0; d < DUTS; d++) if (cfg_starts[d] == starts_before[d]) all_hold = 1'b0;
    end
    if (!all_hold) begin
      fail($sformatf("%s: scenario not reached, a die took no pending configuration", tag));
      drop_arm = 1'b0;
      return;
    end
    f = pending_f[one];
    commit_id = lead_config_id[head];

    // place the full switches
    first_full = -1;
    case (place)
      FULL_AFTER_GO, FULL_GO_LOST: begin
        while (exchange[head] && int'(frame_num[head]) < f - 3) @(posedge bus_clk);
        if (exchange[head] || int'(frame_num[head]) >= f - 3) begin
          fail($sformatf("%s: scenario not reached, the GO was not out three frames before F", tag));
          drop_arm = 1'b0;
          return;
        end
      end
      FULL_LATE_ACK: begin
        while (((lead_acked[head] | index_bit(head)) & all_indices()) != all_indices() &&
               int'(frame_num[head]) < f - 8)
          @(posedge bus_clk);
        if (((lead_acked[head] | index_bit(head)) & all_indices()) != all_indices() ||
            frame_count > dpwm_period - 8) begin
          fail($sformatf("%s: scenario not reached, the last ACK not in by mid-frame", tag));
          return;
        end
      end
      FULL_ACK_MISSING: begin
        while (!(lead_acked[head][1] && drop_done) && int'(frame_num[head]) < f - 8)
          @(posedge bus_clk);
        if (!(lead_acked[head][1] && drop_done)) begin
          fail($sformatf("%s: scenario not reached, no ACK of index 1 in and none of index 2 lost",
                         tag));
          drop_arm = 1'b0;
          return;
        end
      end
      default: ;
    endcase
    if (place != FULL_LATE_ACK) mid_frame();
    case (place)
      FULL_BEFORE_GO, FULL_AFTER_GO, FULL_GO_LOST, FULL_LATE_ACK:
      first_full = int'(frame_num[head]) + 1;
      FULL_ACK_MISSING: first_full = int'(frame_num[head]) + 2;
      FULL_NONE: ;
      default: first_full = f;
    endcase
    for (int d = 0; d < DUTS; d++) begin
      if (place == FULL_NONE) continue;
      full_round[d] = first_full;
      if (place == FULL_FOLLOWERS_FIRST && d == head) full_round[d] = f + 1;
      if (place == FULL_LEADER_FIRST && d != head) full_round[d] = f + 1;
      full_at[d] = full_round[d];
    end
    $display("%0t: %s, A in force %0d, shed commit %02h of A %0d with F %0d, full switch at %0d",
             $time, tag, a_before, commit_id, target, f, first_full);

    // the busy flag between the full switch and F
    sample = -1;
    if (first_full >= 0 && f - first_full >= 2) begin
      sample = first_full + 1;
      wait_frame(head, sample);
      mid_frame();
      for (int d = 0; d < DUTS; d++) begin
        bit hold_expected;
        hold_expected = d != head || full_keep[head];
        if (commit_busy[d] != hold_expected)
          fail($sformatf("%s: die %0d busy %b in frame %0d after the full switch, expected %b", tag,
                         d, commit_busy[d], frame_num[d], hold_expected));
      end
    end
    if (place == FULL_GO_LOST || place == FULL_ACK_MISSING) begin
      if (!drop_done) fail($sformatf("%s: scenario not reached, no frame was lost", tag));
      drop_arm = 1'b0;
    end

    // the commit of the full set asked for after the leader's cancel, which
    // the followers take in place of the held copy before its F
    full_id = '0;
    if (place == FULL_ACK_MISSING) begin
      for (int d = 0; d < DUTS; d++) starts_before[d] = cfg_starts[d];
      shed(head, 0);
      t0 = now;
      all_hold = 1'b0;
      while (!all_hold && int'(frame_num[head]) < f) begin
        @(posedge bus_clk);
        all_hold = 1'b1;
        for (int d = 0; d < DUTS; d++) if (cfg_starts[d] == starts_before[d]) all_hold = 1'b0;
      end
      full_id = lead_config_id[head];
      if (!all_hold)
        fail($sformatf("%s: a die did not take the commit of the full set before F %0d", tag, f));
      for (int d = 0; d < DUTS; d++)
      if (cfg_active_seen[d] != 0)
        fail($sformatf("%s: die %0d pending A %0d of the full-set commit", tag, d,
                       cfg_active_seen[d]));
    end

    // no die tri-states up to the frame after F
    wait_frame(head, f + 1);
    for (int d = 0; d < DUTS; d++) offs_at_f[d] = off_count[d];
    wait_frame(head, f + 2);
    wait_cycles(2 * dpwm_period);

    // expected outcome on each die
    keep = full_round[head] >= 0 && full_round[head] <= f && full_keep[head];
    leader_kept = full_round[head] < 0 || full_round[head] > f || keep;
    if (full_round[head] >= 0 && full_round[head] <= f) begin
      if (full_ack_near[head])
        fail($sformatf("%s: scenario not reached, an ACK came at the leader's frame start", tag));
      if (keep != (place != FULL_BEFORE_GO && place != FULL_ACK_MISSING && place != FULL_LATE_ACK))
        fail($sformatf("%s: scenario not reached, every ACK in %b at the leader's switch", tag,
                       keep));
    end
    for (int d = 0; d < DUTS; d++) begin
      bit go;
      go = go_count[d] > gos_before[d] && go_id[d] == commit_id;
      if (full_round[d] < 0) outcome[d] = OUT_SWITCH;
      else if (full_round[d] > f) outcome[d] = OUT_SWITCH_FULL;
      else if (d == head) outcome[d] = keep ? OUT_TAKE : OUT_CANCEL;
      else outcome[d] = (go && leader_kept) ? OUT_TAKE : OUT_DROP;
      if (go && !leader_kept)
        fail($sformatf("%s: die %0d got the GO of a commit the leader cancelled", tag, d));
    end
    if (place == FULL_GO_LOST && outcome[one] != OUT_DROP)
      fail($sformatf("%s: scenario not reached, index 1 holds the GO", tag));

    // each die against its expected outcome
    for (int d = 0; d < DUTS; d++) begin
      int cancels;
      int switches;
      int a_expected;
      logic [4:0] epoch_expected;
      cancels  = cancel_count[d] - cancels_before[d];
      switches = switch_count[d] - switches_before[d];
      $display(
          "die %0d: %s, %0d cancels at %0d, %0d switches at %0d, %0d full at %0d, A %0d, epoch %0d from %0d, N %0d, busy %b",
          d, outcome_name(outcome[d]), cancels, cancel_frame[d], switches, switch_frame[d],
          full_count[d] - fulls_before[d], full_frame[d], active_count[d], epoch[d], epoch_frame[d],
          phases[d], commit_busy[d]);
      if (full_count[d] - fulls_before[d] != int'(full_round[d] >= 0) ||
          (full_round[d] >= 0 && full_frame[d] != full_round[d]))
        fail($sformatf("%s: scenario not reached, die %0d full switch at %0d, not %0d", tag, d,
                       full_frame[d], full_round[d]));
      case (outcome[d])
        OUT_SWITCH, OUT_SWITCH_FULL: begin
          a_expected = outcome[d] == OUT_SWITCH ? target : 0;
          epoch_expected = commit_id[4:0];
          if (cancels != 0)
            fail($sformatf("%s: die %0d cancelled %0d times, expected none", tag, d, cancels));
          if (switches != 1 || switch_frame[d] != f)
            fail($sformatf("%s: die %0d switched %0d times, last at %0d, expected once at F %0d",
                           tag, d, switches, switch_frame[d], f));
        end
        default: begin
          a_expected = 0;
          epoch_expected = outcome[d] == OUT_TAKE ? commit_id[4:0] : epoch_before[d];
          if (cancels != 1 || cancel_frame[d] != full_round[d])
            fail($sformatf("%s: die %0d cancelled %0d times, last at %0d, expected once at %0d",
                           tag, d, cancels, cancel_frame[d], full_round[d]));
          if (switches != 0)
            fail($sformatf("%s: die %0d raised enum_cfg_switch_o %0d times, last at %0d", tag, d,
                           switches, switch_frame[d]));
          if (outcome[d] == OUT_TAKE && epoch_frame[d] != f)
            fail($sformatf("%s: die %0d took the epoch in frame %0d, not at F %0d", tag, d,
                           epoch_frame[d], f));
        end
      endcase
      if (int'(active_count[d]) != a_expected)
        fail($sformatf("%s: die %0d A %0d, expected %0d", tag, d, active_count[d], a_expected));
      if (epoch[d] != epoch_expected)
        fail($sformatf("%s: die %0d epoch %0d, expected %0d", tag, d, epoch[d], epoch_expected));
      if (phases[d] != n)
        fail($sformatf("%s: die %0d N %0d, expected %0d", tag, d, phases[d], n));
      if (members[d] != all_indices())
        fail($sformatf("%s: die %0d members %b", tag, d, members[d]));
      if (commit_busy[d] != (place == FULL_ACK_MISSING))
        fail($sformatf("%s: die %0d busy %b after F", tag, d, commit_busy[d]));
      if (offs_at_f[d] != offs_before[d] ||
          (place != FULL_GO_LOST && off_count[d] != offs_before[d]))
        fail($sformatf("%s: die %0d tri-stated", tag, d));
      if (place != FULL_GO_LOST && active_mask[d] != live_mask[d])
        fail($sformatf("%s: die %0d is tri-stated", tag, d));
    end

    // The die without the GO is off from the first SHARE of the newer
    // epoch it hears until the leader's recommit.
    if (place == FULL_GO_LOST) begin
      for (int d = 0; d < DUTS; d++) switches_before[d] = switch_count[d];
      wait_full_set(head, 2 * commit_cycles + 8 * SHARE_INTERVAL);
      for (int d = 0; d < DUTS; d++) begin
        if (epoch[d] != commit_id[4:0] + 5'd1 || active_count[d] != 0 ||
            switch_count[d] != switches_before[d] + 1)
          fail($sformatf("%s: die %0d epoch %0d, A %0d, %0d switches after the recommit", tag, d,
                         epoch[d], active_count[d], switch_count[d] - switches_before[d]));
        if (d != one && off_count[d] != offs_before[d])
          fail($sformatf("%s: die %0d tri-stated", tag, d));
      end
    end

    // every die switches into the commit of the full set at its F
    if (place == FULL_ACK_MISSING) begin
      f_new = pending_f[one];
      for (int d = 0; d < DUTS; d++) switches_before[d] = switch_count[d];
      t0 = now;
      all_hold = 1'b0;
      while (!all_hold && now - t0 < commit_cycles) begin
        @(posedge bus_clk);
        all_hold = 1'b1;
        for (int d = 0; d < DUTS; d++) if (switch_count[d] == switches_before[d]) all_hold = 1'b0;
      end
      wait_frame(head, f_new + 2);
      for (int d = 0; d < DUTS; d++) begin
        $display("die %0d: full-set commit %02h switched %0d times at %0d, A %0d, epoch %0d", d,
                 full_id, switch_count[d] - switches_before[d], switch_frame[d], active_count[d],
                 epoch[d]);
        if (switch_count[d] != switches_before[d] + 1 || switch_frame[d] != f_new)
          fail($sformatf("%s: die %0d did not switch once at the full-set commit's F %0d", tag, d,
                         f_new));
        if (epoch[d] != full_id[4:0] || active_count[d] != 0 || phases[d] != n)
          fail($sformatf("%s: die %0d epoch %0d, A %0d, N %0d after the full-set commit", tag, d,
                         epoch[d], active_count[d], phases[d]));
        if (off_count[d] != offs_before[d] || active_mask[d] != live_mask[d])
          fail($sformatf("%s: die %0d tri-stated", tag, d));
      end
    end
  endtask

  // RECOMMIT WITH PHASES SHED
  // Waits until every die runs the leader's epoch with its phases on and
  // the full set in force.
  task automatic wait_full_set(input int head, input longint limit);
    longint start = now;
    bit done = 1'b0;
    while (!done && now - start < limit) begin
      @(posedge bus_clk);
      done = !commit_busy[head];
      for (int d = 0; d < DUTS; d++)
      if (active_count[d] != 0 || active_mask[d] != live_mask[d] || epoch[d] != epoch[head] ||
          commit_busy[d])
        done = 1'b0;
    end
    if (!done) fail("the stack did not return to one epoch with the full set on every die");
    wait_cycles(4 * dpwm_period);
  endtask

  // The recommit's ACTIVE, as every other die heard it, and its pending A
  // on every die are 0, and every die runs the full set in its epoch.
  task automatic check_recommit(input int head, input int recommit_epoch);
    for (int d = 0; d < DUTS; d++) begin
      $display("die %0d: last ACTIVE A %0d epoch %0d, pending A %0d, A %0d, epoch %0d", d,
               active_rx_count[d], active_rx_epoch[d], cfg_active_seen[d], active_count[d],
               epoch[d]);
      if (d != head && (active_rx_epoch[d] != recommit_epoch || active_rx_count[d] != 0))
        fail($sformatf("die %0d: ACTIVE of epoch %0d with A %0d, expected epoch %0d with A 0", d,
                       active_rx_epoch[d], active_rx_count[d], recommit_epoch));
      if (cfg_active_seen[d] != 0 || active_count[d] != 0)
        fail($sformatf("die %0d: A pending %0d, in force %0d after the recommit, expected 0", d,
                       cfg_active_seen[d], active_count[d]));
      if (int'(epoch[d]) != recommit_epoch)
        fail($sformatf("die %0d: epoch %0d, expected the recommit's %0d", d, epoch[d],
                       recommit_epoch));
    end
  endtask

  // SEQUENCE
  initial begin
    int ppm;
    int victim;
    int head;
    int one;
    int two;
    int sent_before;
    longint t0;
    longint t1;
    longint deaf_cycles;
    logic [31:0] other_epochs;
    logic [31:0] head_epochs;
    logic [MAX_DIES-1:0] victim_bit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    test = test_number(scenario);
    void'($urandom(seed));
    errors = 0;

    // run-time tests use the shortest frame period, so the commit lead is short
    if ((test >= TEST_P3 && test <= TEST_DROP) || test >= TEST_P4) dpwm_period = 284;
    else dpwm_period = 531;
    lock_on = (test >= TEST_JOIN_FOLLOWER && test <= TEST_MISMATCH) || test >= TEST_JOIN_GO_LOST;
    same_id = '0;
    twin_pool = '0;
    twin_merge = 1'b0;
    twin_hold = 1'b0;
    void_frames = 0;
    twins_seen = 1'b0;
    for (int d = 0; d < DUTS; d++) begin
      abort_count[d]   = 0;
      acquire_rises[d] = 0;
      nogo_checks[d]   = 0;
    end
    if (!$value$plusargs("twin_first=%d", twin_first)) twin_first = 2;
    if (!$value$plusargs("twin_second=%d", twin_second)) twin_second = 3;
    if (!$value$plusargs("twin_fault=%s", twin_fault)) twin_fault = "none";
    grant_check = test >= TEST_P11 && test <= TEST_P13;
    lock_hold = '0;
    mute = '0;
    cut = '0;
    spoof = '0;
    spoof_index = 0;
    watch_on = 1'b0;
    watch_die = 0;
    watch_id = '0;
    corrupt = '0;
    entry_write = '0;
    shed_req = '0;
    shed_count = '0;
    for (int d = 0; d < DUTS; d++) full_at[d] = -1;
    full_phases = '0;
    commit_cycles = longint'(COMMIT_LEAD + 8) * dpwm_period;

    rst_n = '0;
    enable = '1;
    rin_stuck = '0;
    rin_stuck_level = '0;
    lose = '0;
    isense_noise = 1'b0;
    lose_types = '1;
    faults_on = 1'b0;
    charge_absent = (test == TEST_ABSENT) ? 1 : 0;
    share_stop = '0;
    open_pin = '0;
    bus_hold = 1'b0;
    drop_arm = 1'b0;
    drop_type = KVR_FT_LEADER_CLAIM;
    drop_sender = -1;
    drop_receiver = -1;
    drop_mask = '0;
    drop_value = '0;
    now = 0;
    frame_count = 0;
    frame_toggle = 1'b0;
    for (int d = 0; d < DUTS; d++) begin
      ppm = (d * 97 + 31) % 381 - 190;
      period[d] = PERIOD_NS * (1.0 + ppm * 1.0e-6);
      offset[d] = PERIOD_NS * $urandom_range(0, 999) / 1000.0;
      seq_delay[d] = 3000 + $urandom_range(0, 4000);
      phase_en[d] = '1;
      share_absent[d] = '0;
      phase_fault[d] = '0;
      token_sent[d] = 0;
      token_id[d] = '0;
      token_payload[d] = '0;
      switch_frame[d] = -1;
      commit_time[d] = 0;
      commit_frame[d] = 0;
      commit_members[d] = '0;
      off_time[d] = -1;
      if (test == TEST_TWINS && d == twin_second) begin
        period[d] = period[twin_first];
        offset[d] = offset[twin_first];
      end
      if (test == TEST_COMMON && d > 0) begin
        phase_en[d] = P'($urandom_range(1, (1 << P) - 1));
        if ($urandom_range(0, 3) == 0) share_absent[d][$urandom_range(0, P-1)] = 1'b1;
        if ($urandom_range(0, 3) == 0) phase_fault[d][$urandom_range(0, P-1)] = 1'b1;
      end
      $display("die %0d: %0d ppm, phase_en %b absent %b fault %b", d, ppm, phase_en[d],
               share_absent[d], phase_fault[d]);
    end
    repeat (20) @(posedge bus_clk);

    case (test)
      TEST_SINGLE, TEST_SINGLE_STUCK: begin
        if (test == TEST_SINGLE_STUCK) rin_stuck[0] = 1'b1;
        release_all(0, 0);
        wait_settled();
        check_invariants();
        check_reference(0);
      end
      TEST_COMMON, TEST_ABSENT: begin
        release_all(0, 0);
        wait_settled();
        check_invariants();
        check_reference(first_claim_sender);
      end
      TEST_STUCK_STARTER, TEST_STUCK_OTHER: begin
        // die 0 leaves reset early and starts the stack
        if (test == TEST_STUCK_STARTER) begin
          rin_stuck[0] = 1'b1;
          rin_stuck_level[0] = 1'b1;
        end else begin
          rin_stuck[2] = 1'b1;
        end
        release_all(6000, 0);
        wait_settled();
        check_invariants();
        if (first_claim_sender != 0) fail("die 0 did not claim first");
        check_reference(0);
      end
      TEST_RESET_MID: begin
        release_all(6000, 0);
        wait (ring_req[1]);
        repeat (200) @(posedge bus_clk);
        pulse_reset(1, 100);
        wait_settled();
        check_invariants();
        if (state[1] != KVR_ST_JOIN) fail("reset die 1 did not join");
        for (int d = 0; d < DUTS; d++)
        $display(
            "die %0d: state %0d index %0d D %0d N %0d", d, state[d], index[d], dies[d], phases[d]
        );
      end
      TEST_P1: begin
        // reset the starter while its token is on the way back, then hold
        // the RIN of its neighbour
        release_all(6000, 0);
        wait (ring_req[DUTS-1]);
        pulse_reset(0, 50);
        rin_stuck[1] = 1'b1;
        wait_settled();
        check_invariants();
        for (int d = 0; d < DUTS; d++)
        $display(
            "die %0d: state %0d index %0d D %0d N %0d", d, state[d], index[d], dies[d], phases[d]
        );
      end
      TEST_CLAIM_MISSED: begin
        // CLAIM and ANNOUNCE are lost at the last die until it claims in turn
        // and stands as a second starter at index 0 beside the first
        lose_types = '0;
        lose_types[KVR_FT_CLAIM] = 1'b1;
        lose_types[KVR_FT_ANNOUNCE] = 1'b1;
        for (int d = 0; d < DUTS - 1; d++) lose[d][DUTS-1] = 1'b1;
        release_all(0, 0);
        t0 = now;
        while (!two_starters && now - t0 < 200000) @(posedge bus_clk);
        lose = '0;
        if (!two_starters) fail("scenario not reached: no second starter");
        wait_settled();
        check_invariants();
        for (int d = 0; d < DUTS; d++)
        $display(
            "die %0d: state %0d index %0d D %0d N %0d", d, state[d], index[d], dies[d], phases[d]
        );
      end
      TEST_P2: begin
        // die 2 hears nothing of die 0 during contention and contends late
        lose[0][2] = 1'b1;
        rst_n[0]   = 1'b1;
        rst_n[1]   = 1'b1;
        wait (state[0] == KVR_ST_RING);
        rst_n[2] = 1'b1;
        repeat (60000) @(posedge bus_clk);
        lose = '0;
        wait_settled();
        check_invariants();
        for (int d = 0; d < DUTS; d++)
        $display(
            "die %0d: state %0d index %0d D %0d N %0d", d, state[d], index[d], dies[d], phases[d]
        );
      end
      TEST_DROP: begin
        // the heartbeats of the last die in ring order stop
        start_stack();
        victim = die_of_index(DUTS - 1);
        victim_bit = index_bit(victim);
        head = die_of_index(0);
        $display("%0t: heartbeats of die %0d stop", $time, victim);
        t0 = now;
        share_stop[victim] = 1'b1;
        wait_switched(~(DUTS'(1) << victim), 1, commit_cycles + 6 * SHARE_INTERVAL);
        check_drop_time(head, t0);
        if (state[victim] != KVR_ST_JOIN) fail("the silent die did not join");
        if (active_mask[victim] != '0) fail("the silent die is not tri-stated");
        if (live_mask[victim] != '0) fail("the silent die kept its live mask in JOIN");
        check_commit(head, ~(DUTS'(1) << victim), 1, ~victim_bit & all_indices());
        if (leaders_running() != 1) fail("not one leader");
      end
      TEST_P9: begin
        // the DATA pin of a follower opens
        start_stack();
        victim = die_of_index(1);
        victim_bit = index_bit(victim);
        head = die_of_index(0);
        $display("%0t: DATA pin of die %0d opens", $time, victim);
        t0 = now;
        open_pin[victim] = 1'b1;
        while (active_mask[victim] != '0 && now - t0 < 2 * SHARE_INTERVAL + 64) @(posedge bus_clk);
        if (active_mask[victim] != '0) fail("the deaf die was not tri-stated within two intervals");
        $display("%0t: die %0d tri-stated after %0d cycles", $time, victim, now - t0);
        wait_switched(~(DUTS'(1) << victim), 1, commit_cycles + 6 * SHARE_INTERVAL);
        check_drop_time(head, t0);
        if (off_time[victim] < 0 || off_time[victim] >= commit_time[head])
          fail("the deaf die was not tri-stated before the drop commit");
        if (active_mask[victim] != '0 || epoch[victim] != 0) fail("the deaf die switched");
        check_commit(head, ~(DUTS'(1) << victim), 1, ~victim_bit & all_indices());
        if (leaders_running() != 1) fail("not one leader");
      end
      TEST_P3: begin
        // the leader is reset and the first LEADER_CLAIM of index 1 is lost
        // at index 2
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        two = die_of_index(2);
        drop_sender = one;
        drop_receiver = two;
        drop_arm = 1'b1;
        pulse_reset(head, 1000);
        wait_switched((DUTS'(1) << one) | (DUTS'(1) << two), 1,
                      commit_cycles + 10 * SHARE_INTERVAL);
        if (!drop_done) fail("scenario not reached: no LEADER_CLAIM of index 1 was lost");
        if (sent_by[two][KVR_FT_LEADER_CLAIM] == 0)
          fail("scenario not reached: index 2 never claimed");
        if (leaders_running() != 1 || !leader[one]) fail("index 1 is not the one leader");
        if (state[head] != KVR_ST_JOIN) fail("the reset leader did not join");
        check_commit(one, (DUTS'(1) << one) | (DUTS'(1) << two), 1, 3'b110);
      end
      TEST_P5: begin
        // two leaders after the leader reset, index 2 with a CONFIG queued
        // when the CONFIG of index 1 reaches it
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        two = die_of_index(2);
        lose[one][two] = 1'b1;
        lose_types = 16'h0;
        lose_types[KVR_FT_LEADER_CLAIM] = 1'b1;
        lose_types[KVR_FT_CONFIG] = 1'b1;
        pulse_reset(head, 1000);
        t0 = now;
        while (!(leader[one] && leader[two]) && now - t0 < 12 * SHARE_INTERVAL) @(posedge bus_clk);
        if (!(leader[one] && leader[two])) fail("scenario not reached: no two leaders");
        bus_hold = 1'b1;
        lose = '0;
        t0 = now;
        while (!(commit_queued(one) && commit_queued(two)) && now - t0 < 20000) @(posedge bus_clk);
        if (!commit_queued(two)) fail("scenario not reached: index 2 has no commit frame queued");
        sent_before = sent_by[two][KVR_FT_CONFIG] + sent_by[two][KVR_FT_ACTIVE];
        $display("%0t: bus released with CONFIG queued at dies %0d and %0d", $time, one, two);
        bus_hold = 1'b0;
        wait_switched((DUTS'(1) << one) | (DUTS'(1) << two), 1, commit_cycles + 6 * SHARE_INTERVAL);
        if (sent_by[two][KVR_FT_CONFIG] + sent_by[two][KVR_FT_ACTIVE] != sent_before)
          fail("the yielding leader sent its ACTIVE or CONFIG");
        if (leaders_running() != 1 || !leader[one]) fail("index 1 is not the one leader");
        check_commit(one, (DUTS'(1) << one) | (DUTS'(1) << two), epoch[one], 3'b110);
      end
      TEST_P4: begin
        // index 2 goes silent during a drop commit of index 3, and the CONFIG
        // that replaces the commit without index 2 is lost at index 1
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        two = die_of_index(2);
        victim = die_of_index(3);
        drop_type = KVR_FT_CONFIG;
        drop_sender = head;
        drop_receiver = one;
        drop_mask = 24'h800000 | (24'h008000 << 2);
        drop_value = '0;
        drop_arm = 1'b1;
        share_stop[victim] = 1'b1;
        t0 = now;
        while (commit_count[head] == 0 && now - t0 < 6 * SHARE_INTERVAL) @(posedge bus_clk);
        if (commit_count[head] == 0) fail("scenario not reached: no drop commit");
        $display("%0t: DATA pin of die %0d opens during the commit", $time, two);
        open_pin[two] = 1'b1;
        wait_switched((DUTS'(1) << head) | (DUTS'(1) << one), 1,
                      commit_cycles + 10 * SHARE_INTERVAL);
        if (!drop_done) fail("scenario not reached: the replacing CONFIG was not lost");
        if (state[victim] != KVR_ST_JOIN) fail("the silent die did not join");
        if (active_mask[two] != '0 || switch_count[two] != 0) fail("the deaf die switched");
        if (epoch[head] < 2) fail("the first commit was not replaced");
        check_commit(head, (DUTS'(1) << head) | (DUTS'(1) << one), epoch[head], 4'b0011);
        if (leaders_running() != 1) fail("not one leader");
      end
      TEST_GO_LOST: begin
        // the GO of a drop commit is lost at index 1, which tri-states at F
        // and switches on with the leader's next commit
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        victim = die_of_index(2);
        drop_type = KVR_FT_CONFIG;
        drop_sender = head;
        drop_receiver = one;
        drop_mask = 24'h800000;
        drop_value = 24'h800000;
        drop_arm = 1'b1;
        share_stop[victim] = 1'b1;
        wait_switched(DUTS'(1) << head, 1, commit_cycles + 6 * SHARE_INTERVAL);
        if (!drop_done) fail("scenario not reached: no GO was lost");
        if (active_mask[one] != '0 || switch_count[one] != 0)
          fail("the die without GO did not tri-state at F");
        if (nogo_checks[one] != 1) fail("scenario not reached: F without GO was not checked");
        wait_switched(DUTS'(1) << one, 1, commit_cycles + 4 * SHARE_INTERVAL);
        if (switch_count[head] != 2) fail("the leader did not switch twice");
        if (state[victim] != KVR_ST_JOIN) fail("the silent die did not join");
        check_commit(head, (DUTS'(1) << head) | (DUTS'(1) << one), 2, 3'b011);
        if (leaders_running() != 1) fail("not one leader");
      end
      TEST_JOIN_FOLLOWER, TEST_JOIN_LEADER: begin
        // a follower, or the leader, is reset and joins again after the
        // drop commit, with its old index and entries
        start_stack();
        head = die_of_index(0);
        victim = (test == TEST_JOIN_LEADER) ? head : die_of_index(DUTS - 1);
        two = int'(index[victim]);
        one = int'(first_phase[victim]);
        t0 = now;
        pulse_reset(victim, 1000);
        wait_running(DUTS'(1) << victim, 60 * SHARE_INTERVAL);
        // the dies that hear themselves keep every phase on, even alone
        if (test == TEST_JOIN_FOLLOWER)
          for (int d = 0; d < DUTS; d++)
          if (d != victim && off_time[d] >= t0)
            fail($sformatf("die %0d tri-stated while the follower was away", d));
        if (index[victim] != two)
          fail($sformatf("the joiner took index %0d, not %0d", index[victim], two));
        if (acquire_rises[victim] != 1)
          fail("scenario not reached: the joiner did not acquire once");
        if (first_phase[victim] != one) fail("the joiner took another first phase");
        if (join_adds[die_of_index(test==TEST_JOIN_LEADER?1 : 0)] != 0)
          fail("entries appended for an index that owns entries");
        check_stack(die_of_index(test == TEST_JOIN_LEADER ? 1 : 0));
      end
      TEST_JOIN_GO_LOST: begin
        // protocol case P8: the GO of the add commit is lost at the joiner,
        // which must stay off at F and join again with a new TABLE
        start_stack();
        head   = die_of_index(0);
        victim = die_of_index(DUTS - 1);
        pulse_reset(victim, 1000);
        t0 = now;
        while (!joining[victim] && now - t0 < 30 * SHARE_INTERVAL) @(posedge bus_clk);
        if (!joining[victim]) fail("scenario not reached: the joiner took no grant");
        drop_type = KVR_FT_CONFIG;
        drop_sender = head;
        drop_receiver = victim;
        drop_mask = 24'h800000;
        drop_value = 24'h800000;
        drop_arm = 1'b1;
        wait_switched(DUTS'(1) << head, switch_count[head] + 1, commit_cycles + 4 * SHARE_INTERVAL);
        if (!drop_done) fail("scenario not reached: the GO was not lost");
        if (switch_count[victim] != 0 || active_mask[victim] != '0)
          fail("the joiner without GO switched");
        drop_arm = 1'b0;
        wait_running(DUTS'(1) << victim, 60 * SHARE_INTERVAL);
        if (sent_by[head][KVR_FT_TABLE] < 2 * members_phases(all_indices()))
          fail("the leader did not send TABLE again");
        check_stack(head);
      end
      TEST_JOIN_COLLIDE: begin
        // two followers are reset together and their JOIN frames meet in
        // arbitration
        start_stack();
        head = die_of_index(0);
        one  = die_of_index(DUTS - 2);
        two  = die_of_index(DUTS - 1);
        pulse_reset(one, 1000);
        pulse_reset(two, 10);
        t0 = now;
        while (!(tx_req[one] && tx_type[one] == KVR_FT_JOIN) && now - t0 < 10 * SHARE_INTERVAL)
        @(posedge bus_clk);
        bus_hold = 1'b1;
        t0 = now;
        while (!(tx_req[two] && tx_type[two] == KVR_FT_JOIN) && now - t0 < 2 * SHARE_INTERVAL)
        @(posedge bus_clk);
        if (!(tx_req[one] && tx_type[one] == KVR_FT_JOIN && tx_req[two] && tx_type[two] == KVR_FT_JOIN))
          fail("scenario not reached: the two JOIN frames were not requested together");
        $display("%0t: bus released with JOIN queued at dies %0d and %0d", $time, one, two);
        bus_hold = 1'b0;
        wait_running((DUTS'(1) << one) | (DUTS'(1) << two), 80 * SHARE_INTERVAL);
        check_stack(head);
      end
      TEST_MISMATCH: begin
        // the table of index 1 differs, it answers the shed commit with
        // JOIN, is dropped and joins again with the leader's table
        start_stack();
        head = die_of_index(0);
        victim = die_of_index(1);
        corrupt[victim] = 1'b1;
        shed(head, members_phases(all_indices()) - 2);
        t0 = now;
        while (state[victim] != KVR_ST_JOIN && now - t0 < 4 * SHARE_INTERVAL) @(posedge bus_clk);
        if (state[victim] != KVR_ST_JOIN) fail("the die with another table did not leave RUN");
        if (sent_by[victim][KVR_FT_ACK] != 0) fail("the die with another table sent ACK");
        if (live_mask[victim] != '0) fail("the die with another table kept its live mask in JOIN");
        wait_running(DUTS'(1) << victim, 60 * SHARE_INTERVAL);
        if (index[victim] != 1) fail($sformatf("the joiner took index %0d, not 1", index[victim]));
        check_stack(head);
      end
      TEST_SHED, TEST_ACTIVE_LOST: begin
        // a shed commit keeps the members and sets A; in active_lost the
        // first ACTIVE is lost at index 1, which must not answer until it
        // holds both frames
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        sent_before = active_rx[one];
        if (test == TEST_ACTIVE_LOST) begin
          drop_type = KVR_FT_ACTIVE;
          drop_sender = head;
          drop_receiver = one;
          drop_arm = 1'b1;
        end
        victim = members_phases(all_indices()) - 3;
        shed(head, victim);
        wait (commit_busy[head]);
        repeat (2000) @(posedge bus_clk);
        shed(head, 2);  // ignored while the commit is busy
        while (commit_busy[head]) begin
          @(posedge bus_clk);
          if (tx_req[one] && tx_type[one] == KVR_FT_ACK && active_rx[one] == sent_before)
            fail("index 1 answered a CONFIG without its ACTIVE");
        end
        wait_switched(all_dies(), 1, commit_cycles);
        if (test == TEST_ACTIVE_LOST) begin
          if (!drop_done) fail("scenario not reached: no ACTIVE was lost");
          if (sent_by[head][KVR_FT_ACTIVE] < 2) fail("the leader did not repeat ACTIVE");
        end
        check_commit(head, all_dies(), 1, all_indices());
        for (int d = 0; d < DUTS; d++) begin
          if (cfg_active_seen[d] != victim || active_count[d] != victim)
            fail($sformatf(
                 "die %0d A pending %0d, in force %0d, expected %0d",
                 d,
                 cfg_active_seen[d],
                 active_count[d],
                 victim
                 ));
          if (cfg_leader_seen[d] != 0)
            fail($sformatf("die %0d pending leader %0d", d, cfg_leader_seen[d]));
          if (cfg_ontime_seen[d] != 32'h0002_3400 + head)
            fail($sformatf("die %0d on-time %h", d, cfg_ontime_seen[d]));
          if (members[d] != all_indices()) fail($sformatf("die %0d members changed", d));
        end
        wait_cycles(2 * SHARE_INTERVAL);
        if (commit_count[head] != 1) fail("the shed request during the commit was not ignored");
      end
      TEST_P11, TEST_P12: begin
        // protocol cases P11 and P12: two joiners draw one JOIN id, and
        // both JOINs are delivered before the leader's GRANT. In P12 the
        // second of them is lost at the leader.
        start_stack();
        head = die_of_index(0);
        one = die_of_index(DUTS - 2);
        two = die_of_index(DUTS - 1);
        same_id = (DUTS'(1) << one) | (DUTS'(1) << two);
        lock_hold = same_id;
        pulse_reset(one, 1000);
        pulse_reset(two, 10);
        t0 = now;
        while (!(acquire[one] && acquire[two]) && now - t0 < 4 * SHARE_INTERVAL) @(posedge bus_clk);
        wait_cycles(16);
        same_id = '0;

        // first JOINs only once the leader grants again
        t0 = now;
        while (!(members[head] == index_bit(
            head
        ) && !commit_busy[head]) && now - t0 < commit_cycles + 8 * SHARE_INTERVAL)
        @(posedge bus_clk);
        if (members[head] != index_bit(head))
          fail("scenario not reached: the joiners were not dropped");
        lock_hold = '0;
        t0 = now;
        while (!(tx_req[one] && tx_type[one] == KVR_FT_JOIN) && now - t0 < 4 * SHARE_INTERVAL)
        @(posedge bus_clk);
        bus_hold = 1'b1;
        t0 = now;
        while (!(tx_req[two] && tx_type[two] == KVR_FT_JOIN) && now - t0 < 2 * SHARE_INTERVAL)
        @(posedge bus_clk);
        if (!(tx_req[one] && tx_req[two] && tx_type[one] == KVR_FT_JOIN &&
              tx_type[two] == KVR_FT_JOIN && tx_id[one] == tx_id[two]))
          fail("scenario not reached: the two JOIN frames with one id were not requested together");
        victim = (tx_payload[one] < tx_payload[two]) ? two : one;
        sent_before = sent_by[victim][KVR_FT_JOIN];
        if (test == TEST_P12) begin
          drop_type = KVR_FT_JOIN;
          drop_sender = victim;
          drop_receiver = head;
          drop_arm = 1'b1;
          watch_die = victim;
          watch_id = tx_id[victim];
          watch_on = 1'b1;
        end
        $display("%0t: bus released with JOIN id %02h queued at dies %0d and %0d", $time,
                 tx_id[one], one, two);
        // The first JOIN is delivered mid-frame, clear of the leader's guard.
        while (frame_count != (dpwm_period / 2 - FRAME_CYCLES % dpwm_period + dpwm_period) % dpwm_period)
        @(posedge bus_clk);
        mute[head] = 1'b1;
        bus_hold = 1'b0;
        t0 = now;
        while (sent_by[victim][KVR_FT_JOIN] == sent_before && now - t0 < 4 * FRAME_CYCLES)
        @(posedge bus_clk);
        mute[head] = 1'b0;
        if (test == TEST_P12 && !drop_done)
          fail("scenario not reached: no JOIN was lost at the leader");
        drop_arm = 1'b0;
        wait_running((DUTS'(1) << one) | (DUTS'(1) << two), 80 * SHARE_INTERVAL);
        check_stack(head);
      end
      TEST_P13: begin
        // protocol case P13: the last TABLE entry is lost at the first die to
        // hold a grant while a second joiner waits. Its index must not be
        // granted again before its grant has run out.
        start_stack();
        head = die_of_index(0);
        one  = die_of_index(DUTS - 2);
        two  = die_of_index(DUTS - 1);
        pulse_reset(one, 1000);
        pulse_reset(two, 10);
        t0 = now;
        while (!(joining[one] || joining[two]) && now - t0 < 30 * SHARE_INTERVAL)
        @(posedge bus_clk);
        if (!(joining[one] || joining[two])) fail("scenario not reached: no joiner took a grant");
        victim = joining[one] ? one : two;
        drop_type = KVR_FT_TABLE;
        drop_sender = head;
        drop_receiver = victim;
        drop_mask = 24'h000001;
        drop_value = 24'h000001;
        drop_arm = 1'b1;
        t0 = now;
        while (!drop_done && now - t0 < 4 * SHARE_INTERVAL) @(posedge bus_clk);
        if (!drop_done) fail("scenario not reached: the last TABLE entry was not lost");

        // A shed commit a million cycles later restarts the joiner's grant
        // limit with its CONFIG frames, and must restart the leader's too.
        wait_cycles(1000000);
        shed(head, 2);
        while (joining[victim] && now - t0 < 4 * 1048576) @(posedge bus_clk);
        $display("%0t: die %0d held its grant for %0d cycles", $time, victim, now - t0);
        if (now - t0 < 2097152 - 2 * SHARE_INTERVAL)
          fail("the joiner left its grant before the grant limit");
        drop_arm = 1'b0;
        wait_running((DUTS'(1) << one) | (DUTS'(1) << two), 120 * SHARE_INTERVAL);
        check_stack(head);
      end
      TEST_P14: begin
        // protocol case P14: the leader is reset right after a joiner's
        // second GRANT. The new leader later grants that index to the old
        // leader, and the first joiner must take no CONFIG of it.
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        two = die_of_index(DUTS - 2);
        victim = die_of_index(DUTS - 1);
        pulse_reset(victim, 1000);
        pulse_reset(two, 10);
        t0 = now;
        while (!(joining[victim] || joining[two]) && now - t0 < 30 * SHARE_INTERVAL)
        @(posedge bus_clk);
        if (!(joining[victim] || joining[two]))
          fail("scenario not reached: no joiner took a grant");
        for (int d = 0; d < DUTS; d++) if (joining[d]) victim = d;
        sent_before = int'(index[victim]);
        $display("%0t: die %0d holds a grant of index %0d, leader reset", $time, victim,
                 sent_before);
        pulse_reset(head, 1000);
        wait_running(all_dies(), 220 * SHARE_INTERVAL);
        if (!leader[one]) fail("index 1 does not lead");
        check_stack(one);
      end
      TEST_TWINS: begin
        // Two dies share clock, reset and pool, send one CLAIM and both
        // start. The enumeration must be voided, whichever die sees the
        // clash, and the dies enumerate again with one starter.
        int twins[2];
        int other;
        int running;
        bit voided_walk;
        twins[0] = twin_first;
        twins[1] = twin_second;
        $display("twins: dies %0d and %0d, fault %s", twin_first, twin_second, twin_fault);
        twin_merge = 1'b1;
        twin_hold = 1'b1;
        foreach (twins[t]) begin
          twin_pool[twins[t]] = 1'b1;
          rst_n[twins[t]] = 1'b1;
        end
        repeat (6000) @(posedge bus_clk);

        // Each starter hears the ANNOUNCE of one index 1 only, the followers
        // do not hear each other, and the first ENUM of the tag is lost at
        // the other starter. Only the later ENUM can then part the twins.
        if (twin_fault == "start_first") begin
          lose_types = 16'h1 << KVR_FT_ENUM;
          lose[twin_first][twin_second] = 1'b1;
          lose[twin_second][twin_first] = 1'b1;
          foreach (twins[t]) seq_delay[twins[t]] = 20000;
        end
        if (twin_fault == "enum_lost") begin
          lose_types = (16'h1 << KVR_FT_ENUM) | (16'h1 << KVR_FT_ANNOUNCE);
          lose[twin_first][twin_second] = 1'b1;
          lose[twin_second][twin_first] = 1'b1;
          for (int d = 0; d < DUTS; d++) begin
            if (d == twin_first || d == twin_second) continue;
            for (int r = 0; r < DUTS; r++) begin
              if (r != d && r != (d + DUTS - 1) % DUTS) lose[d][r] = 1'b1;
            end
          end
        end
        rst_n = '1;

        // the pools stay forced until both twins have left contention
        forever begin
          bit contending;
          contending = 1'b0;
          foreach (twins[t])
            if (state[twins[t]] == KVR_ST_LISTEN || state[twins[t]] == KVR_ST_CONTEND)
              contending = 1'b1;
          if (!contending) break;
          @(posedge bus_clk);
        end
        twin_pool = '0;

        // reset of the second twin once its token is on the ring, before
        // it can hear anything of the first
        if (twin_fault == "reset") begin
          while (token_sent[twin_second] == 0 && void_frames == 0) @(posedge bus_clk);
          if (void_frames == 0 && state[twin_second] == KVR_ST_RING && leader[twin_second])
            pulse_reset(twin_second, 1000);
          else fail("scenario not reached: the second twin did not start");
        end

        // the lost ENUM, then the other starter's ENUM or START reaches
        // every die
        if (twin_fault == "enum_lost" || twin_fault == "start_first") begin
          bit seen;
          seen = 1'b0;
          while (!seen && void_frames == 0) begin
            @(posedge bus_clk);
            foreach (twins[t]) begin
              if (sent_by[twins[t]][KVR_FT_ENUM] > 0) begin
                seen = 1'b1;
                other = twins[1-t];
              end
            end
          end
          if (!seen) fail("scenario not reached: a void came before any ENUM");
          $display("%0t: first ENUM lost at die %0d", $time, other);
          repeat (10) @(posedge bus_clk);
          lose = '0;
          lose_types = '1;

          // The other starter's ENUM is held until the walk has started, as
          // when it closes some 4,000 cycles later, or until the first
          // starter's START is out.
          mute[other] = 1'b1;
          if (twin_fault == "start_first") begin
            int first;
            int waited;
            first = (other == twin_first) ? twin_second : twin_first;
            waited = 0;
            while (sent_by[first][KVR_FT_START] == 0 && waited < 200000) begin
              @(posedge bus_clk);
              waited++;
            end
            if (sent_by[first][KVR_FT_START] == 0)
              fail("scenario not reached: the first starter sent no START");
            if (state[other] != KVR_ST_CHARGE)
              fail($sformatf("scenario not reached: die %0d in state %0d at START", other,
                             state[other]));
          end else begin
            repeat (3000) @(posedge bus_clk);
          end
          mute[other] = 1'b0;
        end

        wait_settled();
        check_invariants();
        if (!twins_seen) fail("the twins were never starters together");
        if (void_frames == 0) fail("no void ENUM was delivered");
        voided_walk = 1'b0;
        for (int d = 0; d < DUTS; d++) begin
          $display("twins: die %0d stopped %0d walks", d, abort_count[d]);
          if (abort_count[d] > 0) voided_walk = 1'b1;
        end
        if (twin_fault == "enum_lost" && !voided_walk)
          fail("scenario not reached: no walk was stopped by the void");
        // Whichever die voids, the end must hold one leader, unique indices
        // and agreement. A die reset in the voided enumeration can be left in
        // JOIN, which breaks the next ring, so the reference ring is checked
        // only when every die runs.
        head = -1;
        running = 0;
        for (int d = 0; d < DUTS; d++) begin
          if (state[d] == KVR_ST_RUN) running++;
          if (state[d] == KVR_ST_RUN && leader[d]) head = d;
        end
        $display("twins: %0d void ENUM frames, final starter die %0d, %0d running", void_frames,
                 head, running);
        if (head < 0) fail("no die leads after the void");
        else if (running == DUTS) check_reference(head);
      end
      TEST_OUTAGE: begin
        // The DATA pin of a follower opens just after its SHARE and closes
        // 2.25 intervals later, so the die is deaf but not yet dropped. It
        // asks to be re-added, and the leader's commit turns it on again.
        start_stack();
        head = die_of_index(0);
        victim = die_of_index(DUTS - 1);
        deaf_cycles = 2 * SHARE_INTERVAL;
        sent_before = sent_by[victim][KVR_FT_SHARE];
        while (sent_by[victim][KVR_FT_SHARE] == sent_before) @(posedge bus_clk);
        t0 = now;
        open_pin[victim] = 1'b1;
        $display("%0t: DATA pin of die %0d opens", $time, victim);
        while (active_mask[victim] != '0 && now - t0 < deaf_cycles + 64) @(posedge bus_clk);
        if (active_mask[victim] != '0) fail("the deaf die was not tri-stated in time");
        if (now - t0 < deaf_cycles - 2048) fail("the deaf die was tri-stated too early");
        wait_cycles(1);
        if (sync_off[victim]) fail("a deaf follower released SYNC");
        wait_cycles(t0 + deaf_cycles + SHARE_INTERVAL / 4 - now);
        open_pin[victim] = 1'b0;
        $display("%0t: DATA pin of die %0d closes", $time, victim);
        wait_switched(all_dies(), 1, 2 * commit_cycles + 8 * SHARE_INTERVAL);
        if (commit_count[head] != 1) fail($sformatf("%0d commits, not one", commit_count[head]));
        if (sent_by[victim][KVR_FT_ACK] < 2) fail("no re-add ACK and commit ACK from the die");
        if (leaders_running() != 1 || !leader[head]) fail("the leader changed");
        check_commit(head, all_dies(), 1, all_indices());
        for (int d = 0; d < DUTS; d++)
        if (d != victim && off_time[d] >= 0) fail($sformatf("die %0d tri-stated", d));
        if (sync_off[head]) fail("the leader holds SYNC released after its switch");
        check_stack(head);
      end
      TEST_LEADER_OUTAGE: begin
        // The leader's DATA pin opens just after its SHARE and closes 3.25
        // intervals later. It is off and releases SYNC after three
        // intervals, and its first frame read back after the close takes it
        // out of RUN into JOIN. The others heard that frame, elect index 1
        // after four more ticks, and index 1's first commit drops index 0.
        // The old leader joins again at index 0 with index 1's table. With
        // +entry_write index 2 writes its first entry absent while the
        // leader is deaf. No other die leaves RUN or tri-states, and the old
        // leader never sends CONFIG.
        bit write_on;
        write_on = $test$plusargs("entry_write");
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        two = die_of_index(2);
        sent_before = sent_by[head][KVR_FT_SHARE];
        while (sent_by[head][KVR_FT_SHARE] == sent_before) @(posedge bus_clk);
        t0 = now;
        open_pin[head] = 1'b1;
        $display("%0t: DATA pin of the leader, die %0d, opens", $time, head);
        while (active_mask[head] != '0 && now - t0 < 3 * SHARE_INTERVAL + 64) @(posedge bus_clk);
        if (active_mask[head] != '0)
          fail("the deaf leader was not tri-stated within three intervals");
        if (now - t0 < 3 * SHARE_INTERVAL - 2048) fail("the leader was tri-stated too early");
        wait_cycles(1);
        if (!sync_off[head]) fail("the deaf leader still has SYNC");
        if (write_on) begin
          sent_before = sent_by[two][KVR_FT_TABLE];
          entry_write[two] = 1'b1;
          while (sent_by[two][KVR_FT_TABLE] == sent_before &&
                 now - t0 < 3 * SHARE_INTERVAL + SHARE_INTERVAL / 4)
          @(posedge bus_clk);
          wait_cycles(64);
          if (sent_by[two][KVR_FT_TABLE] == sent_before || table_sum[one] != table_sum[two] ||
              table_sum[head] == table_sum[two])
            fail("scenario not reached: the entry write was not taken by the others alone");
        end
        wait_cycles(t0 + 3 * SHARE_INTERVAL + SHARE_INTERVAL / 4 - now);
        open_pin[head] = 1'b0;
        t1 = now;
        $display("%0t: DATA pin of die %0d closes", $time, head);
        while (state[head] != KVR_ST_JOIN && now - t1 < 2 * SHARE_INTERVAL) @(posedge bus_clk);
        if (state[head] != KVR_ST_JOIN) fail("the returning leader did not leave RUN for JOIN");
        wait_cycles(1);
        if (!acquire[head] || sync_off[head]) fail("the returning leader does not acquire SYNC");
        if (sent_by[one][KVR_FT_LEADER_CLAIM] != 0)
          fail("a die claimed before the leader's return");
        victim_bit = all_indices() & ~MAX_DIES'(1);
        wait_switched(all_dies() & ~(DUTS'(1) << head), 1, 2 * commit_cycles + 8 * SHARE_INTERVAL);
        if (leaders_running() != 1 || !leader[one]) fail("index 1 does not lead");
        check_commit(one, all_dies() & ~(DUTS'(1) << head), 1, victim_bit);
        wait_running(DUTS'(1) << head, 2 * commit_cycles + 8 * SHARE_INTERVAL);
        wait_cycles(2 * SHARE_INTERVAL);
        if (config_epochs[0] != '0) fail("the returning leader sent CONFIG");
        if (commit_count[head] != 0) fail("the returning leader started a commit");
        for (int d = 0; d < DUTS; d++) begin
          if (d != head && off_time[d] >= 0) fail($sformatf("die %0d tri-stated", d));
          if (d != head && join_time[d] >= 0) fail($sformatf("die %0d left RUN", d));
        end
        if (sync_off[one]) fail("the leader in force holds SYNC released");
        if (index[head] != 0) fail($sformatf("the old leader joined at index %0d", index[head]));
        check_stack(one);
      end
      TEST_LEADER_RETURN: begin
        // The leader's DATA pin opens just after its SHARE. It is deaf after
        // three intervals, the others elect index 1, and the pin closes at
        // the point that +close names: once index 1's LEADER_CLAIM is
        // delivered (claim), once its GO is (go), or after its switch
        // (switched). The old leader leaves RUN for JOIN at its first frame
        // read back, sends no CONFIG from then on, and joins again. Every
        // die ends in RUN with index 1 leading, and no other die leaves RUN.
        string close_at;
        if (!$value$plusargs("close=%s", close_at)) close_at = "go";
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        sent_before = sent_by[head][KVR_FT_SHARE];
        while (sent_by[head][KVR_FT_SHARE] == sent_before) @(posedge bus_clk);
        t0 = now;
        open_pin[head] = 1'b1;
        $display("%0t: DATA pin of the leader, die %0d, opens", $time, head);
        while (active_mask[head] != '0 && now - t0 < 3 * SHARE_INTERVAL + 64) @(posedge bus_clk);
        if (active_mask[head] != '0)
          fail("the deaf leader was not tri-stated within three intervals");
        if (now - t0 < 3 * SHARE_INTERVAL - 2048) fail("the leader was tri-stated too early");
        wait_cycles(1);
        if (!sync_off[head]) fail("the deaf leader still has SYNC");
        if (sent_by[one][KVR_FT_LEADER_CLAIM] != 0) fail("a die claimed while the leader lived");
        case (close_at)
          "claim":
          while (sent_by[one][KVR_FT_LEADER_CLAIM] == 0 && now - t0 < 8 * SHARE_INTERVAL)
          @(posedge bus_clk);
          "switched":
          while (switch_count[one] == 0 && now - t0 < 8 * SHARE_INTERVAL + 2 * commit_cycles)
          @(posedge bus_clk);
          default:
          while (!(config_time[1] >= 0 && config_go[1]) && now - t0 < 8 * SHARE_INTERVAL + commit_cycles)
          @(posedge bus_clk);
        endcase
        t1 = now;
        open_pin[head] = 1'b0;
        $display("%0t: DATA pin of die %0d closes (%s)", $time, head, close_at);
        other_epochs = '0;
        for (int i = 1; i < 8; i++) other_epochs |= config_epochs[i];
        if (close_at == "claim" && sent_by[one][KVR_FT_LEADER_CLAIM] == 0)
          fail("scenario not reached: no LEADER_CLAIM of index 1");
        if (close_at != "claim" && other_epochs == '0)
          fail("scenario not reached: no CONFIG of index 1");
        head_epochs = config_epochs[0];
        while (state[head] != KVR_ST_JOIN && now - t1 < 2 * SHARE_INTERVAL) @(posedge bus_clk);
        if (state[head] != KVR_ST_JOIN) fail("the returning leader did not leave RUN for JOIN");
        wait_running(all_dies(), 3 * commit_cycles + 12 * SHARE_INTERVAL);
        wait_cycles(2 * SHARE_INTERVAL);
        if (config_epochs[0] != head_epochs)
          fail("the returning leader sent CONFIG after its return");
        if (leaders_running() != 1) fail("not one leader");
        for (int d = 0; d < DUTS; d++) begin
          if (leader[d] && run[d]) victim = d;
          if (d != head && join_time[d] >= 0) fail($sformatf("die %0d left RUN", d));
        end
        if (sync_off[victim]) fail("the leader in force holds SYNC released");
        if (victim != one)
          fail($sformatf("die %0d leads, not the new leader die %0d", victim, one));
        check_stack(victim);
      end
      TEST_OWN_INDEX: begin
        // The SHARE stand-in of index 2 sends with index 1. The die at
        // index 1 leaves RUN, is dropped and joins again at index 1.
        start_stack();
        head = die_of_index(0);
        victim = die_of_index(1);
        one = die_of_index(2);
        spoof_index = 1;
        spoof[one] = 1'b1;
        t0 = now;
        while (state[victim] != KVR_ST_JOIN && now - t0 < 2 * SHARE_INTERVAL) @(posedge bus_clk);
        spoof[one] = 1'b0;
        if (state[victim] != KVR_ST_JOIN) fail("the die at the named index stayed in RUN");
        if (active_mask[victim] != '0) fail("the die that left RUN is not tri-stated");
        if (state[one] != KVR_ST_RUN || state[head] != KVR_ST_RUN) fail("another die left RUN");
        wait_running(DUTS'(1) << victim, 60 * SHARE_INTERVAL);
        check_stack(head);
      end
      TEST_PULL_CUT: begin
        // Nothing a follower sends reaches the line, but it still receives.
        // It is deaf after two intervals, leaves RUN at the next frame of
        // another die, and joins once its pull works again.
        start_stack();
        head = die_of_index(0);
        victim = die_of_index(DUTS - 1);
        t0 = now;
        cut[victim] = 1'b1;
        while (state[victim] != KVR_ST_JOIN && now - t0 < 3 * SHARE_INTERVAL) @(posedge bus_clk);
        if (state[victim] != KVR_ST_JOIN) fail("the die that cannot send stayed in RUN");
        if (off_time[victim] < t0 || off_time[victim] - t0 > 2 * SHARE_INTERVAL + 64)
          fail("the die that cannot send was not tri-stated within two intervals");
        wait_cycles(2 * SHARE_INTERVAL);
        cut[victim] = 1'b0;
        wait_running(DUTS'(1) << victim, 60 * SHARE_INTERVAL);
        check_stack(head);
      end
      TEST_SHED_FULL: begin
        // place of each round's full switch, in two sets, so that each new
        // place meets A in force of 0 and not 0
        int places[$];
        int set;
        if (!$value$plusargs("full_set=%d", set)) set = 1;
        if (set == 3)
          places = '{FULL_LATE_ACK, FULL_NONE, FULL_NONE, FULL_LATE_ACK};
        else if (set == 1)
          places = '{
              FULL_BEFORE_GO,
              FULL_AT_F,
              FULL_NONE,
              FULL_AFTER_GO,
              FULL_NONE,
              FULL_AT_F,
              FULL_NONE,
              FULL_FOLLOWERS_FIRST,
              FULL_GO_LOST,
              FULL_NONE,
              FULL_ACK_MISSING
          };
        else
          places = '{
              FULL_AFTER_GO,
              FULL_NONE,
              FULL_BEFORE_GO,
              FULL_NONE,
              FULL_AT_F,
              FULL_NONE,
              FULL_LEADER_FIRST,
              FULL_ACK_MISSING,
              FULL_FOLLOWERS_FIRST,
              FULL_NONE,
              FULL_GO_LOST
          };
        start_stack();
        head = die_of_index(0);
        full_phases = 6'(members_phases(all_indices()));
        foreach (places[round]) begin
          shed_full_round(head, round, places[round]);
          while (commit_busy != '0) @(posedge bus_clk);
          wait_cycles(4 * dpwm_period);
        end
        check_stack(head);
      end
      TEST_RECOMMIT: begin
        // With phases shed, index 1 misses the GO of the next shed commit
        // (+recommit=old_epoch), or the last die goes deaf and asks to be
        // re-added (+recommit=readd). The leader's recommit must carry A 0.
        string kind;
        int n;
        int recommit_epoch;
        if (!$value$plusargs("recommit=%s", kind)) kind = "old_epoch";
        start_stack();
        head = die_of_index(0);
        one = die_of_index(1);
        n = members_phases(all_indices());
        full_phases = 6'(n);
        shed(head, n - 2);
        wait_switched(all_dies(), 1, commit_cycles);
        for (int d = 0; d < DUTS; d++)
        if (int'(active_count[d]) != n - 2)
          fail($sformatf("scenario not reached: die %0d A %0d, expected %0d", d, active_count[d],
                         n - 2));
        if (kind == "old_epoch") begin
          drop_type = KVR_FT_CONFIG;
          drop_sender = head;
          drop_receiver = one;
          drop_mask = 24'h800000;
          drop_value = 24'h800000;
          drop_arm = 1'b1;
          shed(head, n - 3);
          wait_switched(DUTS'(1) << head, 2, commit_cycles + 6 * SHARE_INTERVAL);
          if (!drop_done) fail("scenario not reached: no GO was lost");
          if (active_mask[one] != '0 || switch_count[one] != 1)
            fail("scenario not reached: the die without GO did not tri-state at F");
          for (int d = 0; d < DUTS; d++)
          if (d != one && int'(active_count[d]) != n - 3)
            fail($sformatf("scenario not reached: die %0d A %0d after the second shed commit", d,
                           active_count[d]));
          recommit_epoch = int'(epoch[head]) + 1;
        end else if (kind == "readd") begin
          victim = die_of_index(DUTS - 1);
          deaf_cycles = 2 * SHARE_INTERVAL;
          sent_before = sent_by[victim][KVR_FT_SHARE];
          while (sent_by[victim][KVR_FT_SHARE] == sent_before) @(posedge bus_clk);
          t0 = now;
          open_pin[victim] = 1'b1;
          $display("%0t: DATA pin of die %0d opens", $time, victim);
          while (active_mask[victim] != '0 && now - t0 < deaf_cycles + 64) @(posedge bus_clk);
          if (active_mask[victim] != '0) fail("scenario not reached: the deaf die was not tri-stated");
          wait_cycles(t0 + deaf_cycles + SHARE_INTERVAL / 4 - now);
          open_pin[victim] = 1'b0;
          $display("%0t: DATA pin of die %0d closes", $time, victim);
          recommit_epoch = int'(epoch[head]) + 1;
        end else begin
          fail($sformatf("no recommit named %s", kind));
          recommit_epoch = -1;
        end
        wait_full_set(head, 2 * commit_cycles + 8 * SHARE_INTERVAL);
        check_recommit(head, recommit_epoch);
        if (leaders_running() != 1 || !leader[head]) fail("the leader changed");
        check_stack(head);
      end
      default:
      if (scenario == "") fail("no +scenario=NAME plusarg");
      else fail($sformatf("no scenario named %s", scenario));
    endcase

    $display("frames on the bus: %0d", frames_sent);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // An index at or above MAX_DIES is never taken, in any state.
  always @(posedge bus_clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (rst_n[d] && index_valid[d] && index[d] >= MAX_DIES)
        fail($sformatf("die %0d took index %0d", d, index[d]));
    end
  end

  // The leader never heard the lost JOIN, so a second JOIN of the same
  // nonce and attempt can only answer the other joiner's GRANT.
  always @(posedge bus_clk) begin
    if (watch_on && tx_req[watch_die] && tx_type[watch_die] == KVR_FT_JOIN &&
        tx_id[watch_die] == (watch_id | 8'h01)) begin
      fail($sformatf("die %0d took the GRANT of the other joiner's JOIN %02h", watch_die, watch_id
           ));
      watch_on <= 1'b0;
    end
  end

  // A granted index is held by one joiner at a time.
  always @(posedge bus_clk) begin
    if (grant_check) begin
      for (int a = 0; a < DUTS; a++) begin
        for (int b = 0; b < a; b++) begin
          if (rst_n[a] && rst_n[b] && joining[a] && joining[b] && index[a] == index[b]) begin
            fail($sformatf("dies %0d and %0d both hold a grant of index %0d", a, b, index[a]));
            grant_check <= 1'b0;
          end
        end
      end
    end
  end

  // Two dies in RING with the leader flag at once
  always @(posedge bus_clk) begin
    int starters;
    starters = 0;
    for (int d = 0; d < DUTS; d++) if (rst_n[d] && state[d] == KVR_ST_RING && leader[d]) starters++;
    if (starters > 1 && !two_starters) begin
      two_starters <= 1'b1;
      $display("%0t: two starters at once", $time);
    end
  end

  // WATCHDOG
  initial begin
    repeat (20_000_000) @(posedge bus_clk);
    $display("TEST FAILED: watchdog at 20,000,000 cycles");
    $finish;
  end

endmodule

bind tb_enum kvr_enum_stack_checker #(
    .DIES        (DUTS),
    .ELECT_CYCLES(8 * SHARE_INTERVAL)
) u_enum_stack_checker (
    .clk        (bus_clk),
    .rst_n      (rst_n & {DUTS{!twin_hold}}),
    .startup    (!faults_on),
    .state      (state),
    .index      (index),
    .leader     (leader),
    .dies       (dies),
    .phases     (phases),
    .run        (run)
);
