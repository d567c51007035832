// Die timebase and the phase channels.
module kvr_dpwm #(
    parameter PHASES_PER_DIE = 4,
    parameter DITHER_BITS = 4
) (
    clk,
    rst_n,
    lock_period_i,
    lock_adjust_i,
    lock_adjust_valid_i,
    enum_frame_align_i,
    lock_load_i,
    lock_load_count_i,
    dpwm_frame_start_o,
    dpwm_frame_count_o,
    lock_offset_i,
    vloop_ontime_s4_i,
    share_trim_i,
    charge_ontime_i,
    min_on_i,
    min_off_i,
    ch_enable_i,
    ch_charge_i,
    ch_force_on_i,
    ch_force_low_i,
    ch_force_tri_i,
    ch_cut_i,
    pwm_o,
    dpwm_high_o,
    dpwm_ontime_s5_o
);
  `include "kvr_widths.vh"
  `include "kvr_states.vh"

  input wire clk;
  input wire rst_n;

  // TIMEBASE
  input wire [KVR_TIME_W-1:0] lock_period_i;  // next frame, 10.8
  input signed [KVR_COUNT_W-1:0] lock_adjust_i;  // counts added to the frame in progress
  input wire lock_adjust_valid_i;
  input wire enum_frame_align_i;  // restart the frame now
  input wire lock_load_i;  // move the count, frame end kept
  input wire [KVR_COUNT_W-1:0] lock_load_count_i;  // count of the next cycle, not 0
  output wire dpwm_frame_start_o;
  output wire [KVR_COUNT_W-1:0] dpwm_frame_count_o;

  // CHANNEL REQUESTS
  input wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_offset_i;
  input wire [KVR_TIME_W-1:0] vloop_ontime_s4_i;
  input wire [PHASES_PER_DIE*KVR_TRIM_W-1:0] share_trim_i;
  input wire [KVR_TIME_W-1:0] charge_ontime_i;
  input wire [KVR_MIN_TIME_W-1:0] min_on_i;
  input wire [KVR_MIN_TIME_W-1:0] min_off_i;
  input wire [PHASES_PER_DIE-1:0] ch_enable_i;  // switch in slot
  input wire [PHASES_PER_DIE-1:0] ch_charge_i;  // open loop at charge_ontime_i
  input wire [PHASES_PER_DIE-1:0] ch_force_on_i;
  input wire [PHASES_PER_DIE-1:0] ch_force_low_i;
  input wire [PHASES_PER_DIE-1:0] ch_force_tri_i;
  input wire [PHASES_PER_DIE-1:0] ch_cut_i;  // end this on-time

  // PINS AND STATUS
  output wire [2*PHASES_PER_DIE-1:0] pwm_o;
  output wire [PHASES_PER_DIE-1:0] dpwm_high_o;
  output wire [PHASES_PER_DIE*KVR_TIME_W-1:0] dpwm_ontime_s5_o;

  localparam DPWM_SUM_W = KVR_COUNT_W + 2;  // signed frame-end sums
  localparam DPWM_TRIM_SUM_W = KVR_TIME_W + 2;  // signed trim-stage sums
  localparam [KVR_COUNT_W-1:0] DPWM_COUNT_MAX = {KVR_COUNT_W{1'b1}};
  localparam signed [DPWM_SUM_W-1:0] DPWM_ONE = 1;

  // TIMEBASE
  reg [KVR_COUNT_W-1:0] dpwm_count_q;
  reg dpwm_frame_start_q;
  reg [KVR_COUNT_W-1:0] dpwm_last_q;  // last count of the frame in progress
  reg [KVR_FRAC_W-1:0] dpwm_frac_q;
  reg signed [KVR_COUNT_W-1:0] dpwm_adjust_next_q;  // adjust held for the next frame
  reg [KVR_COUNT_W-1:0] dpwm_hold_q;  // cycles the count still stands
  reg [KVR_TIME_W-1:0] dpwm_period_q;  // period of the frame in progress
  reg signed [DPWM_TRIM_SUM_W-1:0] dpwm_limit_hi_q;  // period minus min off

  wire dpwm_frame_end = !dpwm_frame_start_q && (dpwm_count_q >= dpwm_last_q);
  wire dpwm_frame_close = dpwm_frame_end || enum_frame_align_i;

  wire [KVR_FRAC_W:0] dpwm_frac_sum = {1'b0, dpwm_frac_q} + {1'b0, lock_period_i[KVR_FRAC_W-1:0]};
  wire signed [DPWM_SUM_W-1:0] dpwm_adjust_now = lock_adjust_valid_i ?
      {{(DPWM_SUM_W - KVR_COUNT_W) {lock_adjust_i[KVR_COUNT_W-1]}}, lock_adjust_i} :
      {DPWM_SUM_W{1'b0}};

  // A positive adjust inside a frame holds the count instead of moving the
  // frame end, so the turn-ons still to come in the frame move with it.
  wire dpwm_hold_start = lock_adjust_valid_i && !lock_adjust_i[KVR_COUNT_W-1] &&
      (lock_adjust_i != {KVR_COUNT_W{1'b0}}) && !dpwm_frame_start_q && !dpwm_frame_close;
  wire dpwm_holding = dpwm_hold_start || (dpwm_hold_q != {KVR_COUNT_W{1'b0}});
  wire [KVR_COUNT_W:0] dpwm_hold_sum = {1'b0, dpwm_hold_q} + {1'b0, lock_adjust_i} - 1'b1;
  wire [KVR_COUNT_W-1:0] dpwm_hold_next = !dpwm_hold_start ? dpwm_hold_q - 1'b1 :
      dpwm_hold_sum[KVR_COUNT_W] ? DPWM_COUNT_MAX : dpwm_hold_sum[KVR_COUNT_W-1:0];
  wire signed [DPWM_SUM_W-1:0] dpwm_adjust_end = dpwm_hold_start ? {DPWM_SUM_W{1'b0}} : dpwm_adjust_now;

  wire signed [DPWM_SUM_W-1:0] dpwm_adjust_held = {
    {(DPWM_SUM_W - KVR_COUNT_W) {dpwm_adjust_next_q[KVR_COUNT_W-1]}}, dpwm_adjust_next_q
  };

  // The new frame's length, the held and the current adjust and the -1 for
  // the last count are summed as one carry-save tree.
  wire signed [DPWM_SUM_W-1:0] dpwm_length_int = {2'b00, lock_period_i[KVR_TIME_W-1:KVR_FRAC_W]};
  wire signed [DPWM_SUM_W-1:0] dpwm_length_carry = {
    {(DPWM_SUM_W - 1) {1'b0}}, dpwm_frac_sum[KVR_FRAC_W]
  };
  wire signed [DPWM_SUM_W-1:0] dpwm_last_new = dpwm_length_int + dpwm_length_carry +
      dpwm_adjust_held + dpwm_adjust_now - DPWM_ONE;
  wire signed [DPWM_SUM_W-1:0] dpwm_last_old = {2'b00, dpwm_last_q};
  wire signed [DPWM_SUM_W-1:0] dpwm_last_moved = dpwm_last_old + dpwm_adjust_end;
  wire signed [DPWM_SUM_W-1:0] dpwm_last_sum = dpwm_frame_start_q ? dpwm_last_new : dpwm_last_moved;

  reg [KVR_COUNT_W-1:0] dpwm_last_next;
  always @* begin
    if (dpwm_last_sum[DPWM_SUM_W-1]) begin
      dpwm_last_next = {KVR_COUNT_W{1'b0}};
    end else if (dpwm_last_sum[DPWM_SUM_W-2:KVR_COUNT_W] != 0) begin
      dpwm_last_next = DPWM_COUNT_MAX;
    end else begin
      dpwm_last_next = dpwm_last_sum[KVR_COUNT_W-1:0];
    end
  end

  wire [KVR_TIME_W-1:0] dpwm_period_next = dpwm_frame_start_q ? lock_period_i : dpwm_period_q;
  wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_period_wide = {2'b00, dpwm_period_next};
  wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_min_off_wide = {
    {(DPWM_TRIM_SUM_W - KVR_MIN_TIME_W - KVR_FRAC_W) {1'b0}}, min_off_i, {KVR_FRAC_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpwm_count_q <= {KVR_COUNT_W{1'b0}};
      dpwm_frame_start_q <= 1'b1;
      dpwm_last_q <= {KVR_COUNT_W{1'b0}};
      dpwm_frac_q <= {KVR_FRAC_W{1'b0}};
      dpwm_adjust_next_q <= {KVR_COUNT_W{1'b0}};
      dpwm_hold_q <= {KVR_COUNT_W{1'b0}};
      dpwm_period_q <= {KVR_TIME_W{1'b0}};
      dpwm_limit_hi_q <= {DPWM_TRIM_SUM_W{1'b0}};
    end else begin
      if (lock_load_i) begin
        dpwm_count_q <= lock_load_count_i;
      end else if (dpwm_frame_close) begin
        dpwm_count_q <= {KVR_COUNT_W{1'b0}};
      end else if (!dpwm_holding) begin
        dpwm_count_q <= dpwm_count_q + 1'b1;
      end
      dpwm_frame_start_q <= dpwm_frame_close && !lock_load_i;

      if (lock_load_i || dpwm_frame_close || !dpwm_holding) begin
        dpwm_hold_q <= {KVR_COUNT_W{1'b0}};
      end else begin
        dpwm_hold_q <= dpwm_hold_next;
      end

      if (dpwm_frame_start_q || lock_adjust_valid_i) begin
        dpwm_last_q <= dpwm_last_next;
      end

      if (dpwm_frame_start_q) begin
        dpwm_frac_q <= dpwm_frac_sum[KVR_FRAC_W-1:0];
      end

      if (dpwm_frame_close) begin
        dpwm_adjust_next_q <= dpwm_adjust_now[KVR_COUNT_W-1:0];
      end else if (dpwm_frame_start_q) begin
        dpwm_adjust_next_q <= {KVR_COUNT_W{1'b0}};
      end

      dpwm_period_q   <= dpwm_period_next;
      dpwm_limit_hi_q <= dpwm_period_wide - dpwm_min_off_wide;
    end
  end

  assign dpwm_frame_start_o = dpwm_frame_start_q;
  assign dpwm_frame_count_o = dpwm_count_q;

  // TRIM STAGE AND CHANNELS
  wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_limit_lo = {
    {(DPWM_TRIM_SUM_W - KVR_MIN_TIME_W - KVR_FRAC_W) {1'b0}}, min_on_i, {KVR_FRAC_W{1'b0}}
  };
  wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_ontime_base = {2'b00, vloop_ontime_s4_i};

  genvar ch;
  generate
    for (ch = 0; ch < PHASES_PER_DIE; ch = ch + 1) begin : g_channel
      wire [KVR_TRIM_W-1:0] dpwm_trim = share_trim_i[ch*KVR_TRIM_W+:KVR_TRIM_W];
      wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_trim_wide = {
        {(DPWM_TRIM_SUM_W - KVR_TRIM_W) {dpwm_trim[KVR_TRIM_W-1]}}, dpwm_trim
      };
      reg [KVR_TIME_W-1:0] dpwm_ontime_s5_q;

      // The sum and its distances to both limits are formed side by side, so
      // the stage holds one add and a select. The selects cover the sum's
      // top bits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_trim_sum = dpwm_ontime_base + dpwm_trim_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_trim_above = dpwm_ontime_base + dpwm_trim_wide -
          dpwm_limit_hi_q;
      wire signed [DPWM_TRIM_SUM_W-1:0] dpwm_trim_below = dpwm_ontime_base + dpwm_trim_wide -
          dpwm_limit_lo;

      reg [KVR_TIME_W-1:0] dpwm_ontime_clamped;
      always @* begin
        if (!dpwm_trim_above[DPWM_TRIM_SUM_W-1]) begin
          dpwm_ontime_clamped = dpwm_limit_hi_q[KVR_TIME_W-1:0];
        end else if (dpwm_trim_below[DPWM_TRIM_SUM_W-1]) begin
          dpwm_ontime_clamped = dpwm_limit_lo[KVR_TIME_W-1:0];
        end else begin
          dpwm_ontime_clamped = dpwm_trim_sum[KVR_TIME_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dpwm_ontime_s5_q <= {KVR_TIME_W{1'b0}};
        end else begin
          dpwm_ontime_s5_q <= dpwm_ontime_clamped;
        end
      end

      assign dpwm_ontime_s5_o[ch*KVR_TIME_W+:KVR_TIME_W] = dpwm_ontime_s5_q;

      kvr_dpwm_channel #(
          .DITHER_BITS(DITHER_BITS)
      ) u_channel (
          .clk               (clk),
          .rst_n             (rst_n),
          .dpwm_frame_start_i(dpwm_frame_start_q),
          .dpwm_frame_count_i(dpwm_count_q),
          .lock_offset_i     (lock_offset_i[ch*KVR_TIME_W+:KVR_TIME_W]),
          .dpwm_ontime_s5_i  (dpwm_ontime_s5_q),
          .charge_ontime_i   (charge_ontime_i),
          .min_on_i          (min_on_i),
          .min_off_i         (min_off_i),
          .ch_enable_i       (ch_enable_i[ch]),
          .ch_charge_i       (ch_charge_i[ch]),
          .ch_force_on_i     (ch_force_on_i[ch]),
          .ch_force_low_i    (ch_force_low_i[ch]),
          .ch_force_tri_i    (ch_force_tri_i[ch]),
          .ch_cut_i          (ch_cut_i[ch]),
          .pwm_o             (pwm_o[2*ch+:2]),
          .dpwm_high_o       (dpwm_high_o[ch])
      );
    end
  endgenerate

endmodule
