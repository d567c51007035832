// Marked SYNC pulse, full switch and the offsets of the full set.
module kvr_lock_mark #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    sync_width_i,
    mark_leader_i,
    mark_tracking_i,
    share_full_i,
    enum_exchange_i,
    dpwm_frame_start_i,
    follow_fall_i,
    follow_accept_i,
    follow_rise_i,
    follow_rise_time_i,
    period_force_i,
    seq_full_phases_i,
    seq_full_slot_i,
    seq_full_slot_valid_i,
    seq_full_held_i,
    mark_width_o,
    mark_ready_o,
    mark_switch_o,
    mark_offset_o,
    mark_used_o,
    mark_offsets_ready_o
);
  `include "kvr_widths.vh"

  localparam SLOT_STEPS = KVR_PHASE_W;
  localparam STEP_W = 3;
  localparam SETTINGS_W = KVR_TIME_W + KVR_NPHASE_W + PHASES_PER_DIE * (KVR_PHASE_W + 1);

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [7:0] sync_width_i;

  // MODES
  input wire mark_leader_i;
  input wire mark_tracking_i;  // follower outside fallback and acquisition

  // STACK
  input wire share_full_i;  // the full set is due on the leader
  input wire enum_exchange_i;  // a commit of ours waits for its GO

  // TIMEBASE AND SYNC EDGES
  input wire dpwm_frame_start_i;
  input wire follow_fall_i;
  input wire follow_accept_i;
  input wire follow_rise_i;
  input wire [KVR_COUNT_W-1:0] follow_rise_time_i;  // cycles from the fall to the rise

  // FULL SET
  input wire [KVR_TIME_W-1:0] period_force_i;
  input wire [KVR_NPHASE_W-1:0] seq_full_phases_i;
  input wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_full_slot_i;
  input wire [PHASES_PER_DIE-1:0] seq_full_slot_valid_i;
  input wire seq_full_held_i;

  // OUTPUTS
  output wire [7:0] mark_width_o;  // width of a pulse that starts at this frame start
  output wire mark_ready_o;
  output wire mark_switch_o;  // frame start of a full switch
  output wire [PHASES_PER_DIE*KVR_TIME_W-1:0] mark_offset_o;
  output wire [PHASES_PER_DIE-1:0] mark_used_o;
  output wire mark_offsets_ready_o;

  // FULL-SET OFFSETS
  wire [SETTINGS_W-1:0] mark_settings = {
    period_force_i, seq_full_phases_i, seq_full_slot_i, seq_full_slot_valid_i
  };

  reg [SETTINGS_W-1:0] mark_snapshot_q;
  reg mark_snapshot_valid_q;
  reg mark_calc_busy_q;
  reg mark_mul_busy_q;
  reg [STEP_W-1:0] mark_mul_step_q;
  reg [KVR_TIME_W-1:0] mark_slot_len_q;

  wire mark_div_busy;
  wire mark_div_done;
  wire [KVR_TIME_W-1:0] mark_div_quotient;
  wire mark_mul_done = mark_mul_busy_q && (mark_mul_step_q == SLOT_STEPS - 1);
  wire mark_settings_match = mark_snapshot_valid_q && (mark_settings == mark_snapshot_q);
  wire mark_calc_start = !mark_calc_busy_q && !mark_div_busy && !mark_settings_match;
  wire mark_offsets_ready = mark_settings_match && !mark_calc_busy_q;

  kvr_div #(
      .DIVIDEND_W(KVR_TIME_W),
      .DIVISOR_W (KVR_NPHASE_W)
  ) u_full_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .div_start_i   (mark_calc_start),
      .div_dividend_i(period_force_i),
      .div_divisor_i (seq_full_phases_i),
      .div_busy_o    (mark_div_busy),
      .div_done_o    (mark_div_done),
      .div_quotient_o(mark_div_quotient)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_snapshot_q <= {SETTINGS_W{1'b0}};
      mark_snapshot_valid_q <= 1'b0;
      mark_calc_busy_q <= 1'b0;
      mark_mul_busy_q <= 1'b0;
      mark_mul_step_q <= {STEP_W{1'b0}};
      mark_slot_len_q <= {KVR_TIME_W{1'b0}};
    end else if (mark_calc_start) begin
      mark_snapshot_q <= mark_settings;
      mark_snapshot_valid_q <= 1'b1;
      mark_calc_busy_q <= 1'b1;
    end else if (mark_div_done) begin
      mark_slot_len_q <= mark_div_quotient;
      mark_mul_busy_q <= 1'b1;
      mark_mul_step_q <= {STEP_W{1'b0}};
    end else if (mark_mul_busy_q) begin
      mark_mul_step_q <= mark_mul_step_q + 1'b1;
      if (mark_mul_done) begin
        mark_mul_busy_q  <= 1'b0;
        mark_calc_busy_q <= 1'b0;
      end
    end
  end

  genvar phase;
  generate
    for (phase = 0; phase < PHASES_PER_DIE; phase = phase + 1) begin : g_phase
      wire [KVR_PHASE_W-1:0] slot = mark_snapshot_q[PHASES_PER_DIE+phase*KVR_PHASE_W+:KVR_PHASE_W];
      wire slot_valid = mark_snapshot_q[phase];
      wire [KVR_NPHASE_W-1:0] phases = mark_snapshot_q[PHASES_PER_DIE*(KVR_PHASE_W+1)+:KVR_NPHASE_W];
      wire slot_used = slot_valid && ({1'b0, slot} < phases);
      wire [KVR_PHASE_W-1:0] slot_bits = slot << mark_mul_step_q;
      wire multiplier_bit = slot_used && slot_bits[KVR_PHASE_W-1];

      reg [KVR_TIME_W-1:0] product_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (mark_div_done) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (mark_mul_busy_q) begin
          product_q <= {product_q[KVR_TIME_W-2:0], 1'b0} + (multiplier_bit ? mark_slot_len_q : {KVR_TIME_W{1'b0}});
        end
      end

      assign mark_offset_o[phase*KVR_TIME_W+:KVR_TIME_W] = product_q;
      assign mark_used_o[phase] = slot_used;
    end
  endgenerate

  // LEADER MARK
  wire mark_width_ok = (sync_width_i >= 8'd4) && (sync_width_i <= 8'd127);
  wire mark_ready = mark_leader_i && seq_full_held_i && mark_offsets_ready && mark_width_ok;

  reg mark_sent_q;
  reg mark_seen_q;
  wire mark_switch = dpwm_frame_start_i && seq_full_held_i &&
      ((mark_sent_q && mark_leader_i) || (mark_seen_q && mark_tracking_i));
  wire mark_send = dpwm_frame_start_i && mark_ready && share_full_i && !enum_exchange_i &&
      !mark_switch;

  // FOLLOWER MARK
  // The low time counts from the accepted fall, so a fall outside the
  // capture window never marks a pulse.
  reg mark_open_q;  // the last counted fall was accepted and has not risen
  wire [KVR_COUNT_W-1:0] mark_threshold = {2'b00, sync_width_i} + {3'b000, sync_width_i[7:1]};
  wire mark_wide = follow_rise_i && mark_open_q && (follow_rise_time_i >= mark_threshold);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_sent_q <= 1'b0;
      mark_seen_q <= 1'b0;
      mark_open_q <= 1'b0;
    end else begin
      if (dpwm_frame_start_i) begin
        mark_sent_q <= mark_send;
      end else if (!mark_leader_i) begin
        mark_sent_q <= 1'b0;
      end

      if (dpwm_frame_start_i || !mark_tracking_i) begin
        mark_seen_q <= 1'b0;
      end else if (mark_wide) begin
        mark_seen_q <= 1'b1;
      end

      if (follow_fall_i || follow_rise_i || !mark_tracking_i) begin
        mark_open_q <= 1'b0;
      end else if (follow_accept_i) begin
        mark_open_q <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign mark_width_o = mark_send ? {sync_width_i[6:0], 1'b0} : sync_width_i;
  assign mark_ready_o = mark_ready;
  assign mark_switch_o = mark_switch;
  assign mark_offsets_ready_o = mark_offsets_ready;

endmodule
