// Up/down interval counter that aligns a die on the merged fallback pulse.
module kvr_lock_fallback (
    clk,
    rst_n,
    sync_width_i,
    fallback_bin_i,
    fallback_run_i,
    dpwm_frame_start_i,
    follow_accept_i,
    follow_error_i,
    follow_rise_i,
    follow_rise_time_i,
    fallback_step_valid_o,
    fallback_step_late_o
);
  `include "kvr_widths.vh"

  localparam ERROR_W = KVR_COUNT_W + 1;
  localparam VALUE_W = KVR_COUNT_W + 3;  // signed w - 2e - q

  input wire clk;
  input wire rst_n;
  input wire [7:0] sync_width_i;
  input wire [7:0] fallback_bin_i;
  input wire fallback_run_i;
  input wire dpwm_frame_start_i;
  input wire follow_accept_i;
  input signed [ERROR_W-1:0] follow_error_i;
  input wire follow_rise_i;
  input wire [KVR_COUNT_W-1:0] follow_rise_time_i;
  output wire fallback_step_valid_o;
  output wire fallback_step_late_o;  // high: shorten the frame by one count

  reg [7:0] fallback_width_q;  // own pulse width of this frame
  reg fallback_fall_q;  // accepted fall of this window held
  reg signed [ERROR_W-1:0] fallback_error_q;
  reg fallback_rise_q;  // merged rise held
  reg [KVR_COUNT_W-1:0] fallback_rise_time_q;
  reg fallback_done_q;

  // Either event may come last, so the held value and the one arriving now
  // are merged before the counter value is formed. A rise held from before
  // the accepted fall belongs to an earlier pulse and is dropped.
  wire fallback_have_fall = fallback_fall_q || follow_accept_i;
  wire fallback_have_rise = follow_rise_i || (fallback_rise_q && !follow_accept_i);
  wire signed [ERROR_W-1:0] fallback_error = follow_accept_i ? follow_error_i : fallback_error_q;
  wire [KVR_COUNT_W-1:0] fallback_rise_time = follow_rise_i ? follow_rise_time_i :
      fallback_rise_time_q;
  wire fallback_decide = fallback_run_i && !dpwm_frame_start_i && !fallback_done_q &&
      fallback_have_fall && fallback_have_rise;

  // COUNTER VALUE
  wire signed [VALUE_W-1:0] fallback_width_wide = $signed(
      {{(VALUE_W - 8) {1'b0}}, fallback_width_q}
  );
  wire signed [VALUE_W-1:0] fallback_error_wide = {
    {(VALUE_W - ERROR_W) {fallback_error[ERROR_W-1]}}, fallback_error
  };
  wire signed [VALUE_W-1:0] fallback_rise_wide = $signed(
      {{(VALUE_W - KVR_COUNT_W) {1'b0}}, fallback_rise_time}
  );
  wire signed [VALUE_W-1:0] fallback_value = fallback_width_wide - (fallback_error_wide <<< 1) -
      fallback_rise_wide;

  reg fallback_value_valid_q;
  reg signed [VALUE_W-1:0] fallback_value_q;
  reg fallback_step_valid_q;
  reg fallback_step_late_q;

  wire signed [VALUE_W-1:0] fallback_bin = $signed({{(VALUE_W - 8) {1'b0}}, fallback_bin_i});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fallback_width_q <= 8'd0;
      fallback_fall_q <= 1'b0;
      fallback_error_q <= {ERROR_W{1'b0}};
      fallback_rise_q <= 1'b0;
      fallback_rise_time_q <= {KVR_COUNT_W{1'b0}};
      fallback_done_q <= 1'b0;
      fallback_value_valid_q <= 1'b0;
      fallback_value_q <= {VALUE_W{1'b0}};
      fallback_step_valid_q <= 1'b0;
      fallback_step_late_q <= 1'b0;
    end else begin
      if (dpwm_frame_start_i) begin
        fallback_width_q <= sync_width_i;
        fallback_fall_q  <= 1'b0;
        fallback_rise_q  <= 1'b0;
        fallback_done_q  <= 1'b0;
      end else begin
        if (follow_accept_i) begin
          fallback_fall_q  <= 1'b1;
          fallback_error_q <= follow_error_i;
          fallback_rise_q  <= follow_rise_i;
        end
        if (follow_rise_i) begin
          fallback_rise_q <= 1'b1;
          fallback_rise_time_q <= follow_rise_time_i;
        end
        if (fallback_decide) begin
          fallback_done_q <= 1'b1;
        end
      end

      fallback_value_valid_q <= fallback_decide;
      fallback_value_q <= fallback_value;

      fallback_step_valid_q <= fallback_value_valid_q && fallback_run_i &&
          ((fallback_value_q > fallback_bin) || (fallback_value_q < -fallback_bin));
      fallback_step_late_q <= fallback_value_q > fallback_bin;
    end
  end

  assign fallback_step_valid_o = fallback_step_valid_q;
  assign fallback_step_late_o  = fallback_step_late_q;

endmodule
