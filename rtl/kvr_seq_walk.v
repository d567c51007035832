// Start-up charge walk of the sequencer, with its measurement and SKIP timer.
module kvr_seq_walk #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    charge_threshold_i,
    settle_cycles_i,
    charge_timeout_i,
    verr_i,
    verr_valid_i,
    enum_leader_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    walk_start_i,
    walk_abort_i,
    walk_active_i,
    walk_phase_i,
    walk_live_i,
    walk_global_i,
    walk_started_i,
    walk_tx_busy_i,
    walk_match_o,
    walk_meas_start_o,
    walk_advance_o,
    walk_owner_o,
    walk_time_o,
    walk_load_charge_o,
    walk_load_skip_o,
    walk_charge_time_o,
    walk_charge_o,
    walk_discharge_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  localparam SKIP_W = 22;  // 2 * 16 * timeout + settle + 4096 fits
  localparam [SKIP_W-1:0] SKIP_MARGIN = 22'd4096;

  // PAYLOAD FIELDS OF CHARGE AND SKIP
  localparam PAYLOAD_PHASE_LSB = 19;
  localparam PAYLOAD_TIME_LSB = 1;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input signed [KVR_VERR_W-1:0] charge_threshold_i;
  input wire [15:0] settle_cycles_i;
  input wire [15:0] charge_timeout_i;  // units of 16 cycles

  // ERROR SAMPLES
  input signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // BUS
  input wire enum_leader_i;
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  // A frame counts whatever epoch its id carries.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // SEQUENCER
  input wire walk_start_i;  // charge walk starts
  input wire walk_abort_i;  // charge walk stops unfinished
  input wire walk_active_i;  // sequencer is in the walk state
  input wire [KVR_NPHASE_W-1:0] walk_phase_i;  // global phase being measured
  input wire [PHASES_PER_DIE-1:0] walk_live_i;
  input wire [PHASES_PER_DIE*KVR_NPHASE_W-1:0] walk_global_i;
  input wire walk_started_i;
  input wire walk_tx_busy_i;
  output wire [PHASES_PER_DIE-1:0] walk_match_o;
  output wire walk_meas_start_o;
  output wire walk_advance_o;
  output wire [KVR_DIE_W-1:0] walk_owner_o;
  output wire [KVR_CHARGE_W-1:0] walk_time_o;

  // CHARGE AND SKIP FRAMES
  output wire walk_load_charge_o;
  output wire walk_load_skip_o;
  output wire [KVR_CHARGE_W-1:0] walk_charge_time_o;

  // CHANNEL REQUESTS
  output wire [PHASES_PER_DIE-1:0] walk_charge_o;
  output wire [PHASES_PER_DIE-1:0] walk_discharge_o;

  reg [PHASES_PER_DIE-1:0] walk_meas_sel_q;
  reg [SKIP_W-1:0] walk_skip_base_q;
  reg [SKIP_W-1:0] walk_skip_limit_q;
  reg [SKIP_W-1:0] walk_timer_q;
  reg walk_skip_sent_q;

  wire walk_meas_busy;
  wire walk_meas_charge;
  wire walk_meas_discharge;
  wire walk_meas_ready;

  // LOCAL PHASE OF THE CURRENT GLOBAL PHASE
  reg [PHASES_PER_DIE-1:0] walk_match;
  integer ph;
  always @(*) begin
    for (ph = 0; ph < PHASES_PER_DIE; ph = ph + 1) begin
      walk_match[ph] = walk_live_i[ph] &&
          (walk_global_i[ph*KVR_NPHASE_W+:KVR_NPHASE_W] == walk_phase_i);
    end
  end

  // RECEIVED FRAMES
  wire walk_rx_frame = rx_valid_i && ((rx_type_i == KVR_FT_CHARGE) || (rx_type_i == KVR_FT_SKIP));
  wire walk_rx_hit = walk_rx_frame &&
      (rx_payload_i[PAYLOAD_PHASE_LSB+:KVR_PHASE_W] == walk_phase_i[KVR_PHASE_W-1:0]);
  wire walk_advance = walk_active_i && walk_rx_hit;
  wire walk_rx_skip = rx_type_i == KVR_FT_SKIP;

  // LOCAL MEASUREMENT
  wire walk_meas_start = walk_active_i && (|walk_match) && !walk_started_i && !walk_advance &&
      !walk_meas_busy;
  wire walk_meas_abort = walk_advance || walk_start_i || walk_abort_i;

  // TRANSMIT REQUESTS
  // A frame for the phase that is being delivered this cycle would be stale,
  // so neither request is loaded in that cycle.
  wire walk_tx_free = !walk_tx_busy_i && walk_active_i && !walk_advance;
  wire walk_load_charge = walk_tx_free && walk_meas_ready;
  wire walk_skip_due = enum_leader_i && (walk_timer_q == walk_skip_limit_q) && !walk_skip_sent_q;
  wire walk_load_skip = walk_tx_free && !walk_meas_ready && walk_skip_due;

  // MEASURED PHASES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_meas_sel_q <= {PHASES_PER_DIE{1'b0}};
    end else if (walk_meas_start) begin
      walk_meas_sel_q <= walk_match;
    end
  end

  // SKIP TIMER
  // The limit is formed over two registered adds. Its reset value is the
  // largest count, so no SKIP is due before the sum has settled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_skip_base_q <= {SKIP_W{1'b1}};
      walk_skip_limit_q <= {SKIP_W{1'b1}};
      walk_timer_q <= {SKIP_W{1'b0}};
      walk_skip_sent_q <= 1'b0;
    end else begin
      walk_skip_base_q  <= {1'b0, charge_timeout_i, 5'b00000} + SKIP_MARGIN;
      walk_skip_limit_q <= walk_skip_base_q + {{(SKIP_W - 16) {1'b0}}, settle_cycles_i};
      if (walk_start_i || walk_advance) begin
        walk_timer_q <= {SKIP_W{1'b0}};
        walk_skip_sent_q <= 1'b0;
      end else begin
        if (walk_active_i && (walk_timer_q != walk_skip_limit_q)) begin
          walk_timer_q <= walk_timer_q + 1'b1;
        end
        if (walk_load_skip) begin
          walk_skip_sent_q <= 1'b1;
        end
      end
    end
  end

  kvr_seq_meas u_meas (
      .clk               (clk),
      .rst_n             (rst_n),
      .charge_threshold_i(charge_threshold_i),
      .settle_cycles_i   (settle_cycles_i),
      .charge_timeout_i  (charge_timeout_i),
      .verr_i            (verr_i),
      .verr_valid_i      (verr_valid_i),
      .meas_start_i      (walk_meas_start),
      .meas_abort_i      (walk_meas_abort),
      .meas_ack_i        (walk_load_charge),
      .meas_busy_o       (walk_meas_busy),
      .meas_charge_o     (walk_meas_charge),
      .meas_discharge_o  (walk_meas_discharge),
      .meas_ready_o      (walk_meas_ready),
      .meas_time_o       (walk_charge_time_o)
  );

  // OUTPUTS
  assign walk_match_o = walk_match;
  assign walk_meas_start_o = walk_meas_start;
  assign walk_advance_o = walk_advance;
  assign walk_owner_o = walk_rx_skip ? {KVR_DIE_W{1'b0}} : rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W];
  assign walk_time_o = walk_rx_skip ? KVR_CHARGE_ABSENT :
      rx_payload_i[PAYLOAD_TIME_LSB+:KVR_CHARGE_W];
  assign walk_load_charge_o = walk_load_charge;
  assign walk_load_skip_o = walk_load_skip;
  assign walk_charge_o = {PHASES_PER_DIE{walk_meas_charge}} & walk_meas_sel_q;
  assign walk_discharge_o = {PHASES_PER_DIE{walk_meas_discharge}} & walk_meas_sel_q;

endmodule
