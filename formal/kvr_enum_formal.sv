module kvr_enum_formal #(
    parameter PHASES_PER_DIE = 2,
    parameter MAX_DIES = 4,
    parameter FRAME_CYCLES = 1,
    parameter HOP_MAX = 2,  // token hop, 1 to HOP_MAX cycles
    parameter SEQ_MAX = 1,  // charge walk, 1 to SEQ_MAX cycles
    parameter LISTEN_SLACK = 2,  // listen timers start this close to the end of the window
    parameter BACKOFF_MAX = 0,
    parameter FINISH_CYCLES = 48,
    parameter FINISH_FRAMES = 6,
    parameter RANKING = 0  // 0: nonces rise along the ring, 1: they fall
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
    input wire [2:0][1:0] seq_pick
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"

  localparam DIES = 3;
  localparam P = PHASES_PER_DIE;
  localparam FRAME_W = KVR_FTYPE_W + KVR_FID_W + KVR_PAYLOAD_W;
  localparam [22:0] LISTEN_END = 23'd36864;  // listen window of kvr_enum

  // RESET AND CYCLE COUNT
  // Reset is held for the first step only. The proof script leaves the
  // listen timers free at that step and the entropy pools free throughout.
  reg init_q = 1'b1;
  reg start_q = 1'b0;
  reg [7:0] cycle_q = 8'd0;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q  <= 1'b0;
    start_q <= init_q;
    if (!init_q && cycle_q != 8'hff) cycle_q <= cycle_q + 1'b1;
  end

  // DIE PORTS
  wire [DIES-1:0] tx_req;
  wire [DIES-1:0][KVR_FTYPE_W-1:0] tx_type;
  wire [DIES-1:0][KVR_FID_W-1:0] tx_id;
  wire [DIES-1:0][KVR_PAYLOAD_W-1:0] tx_payload;
  wire [DIES-1:0] ring_req;
  wire [DIES-1:0][KVR_FID_W-1:0] ring_id;
  wire [DIES-1:0][KVR_PAYLOAD_W-1:0] ring_payload;
  wire [DIES-1:0] charge_start;
  wire [DIES-1:0][KVR_STATE_W-1:0] state;
  wire [DIES-1:0][KVR_DIE_W-1:0] index;
  wire [DIES-1:0] index_valid;
  wire [DIES-1:0] leader;
  wire [DIES-1:0][KVR_NDIE_W-1:0] dies;
  wire [DIES-1:0][KVR_NPHASE_W-1:0] phases;
  wire [DIES-1:0][P-1:0] live_mask;
  wire [DIES-1:0] run;

  // BUS
  // One frame in flight, lowest type, id and payload wins, delivered to every
  // die in the same cycle after FRAME_CYCLES and followed by one idle cycle.
  localparam BUS_IDLE = 2'd0;
  localparam BUS_BUSY = 2'd1;
  localparam BUS_GAP = 2'd2;

  reg [1:0] bus_phase_q;
  reg [3:0] bus_count_q;
  reg [1:0] bus_sender_q;
  reg [FRAME_W-1:0] bus_frame_q;
  reg [DIES-1:0] rx_valid_q;
  reg [DIES-1:0] rx_own_q;
  reg [DIES-1:0] tx_done_q;
  reg [3:0] frames_q;  // frames delivered since reset

  reg arb_valid;
  reg [1:0] arb_die;
  reg [FRAME_W-1:0] arb_frame;
  integer d;
  always @* begin
    arb_valid = 1'b0;
    arb_die   = 2'd0;
    arb_frame = {FRAME_W{1'b1}};
    for (d = 0; d < DIES; d = d + 1) begin
      if (tx_req[d] && (!arb_valid || {tx_type[d], tx_id[d], tx_payload[d]} < arb_frame)) begin
        arb_valid = 1'b1;
        arb_die   = d[1:0];
        arb_frame = {tx_type[d], tx_id[d], tx_payload[d]};
      end
    end
  end

  always @(posedge clk) begin
    rx_valid_q <= {DIES{1'b0}};
    rx_own_q   <= {DIES{1'b0}};
    tx_done_q  <= {DIES{1'b0}};
    if (!rst_n) begin
      bus_phase_q  <= BUS_IDLE;
      bus_count_q  <= 4'd0;
      bus_sender_q <= 2'd0;
      bus_frame_q  <= {FRAME_W{1'b0}};
      frames_q     <= 4'd0;
    end else begin
      case (bus_phase_q)
        BUS_IDLE: begin
          if (arb_valid) begin
            bus_phase_q  <= BUS_BUSY;
            bus_count_q  <= 4'd1;
            bus_sender_q <= arb_die;
            bus_frame_q  <= arb_frame;
          end
        end
        BUS_BUSY: begin
          bus_count_q <= bus_count_q + 1'b1;
          if (bus_count_q == FRAME_CYCLES) begin
            bus_phase_q <= BUS_GAP;
            rx_valid_q <= {DIES{1'b1}};
            rx_own_q[bus_sender_q] <= 1'b1;
            tx_done_q[bus_sender_q] <= 1'b1;
            if (frames_q != 4'hf) frames_q <= frames_q + 1'b1;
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
  reg [DIES-1:0] hop_busy_q;
  reg [DIES-1:0][2:0] hop_count_q;
  reg [DIES-1:0] ring_done_q;
  reg [DIES-1:0] ring_rx_valid_q;
  reg [DIES-1:0][KVR_FID_W-1:0] ring_rx_id_q;
  reg [DIES-1:0][KVR_PAYLOAD_W-1:0] ring_rx_payload_q;
  reg [3:0] hops_q;

  genvar k;
  for (k = 0; k < DIES; k = k + 1) begin : g_ring
    localparam NEXT = (k + 1) % DIES;
    wire [2:0] hop_cycles = {1'b0, hop_pick[k]} + 3'd1;

    always @(posedge clk) begin
      ring_done_q[k] <= 1'b0;
      ring_rx_valid_q[NEXT] <= 1'b0;
      if (!rst_n) begin
        hop_busy_q[k] <= 1'b0;
        hop_count_q[k] <= 3'd0;
        ring_rx_id_q[NEXT] <= {KVR_FID_W{1'b0}};
        ring_rx_payload_q[NEXT] <= {KVR_PAYLOAD_W{1'b0}};
      end else if (!hop_busy_q[k]) begin
        if (ring_req[k] && !ring_done_q[k]) begin
          hop_busy_q[k]  <= 1'b1;
          hop_count_q[k] <= hop_cycles;
        end
      end else if (hop_count_q[k] == 3'd1) begin
        hop_busy_q[k] <= 1'b0;
        ring_done_q[k] <= 1'b1;
        ring_rx_valid_q[NEXT] <= 1'b1;
        ring_rx_id_q[NEXT] <= ring_id[k];
        ring_rx_payload_q[NEXT] <= ring_payload[k];
      end else begin
        hop_count_q[k] <= hop_count_q[k] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hops_q <= 4'd0;
    end else if (|ring_done_q && hops_q != 4'hf) begin
      hops_q <= hops_q + 1'b1;
    end
  end

  // PHASE PRESENCE, sampled once at reset and held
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

  for (k = 0; k < DIES; k = k + 1) begin : g_die
    always @(posedge clk) begin
      if (!rst_n) begin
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

    kvr_enum #(
        .PHASES_PER_DIE(P),
        .MAX_DIES      (MAX_DIES)
    ) u_enum (
        .clk                (clk),
        .rst_n              (rst_n),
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
        .seq_done_i         (seq_done_q[k]),
        .seq_phases_i       (phases[k]),
        .seq_next_phases_i  (phases[k]),
        .seq_table_sum_i    (8'd0),
        .seq_table_sent_i   (1'b0),
        .seq_local_charge_i ({P{18'h3ffff}}),
        .share_interval_i   (16'd128),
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
        .enum_epoch_o       (),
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
        .enum_commit_busy_o (),
        .lock_full_switch_i (1'b0),
        .seq_full_phases_i  ('0),
        .enum_cfg_cancel_o  (),
        .enum_exchange_o    (),
        .enum_sync_off_o    (),
        .enum_sync_follow_o (),
        .enum_table_send_o  (),
        .enum_joining_o     (),
        .enum_join_add_o    (),
        .enum_join_index_o  (),
        .enum_join_live_o   ()
    );

    // START STATE, BACKOFF AND NONCE
    // Only the order of the nonces matters to the rules. The ring and the bus
    // treat every die alike, so the two rankings cover all six up to rotation.
    always @* begin
      if (start_q) begin
        assume (g_die[k].u_enum.u_start.enum_timer_q >= LISTEN_END - LISTEN_SLACK);
        assume (g_die[k].u_enum.u_start.enum_timer_q < LISTEN_END);
      end
      if (rst_n && state[k] == KVR_ST_CONTEND) begin
        assume (g_die[k].u_enum.u_start.enum_backoff_q <= BACKOFF_MAX);
      end
      assume (hop_pick[k] < HOP_MAX);
      assume (seq_pick[k] < SEQ_MAX);
      if (rst_n && g_die[k].u_enum.u_start.enum_claim_drawn_q) begin
        assume (g_die[k].u_enum.u_start.enum_nonce_q == (RANKING ? (DIES - k) % DIES : k));
      end
    end
  end

  // DISTINCT TAGS
  // The specification assumes distinct nonces. We assume the stronger rule
  // that nonce[11:0], the tag, differs between dies that have drawn one.
  always @* begin
    if (rst_n) begin
      if (g_die[0].u_enum.u_start.enum_claim_drawn_q && g_die[1].u_enum.u_start.enum_claim_drawn_q)
        assume (g_die[0].u_enum.u_start.enum_nonce_q[11:0] != g_die[1].u_enum.u_start.enum_nonce_q[11:0]);
      if (g_die[0].u_enum.u_start.enum_claim_drawn_q && g_die[2].u_enum.u_start.enum_claim_drawn_q)
        assume (g_die[0].u_enum.u_start.enum_nonce_q[11:0] != g_die[2].u_enum.u_start.enum_nonce_q[11:0]);
      if (g_die[1].u_enum.u_start.enum_claim_drawn_q && g_die[2].u_enum.u_start.enum_claim_drawn_q)
        assume (g_die[1].u_enum.u_start.enum_nonce_q[11:0] != g_die[2].u_enum.u_start.enum_nonce_q[11:0]);
    end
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

  wire index_unique = !(index_valid[0] && index_valid[1] && index[0] == index[1]) &&
      !(index_valid[0] && index_valid[2] && index[0] == index[2]) &&
      !(index_valid[1] && index_valid[2] && index[1] == index[2]);
  wire one_leader = !(run[0] && leader[0] && run[1] && leader[1]) &&
      !(run[0] && leader[0] && run[2] && leader[2]) &&
      !(run[1] && leader[1] && run[2] && leader[2]);
  wire agree = (!(run[0] && run[1]) || (dies[0] == dies[1] && phases[0] == phases[1])) &&
      (!(run[0] && run[2]) || (dies[0] == dies[2] && phases[0] == phases[2])) &&
      (!(run[1] && run[2]) || (dies[1] == dies[2] && phases[1] == phases[2]));
  wire below_dies = (!run[0] || {1'b0, index[0]} < dies[0]) &&
      (!run[1] || {1'b0, index[1]} < dies[1]) && (!run[2] || {1'b0, index[2]} < dies[2]);
  wire all_run = &run;
  wire finished = cycle_q < FINISH_CYCLES || all_run;
  wire stack_complete = !all_run || (dies[0] == 4'd3 && phases[0] == live_total);
  wire frames_within = frames_q <= FINISH_FRAMES && hops_q <= DIES;
  wire frames_distinct = !(tx_req[0] && tx_req[1] &&
      {tx_type[0], tx_id[0], tx_payload[0]} == {tx_type[1], tx_id[1], tx_payload[1]}) &&
      !(tx_req[0] && tx_req[2] &&
      {tx_type[0], tx_id[0], tx_payload[0]} == {tx_type[2], tx_id[2], tx_payload[2]}) &&
      !(tx_req[1] && tx_req[2] &&
      {tx_type[1], tx_id[1], tx_payload[1]} == {tx_type[2], tx_id[2], tx_payload[2]});

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      a_index_unique : assert (index_unique);
      a_one_leader : assert (one_leader);
      a_agree : assert (agree);
      a_below_dies : assert (below_dies);
      a_finished : assert (finished);
      a_stack_complete : assert (stack_complete);
      a_frames_within : assert (frames_within);
      a_frames_distinct : assert (frames_distinct);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_all_run : cover (all_run);
      c_one_run : cover (run[0] || run[1] || run[2]);
    end
  end

endmodule
