module kvr_dpwm_checker #(
    parameter CHANNELS = 1,
    parameter PIN_CHECKS = 1,
    parameter FRAME_CHECKS = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [2*CHANNELS-1:0] pwm,
    input logic [7:0] min_on,
    input logic [7:0] min_off,
    input logic [CHANNELS-1:0] force_on,
    input logic [CHANNELS-1:0] force_low,
    input logic [CHANNELS-1:0] force_tri,
    input logic [CHANNELS-1:0] cut,
    input logic frame_start,
    input logic [9:0] frame_count,
    input logic [17:0] period,
    input logic adjust_valid,
    input logic align
);

  // PINS
  if (PIN_CHECKS) begin : g_pins
    for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
      logic high;
      logic last_high_q;
      logic [10:0] run_q;  // cycles in the current high or not-high state
      logic [11:0] run_now;  // the same, this cycle included
      logic forcing_on;

      assign high = (pwm[2*ch+:2] == 2'b10);
      assign run_now = (high == last_high_q) ? {1'b0, run_q} + 12'd1 : 12'd1;
      assign forcing_on = force_on[ch] && !force_low[ch] && !force_tri[ch];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_high_q <= 1'b0;
          run_q <= '0;
        end else begin
          last_high_q <= high;
          if (high != last_high_q) run_q <= 11'd1;
          else if (run_q != 11'h7ff) run_q <= run_q + 11'd1;
        end
      end

      pins_legal :
      assert property (@(posedge clk) disable iff (!rst_n) pwm[2*ch+:2] != 2'b11)
      else $error("dpwm channel %0d drives 11", ch);

      min_on_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          (last_high_q && !high) |-> (run_q >= $past(
          min_on
      )))
      else $error("dpwm channel %0d high for %0d cycles, min on %0d", ch, run_q, $past(min_on));

      min_off_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!last_high_q && high) |-> (run_q >= $past(
          min_off
      )))
      else $error("dpwm channel %0d off for %0d cycles, min off %0d", ch, run_q, $past(min_off));

      force_on_cut :
      assert property (@(posedge clk) disable iff (!rst_n)
          (forcing_on && cut[ch] && high && run_now >= {4'd0, min_on}) |=> !high)
      else $error("dpwm channel %0d high after a cut in force on", ch);

      cover property (@(posedge clk) disable iff (!rst_n) forcing_on && cut[ch] && high ##1 !high);
    end
  end

  // FRAMES
  if (FRAME_CHECKS) begin : g_frames
    logic [10:0] length_q;
    logic [9:0] period_int_q;
    logic seen_q;
    logic moved_q;  // adjust or align in the frame in progress
    logic moved_before_q;  // adjust or align in the frame before
    logic [9:0] count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        length_q <= '0;
        period_int_q <= '0;
        seen_q <= 1'b0;
        moved_q <= 1'b0;
        moved_before_q <= 1'b0;
      end else if (frame_start) begin
        length_q <= 11'd1;
        period_int_q <= period[17:8];
        seen_q <= 1'b1;
        moved_before_q <= moved_q;
        moved_q <= adjust_valid || align;
      end else begin
        // a load keeps the frame end, so the count restarts there
        if (align) length_q <= 11'd1;
        else if (length_q != 11'h7ff && frame_count != count_q) length_q <= length_q + 11'd1;
        moved_q <= moved_q || adjust_valid || align;
      end
    end

    // a held count adds no count to the frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) count_q <= '0;
      else count_q <= frame_count;
    end

    start_at_zero :
    assert property (@(posedge clk) disable iff (!rst_n) frame_start == (frame_count == 10'd0))
    else $error("dpwm frame start %0d at count %0d", frame_start, frame_count);

    length_limit :
    assert property (@(posedge clk) disable iff (!rst_n) length_q <= 11'd1024)
    else $error("dpwm frame longer than 1024 counts");

    length_from_period :
    assert property (@(posedge clk) disable iff (!rst_n)
        (frame_start && seen_q && !moved_q && !moved_before_q) |->
        ((length_q == {1'b0, period_int_q}) || (length_q == {1'b0, period_int_q} + 11'd1)))
    else $error("dpwm frame of %0d counts for period %0d", length_q, period_int_q);
  end

endmodule

bind kvr_dpwm_channel kvr_dpwm_checker #(
    .CHANNELS(1),
    .PIN_CHECKS(1),
    .FRAME_CHECKS(0)
) u_dpwm_channel_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pwm         (pwm_o),
    .min_on      (min_on_i),
    .min_off     (min_off_i),
    .force_on    (ch_force_on_i),
    .force_low   (ch_force_low_i),
    .force_tri   (ch_force_tri_i),
    .cut         (ch_cut_i),
    .frame_start (dpwm_frame_start_i),
    .frame_count (dpwm_frame_count_i),
    .period      (18'd0),
    .adjust_valid(1'b0),
    .align       (1'b0)
);

bind kvr_dpwm kvr_dpwm_checker #(
    .CHANNELS(PHASES_PER_DIE),
    .PIN_CHECKS(0),
    .FRAME_CHECKS(1)
) u_dpwm_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pwm         (pwm_o),
    .min_on      (min_on_i),
    .min_off     (min_off_i),
    .force_on    (ch_force_on_i),
    .force_low   (ch_force_low_i),
    .force_tri   (ch_force_tri_i),
    .cut         (ch_cut_i),
    .frame_start (dpwm_frame_start_o),
    .frame_count (dpwm_frame_count_o),
    .period      (lock_period_i),
    .adjust_valid(lock_adjust_valid_i),
    .align       (enum_frame_align_i || lock_load_i)
);
