// Frame timing: SYNC, frequency compensation, slot offsets and fallback.
module kvr_lock #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    period_i,
    sync_width_i,
    line_delay_i,
    capture_window_i,
    max_slew_i,
    log2_m_i,
    loss_count_i,
    zero_bin_i,
    fallback_bin_i,
    blackout_i,
    enum_leader_i,
    enum_sync_en_i,
    enum_phases_i,
    seq_slot_i,
    seq_slot_valid_i,
    dpwm_frame_start_i,
    dpwm_frame_count_i,
    sync_sync_i,
    sync_pull_o,
    lock_period_o,
    lock_adjust_o,
    lock_adjust_valid_o,
    lock_offset_o,
    lock_locked_o,
    lock_fallback_o,
    lock_trim_o
);
  `include "kvr_widths.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [KVR_TIME_W-1:0] period_i;
  input wire [7:0] sync_width_i;
  // The follower path is not built, so its settings and the line input
  // are not read yet.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [7:0] line_delay_i;
  input wire [7:0] capture_window_i;  // half width, counts
  input wire [7:0] max_slew_i;
  input wire [3:0] log2_m_i;
  input wire [3:0] loss_count_i;  // K
  input wire [7:0] zero_bin_i;
  input wire [7:0] fallback_bin_i;
  input wire [7:0] blackout_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // STACK
  input wire enum_leader_i;
  input wire enum_sync_en_i;  // frames are running
  input wire [KVR_NPHASE_W-1:0] enum_phases_i;  // N
  input wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_slot_i;
  input wire [PHASES_PER_DIE-1:0] seq_slot_valid_i;

  // TIMEBASE
  input wire dpwm_frame_start_i;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_COUNT_W-1:0] dpwm_frame_count_i;

  // SYNC LINE
  input wire sync_sync_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire sync_pull_o;

  // OUTPUTS
  output wire [KVR_TIME_W-1:0] lock_period_o;
  output signed [KVR_COUNT_W-1:0] lock_adjust_o;
  output wire lock_adjust_valid_o;
  output wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_offset_o;
  output wire lock_locked_o;
  output wire lock_fallback_o;
  output signed [KVR_TIME_W-1:0] lock_trim_o;

  localparam SLOT_STEPS = KVR_PHASE_W;
  localparam STEP_W = 3;
  localparam SETTINGS_W = KVR_TIME_W + KVR_NPHASE_W + PHASES_PER_DIE * (KVR_PHASE_W + 1);

  // LEADER SYNC PULSE
  wire lock_drive_sync = enum_leader_i & enum_sync_en_i;

  reg [7:0] lock_sync_left_q;
  reg lock_sync_pull_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_sync_left_q <= 8'd0;
      lock_sync_pull_q <= 1'b0;
    end else if (!lock_drive_sync) begin
      lock_sync_left_q <= 8'd0;
      lock_sync_pull_q <= 1'b0;
    end else if (dpwm_frame_start_i) begin
      lock_sync_left_q <= sync_width_i;
      lock_sync_pull_q <= |sync_width_i;
    end else if (|lock_sync_left_q) begin
      lock_sync_left_q <= lock_sync_left_q - 8'd1;
      lock_sync_pull_q <= lock_sync_left_q != 8'd1;
    end
  end

  // CHANGE DETECTION
  // The settings snapshot covers everything an offset depends on. A set
  // computed from a snapshot that no longer matches is never applied.
  wire [SETTINGS_W-1:0] lock_settings = {period_i, enum_phases_i, seq_slot_i, seq_slot_valid_i};

  reg [SETTINGS_W-1:0] lock_snapshot_q;
  reg lock_snapshot_valid_q;
  reg lock_calc_busy_q;
  reg lock_mul_busy_q;
  reg [STEP_W-1:0] lock_mul_step_q;
  reg lock_pending_q;

  wire lock_div_done;
  wire lock_div_busy;
  wire lock_settings_changed = !lock_snapshot_valid_q || (lock_settings != lock_snapshot_q);
  wire lock_calc_start = lock_settings_changed && !lock_calc_busy_q && !lock_div_busy;
  wire lock_apply = dpwm_frame_start_i && lock_pending_q && !lock_settings_changed;

  // SLOT LENGTH
  wire [KVR_TIME_W-1:0] lock_div_quotient;

  kvr_div #(
      .DIVIDEND_W(KVR_TIME_W),
      .DIVISOR_W (KVR_NPHASE_W)
  ) u_slot_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .div_start_i   (lock_calc_start),
      .div_dividend_i(period_i),
      .div_divisor_i (enum_phases_i),
      .div_busy_o    (lock_div_busy),
      .div_done_o    (lock_div_done),
      .div_quotient_o(lock_div_quotient)
  );

  reg [KVR_TIME_W-1:0] lock_slot_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_snapshot_q <= {SETTINGS_W{1'b0}};
      lock_snapshot_valid_q <= 1'b0;
      lock_calc_busy_q <= 1'b0;
      lock_mul_busy_q <= 1'b0;
      lock_mul_step_q <= {STEP_W{1'b0}};
      lock_slot_len_q <= {KVR_TIME_W{1'b0}};
      lock_pending_q <= 1'b0;
    end else begin
      if (lock_calc_start) begin
        lock_snapshot_q <= lock_settings;
        lock_snapshot_valid_q <= 1'b1;
        lock_calc_busy_q <= 1'b1;
        lock_pending_q <= 1'b0;
      end else if (lock_div_done) begin
        lock_slot_len_q <= lock_div_quotient;
        lock_mul_busy_q <= 1'b1;
        lock_mul_step_q <= {STEP_W{1'b0}};
      end else if (lock_mul_busy_q) begin
        lock_mul_step_q <= lock_mul_step_q + 1'b1;
        if (lock_mul_step_q == SLOT_STEPS - 1) begin
          lock_mul_busy_q  <= 1'b0;
          lock_calc_busy_q <= 1'b0;
          lock_pending_q   <= 1'b1;
        end
      end

      if (lock_apply) begin
        lock_pending_q <= 1'b0;
      end
    end
  end

  // OFFSETS
  // Each phase multiplies its slot by the slot length with one shift-add
  // per cycle, most significant slot bit first.
  wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_product;

  reg  [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_offset_q;

  genvar phase;
  generate
    for (phase = 0; phase < PHASES_PER_DIE; phase = phase + 1) begin : g_phase
      wire [KVR_PHASE_W-1:0] slot = lock_snapshot_q[PHASES_PER_DIE+phase*KVR_PHASE_W+:KVR_PHASE_W];
      wire slot_valid = lock_snapshot_q[phase];
      wire [KVR_NPHASE_W-1:0] phases = lock_snapshot_q[PHASES_PER_DIE*(KVR_PHASE_W+1)+:KVR_NPHASE_W];

      // a slot outside 0 to N-1 gets offset 0
      wire slot_used = slot_valid && ({1'b0, slot} < phases);
      wire [KVR_PHASE_W-1:0] slot_bits = slot << lock_mul_step_q;
      wire multiplier_bit = slot_used && slot_bits[KVR_PHASE_W-1];

      reg [KVR_TIME_W-1:0] product_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (lock_div_done) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (lock_mul_busy_q) begin
          product_q <= {product_q[KVR_TIME_W-2:0], 1'b0} + (multiplier_bit ? lock_slot_len_q : {KVR_TIME_W{1'b0}});
        end
      end

      assign lock_product[phase*KVR_TIME_W+:KVR_TIME_W] = product_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_offset_q <= {PHASES_PER_DIE * KVR_TIME_W{1'b0}};
    end else if (lock_apply) begin
      lock_offset_q <= lock_product;
    end
  end

  // OUTPUTS
  // The follower path (capture, phase detector, compensator and fallback)
  // is not built, so a follower runs untrimmed and reports no lock.
  assign sync_pull_o = lock_sync_pull_q;
  assign lock_period_o = period_i;
  assign lock_adjust_o = {KVR_COUNT_W{1'b0}};
  assign lock_adjust_valid_o = 1'b0;
  assign lock_offset_o = lock_offset_q;
  assign lock_locked_o = lock_drive_sync;
  assign lock_fallback_o = 1'b0;
  assign lock_trim_o = {KVR_TIME_W{1'b0}};

endmodule
