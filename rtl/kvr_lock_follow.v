// SYNC edges, capture window and phase error of a follower.
module kvr_lock_follow (
    clk,
    rst_n,
    line_delay_i,
    capture_window_i,
    blackout_i,
    follow_run_i,
    dpwm_frame_start_i,
    dpwm_frame_count_i,
    sync_sync_i,
    follow_fall_o,
    follow_accept_o,
    follow_error_o,
    follow_stamp_o,
    follow_miss_o,
    follow_rise_o,
    follow_rise_time_o,
    follow_merged_rise_o,
    follow_merged_time_o
);
  `include "kvr_widths.vh"

  localparam ERROR_W = KVR_COUNT_W + 1;  // signed phase error, counts
  localparam STAMP_W = 26;  // cycle stamp of a fall
  localparam [KVR_COUNT_W-1:0] SINCE_MAX = {KVR_COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [7:0] line_delay_i;
  input wire [7:0] capture_window_i;  // W
  input wire [7:0] blackout_i;

  // FRAMES
  input wire follow_run_i;  // windows count
  input wire dpwm_frame_start_i;
  input wire [KVR_COUNT_W-1:0] dpwm_frame_count_i;
  input wire sync_sync_i;

  // RESULTS
  output wire follow_fall_o;  // counted fall, any count
  output wire follow_accept_o;
  output signed [ERROR_W-1:0] follow_error_o;
  output wire [STAMP_W-1:0] follow_stamp_o;
  output wire follow_miss_o;
  output wire follow_rise_o;  // first rise after a counted fall
  output wire [KVR_COUNT_W-1:0] follow_rise_time_o;  // cycles from the fall to the rise
  output wire follow_merged_rise_o;  // first rise after the blackout
  output wire [KVR_COUNT_W-1:0] follow_merged_time_o;

  // WINDOW BOUNDS
  // Derived from static settings and registered, so no compare in the edge
  // path carries an add.
  reg [KVR_COUNT_W-1:0] follow_latency_q;  // E
  reg signed [ERROR_W-1:0] follow_late_lo_q;  // E - W
  reg [KVR_COUNT_W-1:0] follow_late_hi_q;  // E + W
  reg signed [ERROR_W-1:0] follow_early_max_q;  // W - E

  wire [KVR_COUNT_W-1:0] follow_window = {{(KVR_COUNT_W - 8) {1'b0}}, capture_window_i};
  wire [KVR_COUNT_W-1:0] follow_latency = {{(KVR_COUNT_W - 8) {1'b0}}, line_delay_i} + 10'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_latency_q   <= {KVR_COUNT_W{1'b0}};
      follow_late_lo_q   <= {ERROR_W{1'b0}};
      follow_late_hi_q   <= {KVR_COUNT_W{1'b0}};
      follow_early_max_q <= {ERROR_W{1'b0}};
    end else begin
      follow_latency_q   <= follow_latency;
      follow_late_lo_q   <= $signed({1'b0, follow_latency_q}) - $signed({1'b0, follow_window});
      follow_late_hi_q   <= follow_latency_q + follow_window;
      follow_early_max_q <= $signed({1'b0, follow_window}) - $signed({1'b0, follow_latency_q});
    end
  end

  // EDGE DETECTION
  reg follow_line_q;
  reg [KVR_COUNT_W-1:0] follow_since_q;  // cycles since the last counted fall
  reg follow_rise_wait_q;
  reg follow_merged_wait_q;
  reg [STAMP_W-1:0] follow_cycle_q;

  wire follow_fall = follow_line_q && !sync_sync_i;
  wire follow_past_blackout = follow_since_q > {{(KVR_COUNT_W - 8) {1'b0}}, blackout_i};
  wire follow_counted = follow_fall && follow_past_blackout;
  wire follow_rise = follow_rise_wait_q && sync_sync_i;

  // The merged pulse of the dies in fallback can rise and fall again within
  // the blackout, so its rise is taken only after the blackout.
  wire follow_merged_rise = follow_merged_wait_q && sync_sync_i && follow_past_blackout;

  wire signed [ERROR_W-1:0] follow_count = $signed({1'b0, dpwm_frame_count_i});
  wire follow_in_late = (follow_count >= follow_late_lo_q) &&
      (dpwm_frame_count_i <= follow_late_hi_q);
  wire follow_after_close = dpwm_frame_count_i > follow_late_hi_q;
  wire follow_early_fits = $signed({1'b0, follow_since_q}) <= follow_early_max_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_line_q <= 1'b1;
      follow_since_q <= SINCE_MAX;
      follow_rise_wait_q <= 1'b0;
      follow_merged_wait_q <= 1'b0;
      follow_cycle_q <= {STAMP_W{1'b0}};
    end else begin
      follow_line_q  <= sync_sync_i;
      follow_cycle_q <= follow_cycle_q + 1'b1;

      if (follow_counted) begin
        follow_since_q <= {{(KVR_COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (follow_since_q != SINCE_MAX) begin
        follow_since_q <= follow_since_q + 1'b1;
      end

      if (follow_counted) begin
        follow_rise_wait_q <= 1'b1;
      end else if (follow_rise) begin
        follow_rise_wait_q <= 1'b0;
      end

      if (follow_counted) begin
        follow_merged_wait_q <= 1'b1;
      end else if (follow_merged_rise) begin
        follow_merged_wait_q <= 1'b0;
      end
    end
  end

  // CANDIDATES
  // A fall after the window has closed may belong to the early part of the
  // next window. The last such fall is kept until the next frame start.
  reg follow_cand_q;
  reg [STAMP_W-1:0] follow_cand_stamp_q;

  reg follow_late_s1;
  reg signed [ERROR_W-1:0] follow_late_error_s1;
  reg [STAMP_W-1:0] follow_late_stamp_s1;
  reg follow_early_s1;
  reg signed [ERROR_W-1:0] follow_early_error_s1;
  reg [STAMP_W-1:0] follow_early_stamp_s1;
  reg follow_rise_s1;
  reg [KVR_COUNT_W-1:0] follow_rise_time_s1;
  reg follow_merged_s1;
  reg [KVR_COUNT_W-1:0] follow_merged_time_s1;
  reg follow_fall_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_cand_q <= 1'b0;
      follow_cand_stamp_q <= {STAMP_W{1'b0}};
      follow_late_s1 <= 1'b0;
      follow_late_error_s1 <= {ERROR_W{1'b0}};
      follow_late_stamp_s1 <= {STAMP_W{1'b0}};
      follow_early_s1 <= 1'b0;
      follow_early_error_s1 <= {ERROR_W{1'b0}};
      follow_early_stamp_s1 <= {STAMP_W{1'b0}};
      follow_rise_s1 <= 1'b0;
      follow_rise_time_s1 <= {KVR_COUNT_W{1'b0}};
      follow_merged_s1 <= 1'b0;
      follow_merged_time_s1 <= {KVR_COUNT_W{1'b0}};
      follow_fall_s1 <= 1'b0;
    end else begin
      if (follow_counted && follow_after_close) begin
        follow_cand_q <= 1'b1;
        follow_cand_stamp_q <= follow_cycle_q;
      end else if (dpwm_frame_start_i) begin
        follow_cand_q <= 1'b0;
      end

      follow_late_s1 <= follow_counted && follow_in_late;
      follow_late_error_s1 <= follow_count - $signed({1'b0, follow_latency_q});
      follow_late_stamp_s1 <= follow_cycle_q;

      follow_early_s1 <= dpwm_frame_start_i && follow_cand_q && follow_early_fits;
      follow_early_error_s1 <= -$signed({1'b0, follow_since_q}) - $signed({1'b0, follow_latency_q});
      follow_early_stamp_s1 <= follow_cand_stamp_q;

      follow_rise_s1 <= follow_rise;
      follow_rise_time_s1 <= follow_since_q;
      follow_merged_s1 <= follow_merged_rise;
      follow_merged_time_s1 <= follow_since_q;
      follow_fall_s1 <= follow_counted;
    end
  end

  // ACCEPTANCE
  reg follow_window_valid_q;  // frame started while windows count
  reg follow_taken_q;  // a fall was accepted in this window
  reg follow_accept_q;
  reg signed [ERROR_W-1:0] follow_error_q;
  reg [STAMP_W-1:0] follow_stamp_q;
  reg follow_miss_q;

  wire follow_take_late = follow_late_s1 && !follow_early_s1 && !follow_taken_q;
  wire follow_take = follow_early_s1 || follow_take_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_window_valid_q <= 1'b0;
      follow_taken_q <= 1'b0;
      follow_accept_q <= 1'b0;
      follow_error_q <= {ERROR_W{1'b0}};
      follow_stamp_q <= {STAMP_W{1'b0}};
      follow_miss_q <= 1'b0;
    end else begin
      follow_miss_q <= dpwm_frame_start_i && follow_window_valid_q && follow_run_i && !follow_taken_q;

      if (dpwm_frame_start_i) begin
        follow_window_valid_q <= follow_run_i;
        follow_taken_q <= 1'b0;
      end else if (follow_take) begin
        follow_taken_q <= 1'b1;
      end

      follow_accept_q <= follow_take;
      if (follow_take) begin
        follow_error_q <= follow_early_s1 ? follow_early_error_s1 : follow_late_error_s1;
        follow_stamp_q <= follow_early_s1 ? follow_early_stamp_s1 : follow_late_stamp_s1;
      end
    end
  end

  assign follow_fall_o = follow_fall_s1;
  assign follow_accept_o = follow_accept_q;
  assign follow_error_o = follow_error_q;
  assign follow_stamp_o = follow_stamp_q;
  assign follow_miss_o = follow_miss_q;
  assign follow_rise_o = follow_rise_s1;
  assign follow_rise_time_o = follow_rise_time_s1;
  assign follow_merged_rise_o = follow_merged_s1;
  assign follow_merged_time_o = follow_merged_time_s1;

endmodule
