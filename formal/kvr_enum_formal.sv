module kvr_enum_formal #(
    parameter PHASES_PER_DIE = 1,
    parameter MAX_DIES = 4,
    parameter FRAME_CYCLES = 1,
    parameter HOP_MAX = 2,  // token hop, 1 to HOP_MAX cycles
    parameter SEQ_MAX = 2,  // charge walk, 1 to SEQ_MAX cycles
    parameter LISTEN_CYCLES = 8,
    parameter RING_QUIET_CYCLES = 6,
    parameter FOLLOW_QUIET_CYCLES = 10,
    parameter CHARGE_QUIET_CYCLES = 12,
    parameter BACKOFF_W = 1,
    parameter BACKOFF_SHIFT = 1,
    parameter CLOSE_W = 1,
    parameter GUARD_QUIET_CYCLES = 2,
    parameter RELEASE_MAX = 0,  // last cycle at which a die may leave reset
    parameter SHARE_MAX = 2,  // idle cycles after a SHARE before the next request
    parameter RESET_MAX = 0,  // last cycle of a die reset, 0 for none
    parameter STUCK_RING = 0,  // one RIN may be stuck from reset
    parameter LOSE_FRAME = 0,  // one frame may be lost at one receiver
    parameter TICK_CYCLES = 0,  // interval tick of the run module, 0 leaves it as built
    parameter LEADER_LOSS = 0,  // the leader is reset once every die runs
    parameter FINISH_CYCLES = 255,  // every die in RUN or JOIN this long after the last release
    parameter ELECT_CYCLES = 0  // a new leader this long after the leader's reset
) (
    input wire clk,

    // FREE INPUTS
    input wire [2:0][PHASES_PER_DIE-1:0] phase_en,
    input wire [2:0][PHASES_PER_DIE-1:0] share_absent,
    input wire [2:0][PHASES_PER_DIE-1:0] phase_fault,
    input wire [2:0][PHASES_PER_DIE*10-1:0] isense,
    input wire [2:0][PHASES_PER_DIE-1:0] isense_valid,
    input wire [2:0] rin_sync,
    input wire [2:0] frame_start,
    input wire [2:0][1:0] hop_pick,
    input wire [2:0][1:0] seq_pick,
    input wire [2:0] release_now,
    input wire [2:0] reset_now,
    input wire [2:0] stuck_pick,
    input wire [2:0] lose_pick,
    input wire [2:0] share_now,
    input wire [2:0][3:0] tick_phase
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"

  localparam DIES = 3;
  localparam P = PHASES_PER_DIE;
  localparam FRAME_W = KVR_FTYPE_W + KVR_FID_W + KVR_PAYLOAD_W;
  localparam [15:0] SHARE_INTERVAL = TICK_CYCLES != 0 ? 16'd1 : 16'd128;

  // CYCLE COUNT
  reg init_q = 1'b1;
  reg [7:0] cycle_q = 8'd0;

  always @(posedge clk) begin
    init_q <= 1'b0;
    if (!init_q && cycle_q != 8'hff) cycle_q <= cycle_q + 1'b1;
  end

  // DIE STATE SUMMARY
  wire [DIES-1:0][KVR_STATE_W-1:0] state;
  wire [DIES-1:0][KVR_DIE_W-1:0] index;
  wire [DIES-1:0] index_valid;
  wire [DIES-1:0] leader;
  wire [DIES-1:0][KVR_NDIE_W-1:0] dies;
  wire [DIES-1:0][KVR_NPHASE_W-1:0] phases;
  wire [DIES-1:0][P-1:0] live_mask;
  wire [DIES-1:0] run;
  wire [DIES-1:0][KVR_EPOCH_W-1:0] epoch;
  wire all_run = &run;

  // RESETS
  // Every die leaves reset at a free cycle up to RELEASE_MAX. One die may be
  // reset again once, up to RESET_MAX, and leaves reset by RESET_MAX + 8.
  // With LEADER_LOSS the leader is reset once every die runs, and comes back
  // at a free cycle.
  reg [DIES-1:0] rst_n_q;
  reg [DIES-1:0] reset_used_q;
  reg loss_q;
  reg [7:0] loss_cycle_q;
  reg [7:0] release_cycle_q;  // last release of any die
  wire [DIES-1:0] rst_n = rst_n_q;
  wire reset_free = RESET_MAX != 0 && cycle_q < RESET_MAX && reset_used_q == {DIES{1'b0}};
  wire loss_due = LEADER_LOSS != 0 && !loss_q && all_run;
  wire [DIES-1:0] release_due;
  for (genvar k = 0; k < DIES; k = k + 1) begin : g_release
    assign release_due[k] = release_now[k] ||
        (loss_q ? 1'b0 : reset_used_q[k] ? cycle_q >= RESET_MAX + 8 : cycle_q >= RELEASE_MAX);
  end

  integer d;
  always @(posedge clk) begin
    if (init_q) begin
      rst_n_q <= {DIES{1'b0}};
      reset_used_q <= {DIES{1'b0}};
      loss_q <= 1'b0;
      loss_cycle_q <= 8'd0;
      release_cycle_q <= 8'd0;
    end else begin
      for (d = 0; d < DIES; d = d + 1) begin
        if (!rst_n_q[d] && release_due[d]) begin
          rst_n_q[d] <= 1'b1;
          release_cycle_q <= cycle_q;
        end
        if (rst_n_q[d] && reset_free && reset_now[d]) begin
          rst_n_q[d] <= 1'b0;
          reset_used_q[d] <= 1'b1;
        end
        if (loss_due && leader[d]) begin
          rst_n_q[d] <= 1'b0;
          loss_q <= 1'b1;
          loss_cycle_q <= cycle_q;
        end
      end
    end
  end

  wire settled = &rst_n && (cycle_q >= RELEASE_MAX);

  // DIE PORTS
  wire [DIES-1:0] tx_req;
  wire [DIES-1:0][KVR_FTYPE_W-1:0] tx_type;
  wire [DIES-1:0][KVR_FID_W-1:0] tx_id;
  wire [DIES-1:0][KVR_PAYLOAD_W-1:0] tx_payload;
  wire [DIES-1:0] ring_req;
  wire [DIES-1:0][KVR_FID_W-1:0] ring_id;
  wire [DIES-1:0][KVR_PAYLOAD_W-1:0] ring_payload;
  wire [DIES-1:0] charge_start;

  // SHARE STAND-IN
  // A running die sends SHARE at free times, at most SHARE_MAX cycles apart,
  // or at its interval tick when the tick is scaled.
  reg [DIES-1:0] share_req_q;
  reg [DIES-1:0][7:0] share_gap_q;
  reg [DIES-1:0] share_done_q;
  wire [DIES-1:0] tick;

  for (genvar k = 0; k < DIES; k = k + 1) begin : g_share
    wire due = TICK_CYCLES != 0 ? tick[k] : (share_now[k] || share_gap_q[k] >= SHARE_MAX);
    always @(posedge clk) begin
      if (!rst_n[k] || !run[k]) begin
        share_req_q[k] <= 1'b0;
        share_gap_q[k] <= 8'd0;
      end else begin
        if (!share_req_q[k] && due) begin
          share_req_q[k] <= 1'b1;
        end else if (share_done_q[k]) begin
          share_req_q[k] <= 1'b0;
        end
        if (share_done_q[k]) share_gap_q[k] <= 8'd0;
        else if (!share_req_q[k] && share_gap_q[k] != 8'hff)
          share_gap_q[k] <= share_gap_q[k] + 1'b1;
      end
    end
  end

  // BUS
  // One frame in flight, lowest type, id and payload wins, delivered to every
  // die in the same cycle after FRAME_CYCLES and followed by one idle cycle.
  // Requester 2k is the enumeration unit of die k, 2k + 1 its SHARE.
  localparam BUS_IDLE = 2'd0;
  localparam BUS_BUSY = 2'd1;
  localparam BUS_GAP = 2'd2;

  reg [1:0] bus_phase_q;
  reg [3:0] bus_count_q;
  reg [2:0] bus_sender_q;
  reg [FRAME_W-1:0] bus_frame_q;
  reg [DIES-1:0] rx_valid_q;
  reg [DIES-1:0] rx_own_q;
  reg [DIES-1:0] tx_done_q;
  reg lost_q;  // the one lost frame has been used

  wire [2*DIES-1:0] req;
  wire [2*DIES-1:0][FRAME_W-1:0] req_frame;
  for (genvar k = 0; k < DIES; k = k + 1) begin : g_req
    assign req[2*k] = tx_req[k] && rst_n[k];
    assign req_frame[2*k] = {tx_type[k], tx_id[k], tx_payload[k]};
    assign req[2*k+1] = share_req_q[k] && rst_n[k];
    assign req_frame[2*k+1] = {KVR_FT_SHARE, index[k], epoch[k], 24'd0};
  end

  reg arb_valid;
  reg [2:0] arb_req;
  reg [FRAME_W-1:0] arb_frame;
  integer r;
  always @* begin
    arb_valid = 1'b0;
    arb_req   = 3'd0;
    arb_frame = {FRAME_W{1'b1}};
    for (r = 0; r < 2 * DIES; r = r + 1) begin
      if (req[r] && (!arb_valid || req_frame[r] < arb_frame)) begin
        arb_valid = 1'b1;
        arb_req   = r[2:0];
        arb_frame = req_frame[r];
      end
    end
  end

  wire [1:0] sender_die = bus_sender_q[2:1];
  wire deliver = bus_phase_q == BUS_BUSY && bus_count_q == FRAME_CYCLES;
  // At most one receiver other than the sender misses the frame.
  wire lose_any = LOSE_FRAME != 0 && !lost_q && deliver && |lose_pick;

  always @(posedge clk) begin
    rx_valid_q <= {DIES{1'b0}};
    rx_own_q <= {DIES{1'b0}};
    tx_done_q <= {DIES{1'b0}};
    share_done_q <= {DIES{1'b0}};
    if (init_q) begin
      bus_phase_q <= BUS_IDLE;
      bus_count_q <= 4'd0;
      bus_sender_q <= 3'd0;
      bus_frame_q <= {FRAME_W{1'b0}};
      lost_q <= 1'b0;
    end else begin
      case (bus_phase_q)
        BUS_IDLE: begin
          if (arb_valid) begin
            bus_phase_q  <= BUS_BUSY;
            bus_count_q  <= 4'd1;
            bus_sender_q <= arb_req;
            bus_frame_q  <= arb_frame;
          end
        end
        BUS_BUSY: begin
          bus_count_q <= bus_count_q + 1'b1;
          if (deliver) begin
            bus_phase_q <= BUS_GAP;
            // A sender reset in mid-frame leaves a broken frame that every die discards.
            if (rst_n[sender_die]) begin
              rx_valid_q <= rst_n & ~(lose_any ? lose_pick : {DIES{1'b0}});
              rx_own_q[sender_die] <= 1'b1;
            end
            if (bus_sender_q[0]) share_done_q[sender_die] <= 1'b1;
            else tx_done_q[sender_die] <= 1'b1;
            if (lose_any) lost_q <= 1'b1;
          end
        end
        default: bus_phase_q <= BUS_IDLE;
      endcase
    end
  end

  wire bus_idle = bus_phase_q == BUS_IDLE;
  wire bus_active = bus_phase_q == BUS_BUSY;
  wire [KVR_FTYPE_W-1:0] rx_type = bus_frame_q[FRAME_W-1-:KVR_FTYPE_W];
  wire [KVR_FID_W-1:0] rx_id = bus_frame_q[KVR_PAYLOAD_W+:KVR_FID_W];
  wire [KVR_PAYLOAD_W-1:0] rx_payload = bus_frame_q[KVR_PAYLOAD_W-1:0];

  // RING, ROUT of die k to RIN of die k + 1
  // A stuck RIN delivers no token for the whole run.
  reg [DIES-1:0] hop_busy_q;
  reg [DIES-1:0][2:0] hop_count_q;
  reg [DIES-1:0] ring_done_q;
  reg [DIES-1:0] ring_rx_valid_q;
  reg [DIES-1:0][KVR_FID_W-1:0] ring_rx_id_q;
  reg [DIES-1:0][KVR_PAYLOAD_W-1:0] ring_rx_payload_q;
  reg [DIES-1:0] stuck_q;

  always @(posedge clk) begin
    if (init_q) stuck_q <= STUCK_RING != 0 ? stuck_pick : {DIES{1'b0}};
  end

  for (genvar k = 0; k < DIES; k = k + 1) begin : g_ring
    localparam NEXT = (k + 1) % DIES;
    wire [2:0] hop_cycles = {1'b0, hop_pick[k]} + 3'd1;

    always @(posedge clk) begin
      ring_done_q[k] <= 1'b0;
      ring_rx_valid_q[NEXT] <= 1'b0;
      if (init_q) begin
        hop_busy_q[k] <= 1'b0;
        hop_count_q[k] <= 3'd0;
        ring_rx_id_q[NEXT] <= {KVR_FID_W{1'b0}};
        ring_rx_payload_q[NEXT] <= {KVR_PAYLOAD_W{1'b0}};
      end else if (!rst_n[k]) begin
        hop_busy_q[k] <= 1'b0;
      end else if (!hop_busy_q[k]) begin
        if (ring_req[k] && !ring_done_q[k]) begin
          hop_busy_q[k]  <= 1'b1;
          hop_count_q[k] <= hop_cycles;
        end
      end else if (hop_count_q[k] == 3'd1) begin
        hop_busy_q[k] <= 1'b0;
        ring_done_q[k] <= 1'b1;
        ring_rx_valid_q[NEXT] <= rst_n[NEXT] && !stuck_q[NEXT];
        ring_rx_id_q[NEXT] <= ring_id[k];
        ring_rx_payload_q[NEXT] <= ring_payload[k];
      end else begin
        hop_count_q[k] <= hop_count_q[k] - 1'b1;
      end
    end
  end

  // PHASE PRESENCE, sampled once and held
  reg [DIES-1:0][P-1:0] phase_en_q;
  reg [DIES-1:0][P-1:0] share_absent_q;
  reg [DIES-1:0][P-1:0] phase_fault_q;

  always @(posedge clk) begin
    if (init_q) begin
      phase_en_q     <= phase_en;
      share_absent_q <= share_absent;
      phase_fault_q  <= phase_fault;
    end
  end

  // DIES AND SEQUENCER STAND-INS
  reg [DIES-1:0] seq_done_q;
  reg [DIES-1:0][2:0] seq_count_q;
  reg [DIES-1:0][3:0] tick_count_q;

  for (genvar k = 0; k < DIES; k = k + 1) begin : g_die
    always @(posedge clk) begin
      if (!rst_n[k]) begin
        seq_done_q[k]  <= 1'b0;
        seq_count_q[k] <= 3'd0;
      end else if (charge_start[k]) begin
        seq_done_q[k]  <= 1'b0;
        seq_count_q[k] <= {1'b0, seq_pick[k]} + 3'd1;
      end else if (seq_count_q[k] == 3'd1) begin
        seq_done_q[k]  <= 1'b1;
        seq_count_q[k] <= 3'd0;
      end else if (seq_count_q[k] != 3'd0) begin
        seq_count_q[k] <= seq_count_q[k] - 1'b1;
      end
    end

    // Scaled interval tick, every TICK_CYCLES in RUN from a free phase. The
    // proof script frees run_tick_q, and the tick is tied to this count.
    always @(posedge clk) begin
      if (!rst_n[k] || !run[k]) tick_count_q[k] <= tick_phase[k];
      else if (tick_count_q[k] >= TICK_CYCLES - 1) tick_count_q[k] <= 4'd0;
      else tick_count_q[k] <= tick_count_q[k] + 1'b1;
    end
    assign tick[k] = TICK_CYCLES != 0 && run[k] && tick_count_q[k] >= TICK_CYCLES - 1;

    kvr_enum #(
        .PHASES_PER_DIE     (P),
        .MAX_DIES           (MAX_DIES),
        .LISTEN_CYCLES      (LISTEN_CYCLES),
        .RING_QUIET_CYCLES  (RING_QUIET_CYCLES),
        .FOLLOW_QUIET_CYCLES(FOLLOW_QUIET_CYCLES),
        .CHARGE_QUIET_CYCLES(CHARGE_QUIET_CYCLES),
        .BACKOFF_W          (BACKOFF_W),
        .BACKOFF_SHIFT      (BACKOFF_SHIFT),
        .CLOSE_W            (CLOSE_W),
        .GUARD_QUIET_CYCLES (GUARD_QUIET_CYCLES)
    ) u_enum (
        .clk                (clk),
        .rst_n              (rst_n[k]),
        .enable_i           (1'b1),
        .phase_en_i         (phase_en_q[k]),
        .share_absent_i     (share_absent_q[k]),
        .prot_phase_fault_i (phase_fault_q[k]),
        .isense_i           (isense[k]),
        .isense_valid_i     (isense_valid[k]),
        .rx_valid_i         (rx_valid_q[k]),
        .rx_type_i          (rx_type),
        .rx_id_i            (rx_id),
        .rx_payload_i       (rx_payload),
        .rx_own_i           (rx_own_q[k]),
        .link_own_fail_i    (1'b0),
        .link_bus_idle_i    (bus_idle),
        .link_bus_active_i  (bus_active),
        .tx_req_o           (tx_req[k]),
        .tx_type_o          (tx_type[k]),
        .tx_id_o            (tx_id[k]),
        .tx_payload_o       (tx_payload[k]),
        .tx_done_i          (tx_done_q[k]),
        .rin_sync_i         (rin_sync[k]),
        .ring_toggle_o      (),
        .ring_tx_req_o      (ring_req[k]),
        .ring_tx_id_o       (ring_id[k]),
        .ring_tx_payload_o  (ring_payload[k]),
        .ring_tx_done_i     (ring_done_q[k]),
        .ring_rx_valid_i    (ring_rx_valid_q[k]),
        .ring_rx_id_i       (ring_rx_id_q[k]),
        .ring_rx_payload_i  (ring_rx_payload_q[k]),
        .dpwm_frame_start_i (frame_start[k]),
        .enum_frame_align_o (),
        .seq_charge_start_o (charge_start[k]),
        .seq_charge_abort_o (),
        .seq_done_i         (seq_done_q[k]),
        .seq_phases_i       (phases[k]),
        .seq_next_phases_i  (phases[k]),
        .seq_table_sum_i    (8'd0),
        .seq_table_sent_i   (1'b0),
        .seq_local_charge_i ({P{18'h3ffff}}),
        .share_interval_i   (SHARE_INTERVAL),
        .share_shed_req_i   (1'b0),
        .share_shed_count_i (6'd0),
        .vloop_ontime_i     (18'd0),
        .lock_locked_i      (1'b0),
        .enum_acquire_o     (),
        .enum_state_o       (state[k]),
        .enum_index_o       (index[k]),
        .enum_index_valid_o (index_valid[k]),
        .enum_leader_o      (leader[k]),
        .enum_dies_o        (dies[k]),
        .enum_phases_o      (phases[k]),
        .enum_first_phase_o (),
        .enum_live_mask_o   (live_mask[k]),
        .enum_active_mask_o (),
        .enum_epoch_o       (epoch[k]),
        .enum_frame_num_o   (),
        .enum_run_o         (run[k]),
        .enum_softstart_o   (),
        .enum_cfg_start_o   (),
        .enum_cfg_members_o (),
        .enum_cfg_switch_o  (),
        .enum_cfg_active_o  (),
        .enum_cfg_leader_o  (),
        .enum_cfg_ontime_o  (),
        .enum_active_count_o(),
        .enum_members_o     (),
        .enum_leader_index_o(),
        .enum_commit_busy_o (),
        .lock_full_switch_i (1'b0),
        .seq_full_phases_i  ('0),
        .enum_cfg_cancel_o  (),
        .enum_exchange_o    (),
        .enum_sync_off_o    (),
        .enum_table_send_o  (),
        .enum_joining_o     (),
        .enum_join_add_o    (),
        .enum_join_index_o  (),
        .enum_join_live_o   ()
    );

    // FREE INPUT LIMITS
    always @* begin
      assume (hop_pick[k] < HOP_MAX);
      assume (seq_pick[k] < SEQ_MAX);
      assume (tick_phase[k] < TICK_CYCLES || tick_phase[k] == 4'd0);
      if (rst_n[k]) assume (u_enum.u_run.run_tick_q == (tick[k] ? 24'hffffff : 24'd0));
    end
  end

  // DISTINCT TAGS
  // The specification assumes distinct nonces. We assume the stronger rule
  // that nonce[11:0], the tag, differs between dies that have drawn one.
  // Only the order of nonces matters to the rules, so a drawn nonce is
  // taken below 8, which still gives every order of three dies on every draw.
  wire [DIES-1:0] drawn;
  wire [DIES-1:0][11:0] tag;
  for (genvar k = 0; k < DIES; k = k + 1) begin : g_tag
    assign drawn[k] = rst_n[k] && g_die[k].u_enum.u_start.enum_claim_drawn_q;
    assign tag[k]   = g_die[k].u_enum.u_start.enum_nonce_q[11:0];
  end

  always @* begin
    if (drawn[0]) assume (g_die[0].u_enum.u_start.enum_nonce_q < 32'd8);
    if (drawn[1]) assume (g_die[1].u_enum.u_start.enum_nonce_q < 32'd8);
    if (drawn[2]) assume (g_die[2].u_enum.u_start.enum_nonce_q < 32'd8);
    if (drawn[0] && drawn[1]) assume (tag[0] != tag[1]);
    if (drawn[0] && drawn[2]) assume (tag[0] != tag[2]);
    if (drawn[1] && drawn[2]) assume (tag[1] != tag[2]);
    assume ((stuck_pick & (stuck_pick - 3'd1)) == 3'd0);
    assume ((lose_pick & (lose_pick - 3'd1)) == 3'd0);
    assume (!(lose_pick[sender_die] && deliver));
    assume ((reset_now & (reset_now - 3'd1)) == 3'd0);
  end

  // RESULT CHECKS
  reg [KVR_NPHASE_W-1:0] live_total;
  integer phase;
  always @* begin
    live_total = {KVR_NPHASE_W{1'b0}};
    for (d = 0; d < DIES; d = d + 1) begin
      for (phase = 0; phase < P; phase = phase + 1) begin
        live_total = live_total + {{(KVR_NPHASE_W - 1) {1'b0}}, live_mask[d][phase]};
      end
    end
  end

  // A die that missed a CLAIM, by a lost frame or a reset, can become a
  // second starter at index 0 until the two starters hear each other. With
  // those faults uniqueness is checked in RUN, as the protocol states it.
  wire [DIES-1:0] held = (LOSE_FRAME != 0 || RESET_MAX != 0 ? run : index_valid) & rst_n;
  wire [DIES-1:0] running = run & rst_n;
  wire index_unique = !(held[0] && held[1] && index[0] == index[1]) &&
      !(held[0] && held[2] && index[0] == index[2]) &&
      !(held[1] && held[2] && index[1] == index[2]);
  wire one_leader = !(running[0] && leader[0] && running[1] && leader[1]) &&
      !(running[0] && leader[0] && running[2] && leader[2]) &&
      !(running[1] && leader[1] && running[2] && leader[2]);
  wire agree = (!(running[0] && running[1]) || (dies[0] == dies[1] && phases[0] == phases[1])) &&
      (!(running[0] && running[2]) || (dies[0] == dies[2] && phases[0] == phases[2])) &&
      (!(running[1] && running[2]) || (dies[1] == dies[2] && phases[1] == phases[2]));
  wire below_dies = (!running[0] || {1'b0, index[0]} < dies[0]) &&
      (!running[1] || {1'b0, index[1]} < dies[1]) && (!running[2] || {1'b0, index[2]} < dies[2]);
  wire [DIES-1:0] ended;
  for (genvar k = 0; k < DIES; k = k + 1) begin : g_end
    assign ended[k] = state[k] == KVR_ST_RUN || state[k] == KVR_ST_JOIN;
  end
  wire finished = !settled || LEADER_LOSS != 0 || cycle_q < release_cycle_q + FINISH_CYCLES ||
      &ended;
  wire stack_complete = !all_run || LEADER_LOSS != 0 ||
      (dies[0] == 4'd3 && phases[0] == live_total);
  wire elected = ELECT_CYCLES == 0 || !loss_q || cycle_q < loss_cycle_q + ELECT_CYCLES ||
      |(running & leader);
  wire frames_distinct = !(arb_valid && |(req & ~(6'd1 << arb_req) &
      {req_frame[5] == arb_frame, req_frame[4] == arb_frame, req_frame[3] == arb_frame,
       req_frame[2] == arb_frame, req_frame[1] == arb_frame, req_frame[0] == arb_frame}));

  // PROPERTIES
  always @(posedge clk) begin
    if (!init_q) begin
      a_index_unique : assert (index_unique);
      a_one_leader : assert (one_leader);
      a_agree : assert (agree);
      a_below_dies : assert (below_dies);
      a_finished : assert (finished);
      a_stack_complete : assert (stack_complete);
      a_elected : assert (elected);
      a_frames_distinct : assert (frames_distinct);
    end
  end

  always @(posedge clk) begin
    if (!init_q) begin
      c_all_run : cover (all_run && settled);
      c_elected : cover (loss_q && |(running & leader));
    end
  end

endmodule
