// Frequency compensator: period trim from the spacing of accepted SYNC falls.
module kvr_lock_comp (
    clk,
    rst_n,
    log2_m_i,
    zero_bin_i,
    comp_clear_i,
    comp_run_i,
    comp_restart_i,
    comp_hold_i,
    comp_relock_i,
    comp_period_i,
    follow_accept_i,
    follow_stamp_i,
    follow_miss_i,
    comp_trim_o,
    comp_trimmed_o
);
  `include "kvr_widths.vh"

  localparam STAMP_W = 26;
  localparam PERIODS_W = 16;  // accepted periods in a window, M up to 2^15
  localparam DIFF_W = 36;  // signed 256 C - n M
  localparam TRIM_W = 12;  // signed trim, 1/256 count
  localparam SUM_W = TRIM_W + 2;
  localparam signed [SUM_W-1:0] TRIM_MAX = 2047;
  localparam signed [SUM_W-1:0] STEP_MAX = 4095;
  localparam UPDATE_STAGES = 5;
  localparam HOLD_PERIODS_W = 8;  // spans up to 256 periods
  localparam HOLD_SPAN_W = 3;  // log2 of the span less 4
  localparam HOLD_STAMP_W = 19;  // 256 periods of the longest frame
  localparam HOLD_DIFF_W = HOLD_STAMP_W + 5;
  localparam HOLD_STAGES = 2;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [3:0] log2_m_i;  // L
  input wire [7:0] zero_bin_i;

  // CONTROL
  input wire comp_clear_i;  // not a follower: trim 0, next window first
  input wire comp_run_i;  // follower out of fallback
  input wire comp_restart_i;  // period in force changed
  input wire comp_hold_i;  // SYNC lost: take the held trim
  input wire comp_relock_i;  // fallback left for a new leader
  input wire [KVR_TIME_W-1:0] comp_period_i;  // P

  // ACCEPTED FALLS
  input wire follow_accept_i;
  input wire [STAMP_W-1:0] follow_stamp_i;
  input wire follow_miss_i;

  // TRIM
  output signed [TRIM_W-1:0] comp_trim_o;
  output wire comp_trimmed_o;  // a window has completed

  reg signed [TRIM_W-1:0] comp_trim_q;
  reg comp_first_q;
  reg comp_trimmed_q;

  // WINDOW
  reg comp_open_q;
  reg comp_skip_q;  // next accepted fall opens no window
  reg [STAMP_W-1:0] comp_start_q;
  reg [PERIODS_W-1:0] comp_periods_q;
  reg [PERIODS_W-1:0] comp_last_period_q;  // M - 1

  wire comp_discard = comp_clear_i || comp_restart_i || !comp_run_i || follow_miss_i;
  wire comp_close = follow_accept_i && comp_open_q && (comp_periods_q == comp_last_period_q);

  // After a new period the leader may take it one frame later than this
  // die, so the first accepted fall is skipped and the window opens at the
  // second.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_open_q <= 1'b0;
      comp_skip_q <= 1'b1;
      comp_start_q <= {STAMP_W{1'b0}};
      comp_periods_q <= {PERIODS_W{1'b0}};
      comp_last_period_q <= {PERIODS_W{1'b0}};
    end else begin
      comp_last_period_q <= ({{(PERIODS_W - 1) {1'b0}}, 1'b1} << log2_m_i) - 1'b1;

      if (comp_restart_i) begin
        comp_skip_q <= 1'b1;
      end else if (follow_accept_i && comp_run_i && !follow_miss_i) begin
        comp_skip_q <= 1'b0;
      end

      if (comp_discard || comp_skip_q) begin
        comp_open_q <= 1'b0;
      end else if (follow_accept_i) begin
        comp_open_q <= 1'b1;
        if (!comp_open_q || comp_close) begin
          comp_start_q   <= follow_stamp_i;
          comp_periods_q <= {PERIODS_W{1'b0}};
        end else begin
          comp_periods_q <= comp_periods_q + 1'b1;
        end
      end
    end
  end

  // UPDATE PIPELINE
  // One stage a cycle: count, shifts, difference, step and bin, sum, clamp.
  // A window closes at most once a frame, so the stages never overlap.
  reg [UPDATE_STAGES-1:0] comp_stage_q;
  reg [STAMP_W-1:0] comp_count_q;  // C
  reg [KVR_TIME_W-1:0] comp_trimmed_period_q;  // n
  reg [3:0] comp_shift_q;  // L of this window
  reg comp_first_s1;
  reg signed [DIFF_W-1:0] comp_count_scaled_q;
  reg signed [DIFF_W-1:0] comp_period_scaled_q;
  reg signed [DIFF_W-1:0] comp_bin_scaled_q;
  reg signed [DIFF_W-1:0] comp_diff_q;  // D
  reg signed [DIFF_W-1:0] comp_step_q;
  reg comp_up_q;
  reg comp_down_q;
  reg signed [SUM_W-1:0] comp_sum_q;

  wire signed [SUM_W-1:0] comp_trim_wide = {
    {(SUM_W - TRIM_W) {comp_trim_q[TRIM_W-1]}}, comp_trim_q
  };
  wire signed [KVR_TIME_W-1:0] comp_trim_long = {
    {(KVR_TIME_W - TRIM_W) {comp_trim_q[TRIM_W-1]}}, comp_trim_q
  };

  // step clamped to the span that can still move the trim
  wire comp_step_high = comp_step_q > $signed({{(DIFF_W - SUM_W) {1'b0}}, STEP_MAX});
  wire comp_step_low = comp_step_q < -$signed({{(DIFF_W - SUM_W) {1'b0}}, STEP_MAX});
  wire signed [SUM_W-1:0] comp_step_clamped = comp_step_high ? STEP_MAX :
      comp_step_low ? -STEP_MAX : comp_step_q[SUM_W-1:0];
  wire signed [SUM_W-1:0] comp_lsb_step = comp_up_q ? 14'sd1 : comp_down_q ? -14'sd1 : 14'sd0;

  wire comp_kill = comp_clear_i || comp_restart_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_stage_q <= {UPDATE_STAGES{1'b0}};
      comp_count_q <= {STAMP_W{1'b0}};
      comp_trimmed_period_q <= {KVR_TIME_W{1'b0}};
      comp_shift_q <= 4'd0;
      comp_first_s1 <= 1'b0;
      comp_count_scaled_q <= {DIFF_W{1'b0}};
      comp_period_scaled_q <= {DIFF_W{1'b0}};
      comp_bin_scaled_q <= {DIFF_W{1'b0}};
      comp_diff_q <= {DIFF_W{1'b0}};
      comp_step_q <= {DIFF_W{1'b0}};
      comp_up_q <= 1'b0;
      comp_down_q <= 1'b0;
      comp_sum_q <= {SUM_W{1'b0}};
    end else begin
      comp_stage_q <= comp_kill ? {UPDATE_STAGES{1'b0}} :
          {comp_stage_q[UPDATE_STAGES-2:0], comp_close && comp_run_i && !follow_miss_i};

      // count and trimmed period
      if (comp_close) begin
        comp_count_q <= follow_stamp_i - comp_start_q;
        comp_trimmed_period_q <= comp_period_i + comp_trim_long;
        comp_shift_q <= log2_m_i;
        comp_first_s1 <= comp_first_q;
      end

      // scaled count, period and bin
      comp_count_scaled_q <= $signed(
          {{(DIFF_W - STAMP_W - KVR_FRAC_W) {1'b0}}, comp_count_q, {KVR_FRAC_W{1'b0}}}
      );
      comp_period_scaled_q <= $signed(
          {{(DIFF_W - KVR_TIME_W) {1'b0}}, comp_trimmed_period_q}
      ) <<< comp_shift_q;
      comp_bin_scaled_q <= $signed({{(DIFF_W - 8) {1'b0}}, zero_bin_i}) <<< comp_shift_q;

      // difference
      comp_diff_q <= comp_count_scaled_q - comp_period_scaled_q;

      // step and bin
      comp_step_q <= comp_diff_q >>> comp_shift_q;
      comp_up_q <= comp_diff_q > comp_bin_scaled_q;
      comp_down_q <= comp_diff_q < -comp_bin_scaled_q;

      // sum
      comp_sum_q <= comp_trim_wide + (comp_first_s1 ? comp_step_clamped : comp_lsb_step);
    end
  end

  // HOLD ESTIMATE
  // The trim taken into fallback is measured over the longest run of
  // accepted falls, up to 256 periods, because the one-LSB steps leave the
  // trim several LSB off. A span of 2^j periods gives 256 C / 2^j - P with a
  // shift. A shorter span never replaces a longer estimate.
  reg comp_hold_open_q;
  reg [HOLD_STAMP_W-1:0] comp_hold_start_q;
  reg [HOLD_PERIODS_W-1:0] comp_hold_periods_q;
  reg comp_hold_valid_q;
  reg [HOLD_SPAN_W-1:0] comp_hold_span_q;  // span of the held estimate
  reg signed [TRIM_W-1:0] comp_hold_trim_q;

  wire comp_hold_fall = follow_accept_i && !comp_discard && !comp_skip_q;
  wire [HOLD_PERIODS_W-1:0] comp_hold_next = comp_hold_periods_q + 1'b1;

  reg comp_hold_end;
  reg [HOLD_SPAN_W-1:0] comp_hold_span;

  always @(*) begin
    comp_hold_end  = 1'b1;
    comp_hold_span = 3'd0;
    case (comp_hold_next)
      8'd16:   comp_hold_span = 3'd0;
      8'd32:   comp_hold_span = 3'd1;
      8'd64:   comp_hold_span = 3'd2;
      8'd128:  comp_hold_span = 3'd3;
      8'd0:    comp_hold_span = 3'd4;
      default: comp_hold_end = 1'b0;
    endcase
  end

  wire comp_hold_take = comp_hold_fall && comp_hold_open_q && comp_hold_end &&
      (!comp_hold_valid_q || comp_hold_span >= comp_hold_span_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_hold_open_q <= 1'b0;
      comp_hold_start_q <= {HOLD_STAMP_W{1'b0}};
      comp_hold_periods_q <= {HOLD_PERIODS_W{1'b0}};
    end else if (comp_discard) begin
      comp_hold_open_q <= 1'b0;
    end else if (comp_hold_fall) begin
      comp_hold_open_q <= 1'b1;
      if (!comp_hold_open_q || comp_hold_next == {HOLD_PERIODS_W{1'b0}}) begin
        comp_hold_start_q   <= follow_stamp_i[HOLD_STAMP_W-1:0];
        comp_hold_periods_q <= {HOLD_PERIODS_W{1'b0}};
      end else begin
        comp_hold_periods_q <= comp_hold_next;
      end
    end
  end

  // count, difference, clamp
  reg [HOLD_STAGES-1:0] comp_hold_stage_q;
  reg [HOLD_STAMP_W-1:0] comp_hold_count_q;
  reg [HOLD_SPAN_W-1:0] comp_hold_span_s1;
  reg [HOLD_SPAN_W-1:0] comp_hold_span_s2;
  reg signed [HOLD_DIFF_W-1:0] comp_hold_diff_q;

  wire [HOLD_DIFF_W-1:0] comp_hold_scaled = {1'b0, comp_hold_count_q, 4'd0} >> comp_hold_span_s1;
  wire [HOLD_DIFF_W-1:0] comp_hold_period = {{(HOLD_DIFF_W - KVR_TIME_W) {1'b0}}, comp_period_i};
  wire signed [HOLD_DIFF_W-1:0] comp_hold_max = {{(HOLD_DIFF_W - SUM_W) {1'b0}}, TRIM_MAX};
  wire comp_hold_high = comp_hold_diff_q > comp_hold_max;
  wire comp_hold_low = comp_hold_diff_q < -comp_hold_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_hold_stage_q <= {HOLD_STAGES{1'b0}};
      comp_hold_count_q <= {HOLD_STAMP_W{1'b0}};
      comp_hold_span_s1 <= {HOLD_SPAN_W{1'b0}};
      comp_hold_span_s2 <= {HOLD_SPAN_W{1'b0}};
      comp_hold_diff_q  <= {HOLD_DIFF_W{1'b0}};
      comp_hold_valid_q <= 1'b0;
      comp_hold_span_q  <= {HOLD_SPAN_W{1'b0}};
      comp_hold_trim_q  <= {TRIM_W{1'b0}};
    end else begin
      comp_hold_stage_q <= comp_kill ? {HOLD_STAGES{1'b0}} :
          {comp_hold_stage_q[HOLD_STAGES-2:0], comp_hold_take};

      if (comp_hold_take) begin
        comp_hold_count_q <= follow_stamp_i[HOLD_STAMP_W-1:0] - comp_hold_start_q;
        comp_hold_span_s1 <= comp_hold_span;
      end
      comp_hold_diff_q  <= $signed(comp_hold_scaled - comp_hold_period);
      comp_hold_span_s2 <= comp_hold_span_s1;

      if (comp_kill || comp_relock_i) begin
        comp_hold_valid_q <= 1'b0;
      end else if (comp_hold_stage_q[HOLD_STAGES-1]) begin
        comp_hold_valid_q <= 1'b1;
        comp_hold_span_q  <= comp_hold_span_s2;
        if (comp_hold_high) begin
          comp_hold_trim_q <= TRIM_MAX[TRIM_W-1:0];
        end else if (comp_hold_low) begin
          comp_hold_trim_q <= -TRIM_MAX[TRIM_W-1:0];
        end else begin
          comp_hold_trim_q <= comp_hold_diff_q[TRIM_W-1:0];
        end
      end
    end
  end

  // TRIM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_trim_q <= {TRIM_W{1'b0}};
      comp_first_q <= 1'b1;
      comp_trimmed_q <= 1'b0;
    end else if (comp_clear_i) begin
      comp_trim_q <= {TRIM_W{1'b0}};
      comp_first_q <= 1'b1;
      comp_trimmed_q <= 1'b0;
    end else if (comp_relock_i) begin
      comp_first_q   <= 1'b1;
      comp_trimmed_q <= 1'b0;
    end else if (comp_restart_i) begin
      comp_first_q <= 1'b1;
    end else if (comp_hold_i && comp_hold_valid_q) begin
      comp_trim_q <= comp_hold_trim_q;
    end else if (comp_stage_q[UPDATE_STAGES-1]) begin
      comp_first_q   <= 1'b0;
      comp_trimmed_q <= 1'b1;
      if (comp_sum_q > TRIM_MAX) begin
        comp_trim_q <= TRIM_MAX[TRIM_W-1:0];
      end else if (comp_sum_q < -TRIM_MAX) begin
        comp_trim_q <= -TRIM_MAX[TRIM_W-1:0];
      end else begin
        comp_trim_q <= comp_sum_q[TRIM_W-1:0];
      end
    end
  end

  assign comp_trim_o = comp_trim_q;
  assign comp_trimmed_o = comp_trimmed_q;

endmodule
