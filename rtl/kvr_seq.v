// Charge-time estimation and the slot permutation.
module kvr_seq #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    charge_ontime_i,
    charge_threshold_i,
    settle_cycles_i,
    charge_timeout_i,
    verr_i,
    verr_valid_i,
    enum_charge_start_i,
    enum_leader_i,
    enum_index_i,
    enum_phases_i,
    enum_first_phase_i,
    enum_live_mask_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    enum_epoch_i,
    seq_charge_o,
    seq_discharge_o,
    seq_done_o,
    seq_slot_o,
    seq_slot_valid_o,
    seq_local_charge_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  localparam MAX_PHASES = PHASES_PER_DIE * MAX_DIES;
  localparam TABLE_ADDR_W = (MAX_PHASES > 16) ? 5 : (MAX_PHASES > 8) ? 4 :
      (MAX_PHASES > 4) ? 3 : (MAX_PHASES > 2) ? 2 : 1;
  localparam LOCAL_W = (PHASES_PER_DIE > 2) ? 2 : 1;
  localparam SKIP_W = 22;  // 2 * 16 * timeout + settle + 4096 fits
  localparam [SKIP_W-1:0] SKIP_MARGIN = 22'd4096;
  localparam [LOCAL_W:0] PUBLISH_LAST = PHASES_PER_DIE[LOCAL_W:0] - 1'b1;

  // PAYLOAD FIELDS OF CHARGE AND SKIP
  localparam PAYLOAD_PHASE_LSB = 19;
  localparam PAYLOAD_TIME_LSB = 1;

  // SEQUENCER STATES
  localparam SEQ_STATE_W = 3;
  localparam [SEQ_STATE_W-1:0] SEQ_IDLE = 3'd0;
  localparam [SEQ_STATE_W-1:0] SEQ_WALK = 3'd1;
  localparam [SEQ_STATE_W-1:0] SEQ_RANK = 3'd2;
  localparam [SEQ_STATE_W-1:0] SEQ_PUBLISH = 3'd3;
  localparam [SEQ_STATE_W-1:0] SEQ_DONE = 3'd4;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  // The DPWM takes the charge on-time from the register itself.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_COUNT_W-1:0] charge_ontime_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input signed [KVR_VERR_W-1:0] charge_threshold_i;
  input wire [15:0] settle_cycles_i;
  input wire [15:0] charge_timeout_i;  // units of 16 cycles

  // ERROR SAMPLES
  input signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // STACK
  input wire enum_charge_start_i;
  input wire enum_leader_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_NPHASE_W-1:0] enum_phases_i;  // N
  input wire [KVR_PHASE_W-1:0] enum_first_phase_i;
  input wire [PHASES_PER_DIE-1:0] enum_live_mask_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  // A CHARGE or SKIP frame counts whoever sent it, and payload bit 0 is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;

  // CHANNEL REQUESTS
  output wire [PHASES_PER_DIE-1:0] seq_charge_o;
  output wire [PHASES_PER_DIE-1:0] seq_discharge_o;

  // RESULTS
  output wire seq_done_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_slot_o;
  output wire [PHASES_PER_DIE-1:0] seq_slot_valid_o;
  output wire [PHASES_PER_DIE*KVR_CHARGE_W-1:0] seq_local_charge_o;

  reg [SEQ_STATE_W-1:0] seq_state_q;
  reg seq_start_prev_q;
  reg [KVR_NPHASE_W-1:0] seq_phases_q;
  reg [KVR_NPHASE_W-1:0] seq_last_q;
  reg [KVR_NPHASE_W-1:0] seq_phase_q;  // global phase being measured
  reg [KVR_NPHASE_W-1:0] seq_present_q;
  reg [PHASES_PER_DIE-1:0] seq_live_q;
  reg [PHASES_PER_DIE*KVR_NPHASE_W-1:0] seq_global_q;
  reg seq_started_q;
  reg [PHASES_PER_DIE-1:0] seq_meas_sel_q;
  reg seq_rank_start_q;
  reg [SKIP_W-1:0] seq_skip_base_q;
  reg [SKIP_W-1:0] seq_skip_limit_q;
  reg [SKIP_W-1:0] seq_timer_q;
  reg seq_skip_sent_q;
  reg seq_tx_req_q;
  reg [KVR_FTYPE_W-1:0] seq_tx_type_q;
  reg [KVR_FID_W-1:0] seq_tx_id_q;
  reg [KVR_PAYLOAD_W-1:0] seq_tx_payload_q;
  reg [PHASES_PER_DIE*KVR_CHARGE_W-1:0] seq_local_charge_q;
  reg [LOCAL_W:0] seq_publish_q;
  reg [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_slot_q;
  reg [PHASES_PER_DIE-1:0] seq_slot_valid_q;

  wire seq_meas_busy;
  wire seq_meas_charge;
  wire seq_meas_discharge;
  wire seq_meas_ready;
  wire [KVR_CHARGE_W-1:0] seq_meas_time;
  wire [TABLE_ADDR_W-1:0] seq_rank_rd_addr;
  wire [KVR_CHARGE_W-1:0] seq_rank_rd_data;
  wire seq_rank_wr_en;
  wire [TABLE_ADDR_W-1:0] seq_rank_wr_addr;
  wire [KVR_PHASE_W-1:0] seq_rank_wr_slot;
  wire seq_rank_wr_valid;
  wire seq_rank_done;
  wire [KVR_PHASE_W:0] seq_perm_rd_data;

  // START
  wire seq_start = enum_charge_start_i && !seq_start_prev_q &&
      ((seq_state_q == SEQ_IDLE) || (seq_state_q == SEQ_DONE));

  // Global numbers of the live local phases, in local index order
  reg [PHASES_PER_DIE*KVR_NPHASE_W-1:0] seq_global_start;
  reg [KVR_NPHASE_W-1:0] seq_global_next;
  integer ph;
  always @(*) begin
    seq_global_next = {1'b0, enum_first_phase_i};
    for (ph = 0; ph < PHASES_PER_DIE; ph = ph + 1) begin
      seq_global_start[ph*KVR_NPHASE_W+:KVR_NPHASE_W] = seq_global_next;
      seq_global_next = seq_global_next + {{(KVR_NPHASE_W - 1) {1'b0}}, enum_live_mask_i[ph]};
    end
  end

  // LOCAL PHASE OF THE CURRENT GLOBAL PHASE
  reg [PHASES_PER_DIE-1:0] seq_local_match;
  reg [LOCAL_W-1:0] seq_publish_phase;
  always @(*) begin
    for (ph = 0; ph < PHASES_PER_DIE; ph = ph + 1) begin
      seq_local_match[ph] = seq_live_q[ph] &&
          (seq_global_q[ph*KVR_NPHASE_W+:KVR_NPHASE_W] == seq_phase_q);
    end
  end

  // RECEIVED FRAMES
  wire seq_rx_frame = rx_valid_i && ((rx_type_i == KVR_FT_CHARGE) || (rx_type_i == KVR_FT_SKIP));
  wire seq_rx_hit = seq_rx_frame &&
      (rx_payload_i[PAYLOAD_PHASE_LSB+:KVR_PHASE_W] == seq_phase_q[KVR_PHASE_W-1:0]);
  wire seq_advance = (seq_state_q == SEQ_WALK) && seq_rx_hit;
  wire [KVR_CHARGE_W-1:0] seq_rx_time = (rx_type_i == KVR_FT_SKIP) ? KVR_CHARGE_ABSENT :
      rx_payload_i[PAYLOAD_TIME_LSB+:KVR_CHARGE_W];

  // LOCAL MEASUREMENT
  wire seq_meas_start = (seq_state_q == SEQ_WALK) && (|seq_local_match) && !seq_started_q &&
      !seq_advance && !seq_meas_busy;
  wire seq_meas_abort = seq_advance || seq_start;

  // TRANSMIT REQUESTS
  // A frame for the phase that is being delivered this cycle would be stale,
  // so neither request is loaded in that cycle.
  wire seq_tx_free = !seq_tx_req_q && (seq_state_q == SEQ_WALK) && !seq_advance;
  wire seq_load_charge = seq_tx_free && seq_meas_ready;
  wire seq_skip_due = enum_leader_i && (seq_timer_q == seq_skip_limit_q) && !seq_skip_sent_q;
  wire seq_load_skip = seq_tx_free && !seq_meas_ready && seq_skip_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
      seq_start_prev_q <= 1'b0;
      seq_phases_q <= {KVR_NPHASE_W{1'b0}};
      seq_last_q <= {KVR_NPHASE_W{1'b0}};
      seq_phase_q <= {KVR_NPHASE_W{1'b0}};
      seq_present_q <= {KVR_NPHASE_W{1'b0}};
      seq_live_q <= {PHASES_PER_DIE{1'b0}};
      seq_global_q <= {(PHASES_PER_DIE * KVR_NPHASE_W) {1'b0}};
      seq_started_q <= 1'b0;
      seq_meas_sel_q <= {PHASES_PER_DIE{1'b0}};
      seq_rank_start_q <= 1'b0;
      seq_publish_q <= {(LOCAL_W + 1) {1'b0}};
    end else begin
      seq_start_prev_q <= enum_charge_start_i;
      seq_rank_start_q <= 1'b0;

      if (seq_meas_start) begin
        seq_started_q  <= 1'b1;
        seq_meas_sel_q <= seq_local_match;
      end

      case (seq_state_q)
        SEQ_IDLE, SEQ_DONE: begin
          if (seq_start) begin
            seq_phases_q <= enum_phases_i;
            seq_last_q <= enum_phases_i - 1'b1;
            seq_phase_q <= {KVR_NPHASE_W{1'b0}};
            seq_present_q <= {KVR_NPHASE_W{1'b0}};
            seq_live_q <= enum_live_mask_i;
            seq_global_q <= seq_global_start;
            seq_started_q <= 1'b0;
            if (enum_phases_i == {KVR_NPHASE_W{1'b0}}) begin
              seq_rank_start_q <= 1'b1;
              seq_state_q <= SEQ_RANK;
            end else begin
              seq_state_q <= SEQ_WALK;
            end
          end
        end

        SEQ_WALK: begin
          if (seq_advance) begin
            seq_phase_q   <= seq_phase_q + 1'b1;
            seq_started_q <= 1'b0;
            if (seq_rx_time != KVR_CHARGE_ABSENT) begin
              seq_present_q <= seq_present_q + 1'b1;
            end
            if (seq_phase_q == seq_last_q) begin
              seq_rank_start_q <= 1'b1;
              seq_state_q <= SEQ_RANK;
            end
          end
        end

        SEQ_RANK: begin
          if (seq_rank_done) begin
            seq_publish_q <= {(LOCAL_W + 1) {1'b0}};
            seq_state_q   <= SEQ_PUBLISH;
          end
        end

        SEQ_PUBLISH: begin
          seq_publish_q <= seq_publish_q + 1'b1;
          if (seq_publish_q == PUBLISH_LAST) begin
            seq_state_q <= SEQ_DONE;
          end
        end

        default: begin
          seq_state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  // SKIP TIMER
  // The limit is formed over two registered adds. Its reset value is the
  // largest count, so no SKIP is due before the sum has settled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_skip_base_q <= {SKIP_W{1'b1}};
      seq_skip_limit_q <= {SKIP_W{1'b1}};
      seq_timer_q <= {SKIP_W{1'b0}};
      seq_skip_sent_q <= 1'b0;
    end else begin
      seq_skip_base_q  <= {1'b0, charge_timeout_i, 5'b00000} + SKIP_MARGIN;
      seq_skip_limit_q <= seq_skip_base_q + {{(SKIP_W - 16) {1'b0}}, settle_cycles_i};
      if (seq_start || seq_advance) begin
        seq_timer_q <= {SKIP_W{1'b0}};
        seq_skip_sent_q <= 1'b0;
      end else begin
        if ((seq_state_q == SEQ_WALK) && (seq_timer_q != seq_skip_limit_q)) begin
          seq_timer_q <= seq_timer_q + 1'b1;
        end
        if (seq_load_skip) begin
          seq_skip_sent_q <= 1'b1;
        end
      end
    end
  end

  // FRAME HOLDER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tx_req_q <= 1'b0;
      seq_tx_type_q <= {KVR_FTYPE_W{1'b0}};
      seq_tx_id_q <= {KVR_FID_W{1'b0}};
      seq_tx_payload_q <= {KVR_PAYLOAD_W{1'b0}};
    end else if (seq_tx_req_q) begin
      if (tx_done_i) begin
        seq_tx_req_q <= 1'b0;
      end
    end else if (seq_load_charge || seq_load_skip) begin
      seq_tx_req_q <= 1'b1;
      seq_tx_type_q <= seq_load_charge ? KVR_FT_CHARGE : KVR_FT_SKIP;
      seq_tx_id_q <= {enum_index_i, enum_epoch_i};
      seq_tx_payload_q <= {
        seq_phase_q[KVR_PHASE_W-1:0], seq_load_charge ? seq_meas_time : {KVR_CHARGE_W{1'b0}}, 1'b0
      };
    end
  end

  // LOCAL CHARGE TIMES AND SLOTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_local_charge_q <= {(PHASES_PER_DIE * KVR_CHARGE_W) {1'b0}};
      seq_slot_q <= {(PHASES_PER_DIE * KVR_PHASE_W) {1'b0}};
      seq_slot_valid_q <= {PHASES_PER_DIE{1'b0}};
    end else begin
      if (seq_start) begin
        seq_local_charge_q <= {(PHASES_PER_DIE * KVR_CHARGE_W) {1'b0}};
        seq_slot_valid_q   <= {PHASES_PER_DIE{1'b0}};
      end

      for (ph = 0; ph < PHASES_PER_DIE; ph = ph + 1) begin
        if (seq_advance && seq_local_match[ph]) begin
          seq_local_charge_q[ph*KVR_CHARGE_W+:KVR_CHARGE_W] <= seq_rx_time;
        end
        if ((seq_state_q == SEQ_PUBLISH) && (seq_publish_phase == ph[LOCAL_W-1:0])) begin
          seq_slot_q[ph*KVR_PHASE_W+:KVR_PHASE_W] <= seq_perm_rd_data[KVR_PHASE_W-1:0];
          seq_slot_valid_q[ph] <= seq_perm_rd_data[KVR_PHASE_W] && seq_live_q[ph] &&
              (seq_global_q[ph*KVR_NPHASE_W+:KVR_NPHASE_W] < seq_phases_q);
        end
      end
    end
  end

  always @(*) begin
    seq_publish_phase = seq_publish_q[LOCAL_W-1:0];
  end

  kvr_seq_meas u_meas (
      .clk               (clk),
      .rst_n             (rst_n),
      .charge_threshold_i(charge_threshold_i),
      .settle_cycles_i   (settle_cycles_i),
      .charge_timeout_i  (charge_timeout_i),
      .verr_i            (verr_i),
      .verr_valid_i      (verr_valid_i),
      .meas_start_i      (seq_meas_start),
      .meas_abort_i      (seq_meas_abort),
      .meas_ack_i        (seq_load_charge),
      .meas_busy_o       (seq_meas_busy),
      .meas_charge_o     (seq_meas_charge),
      .meas_discharge_o  (seq_meas_discharge),
      .meas_ready_o      (seq_meas_ready),
      .meas_time_o       (seq_meas_time)
  );

  // CHARGE-TIME TABLE, written from frames, read by the ranking
  kvr_regfile #(
      .WIDTH (KVR_CHARGE_W),
      .DEPTH (MAX_PHASES),
      .ADDR_W(TABLE_ADDR_W)
  ) u_charge_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_wr_en_i  (seq_advance),
      .rf_wr_addr_i(seq_phase_q[TABLE_ADDR_W-1:0]),
      .rf_wr_data_i(seq_rx_time),
      .rf_rd_addr_i(seq_rank_rd_addr),
      .rf_rd_data_o(seq_rank_rd_data)
  );

  kvr_seq_rank #(
      .ADDR_W(TABLE_ADDR_W)
  ) u_rank (
      .clk            (clk),
      .rst_n          (rst_n),
      .rank_start_i   (seq_rank_start_q),
      .rank_phases_i  (seq_phases_q),
      .rank_pairs_i   (seq_present_q[KVR_NPHASE_W-1:1]),
      .rank_rd_addr_o (seq_rank_rd_addr),
      .rank_rd_data_i (seq_rank_rd_data),
      .rank_wr_en_o   (seq_rank_wr_en),
      .rank_wr_addr_o (seq_rank_wr_addr),
      .rank_wr_slot_o (seq_rank_wr_slot),
      .rank_wr_valid_o(seq_rank_wr_valid),
      .rank_done_o    (seq_rank_done)
  );

  // PERMUTATION, slot and valid bit of each global phase
  kvr_regfile #(
      .WIDTH (KVR_PHASE_W + 1),
      .DEPTH (MAX_PHASES),
      .ADDR_W(TABLE_ADDR_W)
  ) u_perm_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_wr_en_i  (seq_rank_wr_en),
      .rf_wr_addr_i(seq_rank_wr_addr),
      .rf_wr_data_i({seq_rank_wr_valid, seq_rank_wr_slot}),
      .rf_rd_addr_i(seq_global_q[seq_publish_phase*KVR_NPHASE_W+:TABLE_ADDR_W]),
      .rf_rd_data_o(seq_perm_rd_data)
  );

  // OUTPUTS
  assign tx_req_o = seq_tx_req_q;
  assign tx_type_o = seq_tx_type_q;
  assign tx_id_o = seq_tx_id_q;
  assign tx_payload_o = seq_tx_payload_q;
  assign seq_charge_o = {PHASES_PER_DIE{seq_meas_charge}} & seq_meas_sel_q;
  assign seq_discharge_o = {PHASES_PER_DIE{seq_meas_discharge}} & seq_meas_sel_q;
  assign seq_done_o = seq_state_q == SEQ_DONE;
  assign seq_slot_o = seq_slot_q;
  assign seq_slot_valid_o = seq_slot_valid_q;
  assign seq_local_charge_o = seq_local_charge_q;

endmodule
