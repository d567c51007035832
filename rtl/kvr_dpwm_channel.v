// One PWM phase channel.
module kvr_dpwm_channel #(
    parameter DITHER_BITS = 4
) (
    clk,
    rst_n,
    dpwm_frame_start_i,
    dpwm_frame_count_i,
    lock_offset_i,
    dpwm_ontime_s5_i,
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
    dpwm_high_o
);
  `include "kvr_widths.vh"
  `include "kvr_states.vh"

  localparam [KVR_COUNT_W-1:0] DPWM_RUN_MAX = {KVR_COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // TIMEBASE
  input wire dpwm_frame_start_i;
  input wire [KVR_COUNT_W-1:0] dpwm_frame_count_i;

  // TIMES
  // Fraction bits below the dither bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_TIME_W-1:0] lock_offset_i;  // turn-on in the frame, 10.8
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [KVR_TIME_W-1:0] dpwm_ontime_s5_i;  // trimmed and clamped, 10.8
  input wire [KVR_TIME_W-1:0] charge_ontime_i;
  input wire [KVR_MIN_TIME_W-1:0] min_on_i;
  input wire [KVR_MIN_TIME_W-1:0] min_off_i;

  // REQUESTS
  input wire ch_enable_i;
  input wire ch_charge_i;
  input wire ch_force_on_i;
  input wire ch_force_low_i;
  input wire ch_force_tri_i;
  input wire ch_cut_i;

  // PIN
  output wire [1:0] pwm_o;
  output wire dpwm_high_o;

  reg [1:0] dpwm_pin_q;
  reg [KVR_COUNT_W-1:0] dpwm_run_q;  // cycles the pin has been high, or not high
  reg dpwm_match_late_q;
  reg dpwm_requested_q;  // turn-on already requested in this frame
  reg dpwm_pending_q;  // turn-on waiting for the minimum off time
  reg dpwm_cut_q;
  reg dpwm_force_cut_q;  // force-on held off by a cut until a frame start
  wire dpwm_offset_carry;
  wire dpwm_ontime_carry;

  // MODE
  wire dpwm_forced = ch_force_tri_i || ch_force_low_i || ch_force_on_i;
  wire dpwm_charging = !dpwm_forced && ch_charge_i;
  wire dpwm_switching = !dpwm_forced && (ch_charge_i || ch_enable_i);
  wire dpwm_high = (dpwm_pin_q == KVR_PWM_HIGH);

  // CUT IN FORCE-ON
  // Only a frame start that finds the pin low releases the hold, so a cut that
  // is still waiting out the minimum on time at a frame start ends that pulse.
  wire dpwm_forcing_on = !ch_force_tri_i && !ch_force_low_i && ch_force_on_i;
  wire dpwm_force_release = dpwm_frame_start_i && !dpwm_high;
  wire dpwm_force_cut = (ch_cut_i && dpwm_high) || (dpwm_force_cut_q && !dpwm_force_release);

  // TURN-ON REQUEST
  wire dpwm_offset_match = (dpwm_frame_count_i == lock_offset_i[KVR_TIME_W-1:KVR_FRAC_W]);
  wire dpwm_slot_hit = dpwm_offset_carry ? dpwm_match_late_q : dpwm_offset_match;
  wire dpwm_slot_open = dpwm_frame_start_i || !dpwm_requested_q;
  wire dpwm_slot_request = dpwm_switching && !dpwm_charging && dpwm_slot_hit && dpwm_slot_open;
  wire dpwm_request = dpwm_charging ? dpwm_frame_start_i : dpwm_slot_request;

  // ON-TIME COMPARE
  // The fraction bits below the dither bits are dropped here too.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KVR_TIME_W-1:0] dpwm_ontime = dpwm_charging ? charge_ontime_i : dpwm_ontime_s5_i;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KVR_COUNT_W-1:0] dpwm_ontime_count = dpwm_ontime[KVR_TIME_W-1:KVR_FRAC_W];
  wire dpwm_ontime_reached = (dpwm_run_q >= dpwm_ontime_count);
  wire dpwm_ontime_passed = (dpwm_run_q > dpwm_ontime_count);
  wire dpwm_ontime_done = dpwm_ontime_carry ? dpwm_ontime_passed : dpwm_ontime_reached;
  wire dpwm_min_on_met = (dpwm_run_q >= {{(KVR_COUNT_W - KVR_MIN_TIME_W) {1'b0}}, min_on_i});
  wire dpwm_min_off_met = (dpwm_run_q >= {{(KVR_COUNT_W - KVR_MIN_TIME_W) {1'b0}}, min_off_i});

  // REQUESTED PIN
  reg [1:0] dpwm_pin_want;
  always @* begin
    if (ch_force_tri_i) begin
      dpwm_pin_want = KVR_PWM_TRI;
    end else if (ch_force_low_i) begin
      dpwm_pin_want = KVR_PWM_LOW;
    end else if (ch_force_on_i) begin
      dpwm_pin_want = dpwm_force_cut ? KVR_PWM_LOW : KVR_PWM_HIGH;
    end else if (dpwm_switching && dpwm_high) begin
      dpwm_pin_want = (dpwm_ontime_done || ch_cut_i || dpwm_cut_q) ? KVR_PWM_LOW : KVR_PWM_HIGH;
    end else if (dpwm_switching) begin
      dpwm_pin_want = (dpwm_request || dpwm_pending_q) ? KVR_PWM_HIGH : KVR_PWM_LOW;
    end else begin
      dpwm_pin_want = KVR_PWM_TRI;
    end
  end

  // MINIMUM ON AND OFF
  reg [1:0] dpwm_pin_next;
  always @* begin
    dpwm_pin_next = dpwm_pin_want;
    if (dpwm_high && (dpwm_pin_want != KVR_PWM_HIGH) && !dpwm_min_on_met) begin
      dpwm_pin_next = KVR_PWM_HIGH;
    end
    if (!dpwm_high && (dpwm_pin_want == KVR_PWM_HIGH) && !dpwm_min_off_met) begin
      dpwm_pin_next = dpwm_pin_q;
    end
  end

  wire dpwm_high_next = (dpwm_pin_next == KVR_PWM_HIGH);
  // Only the dither reads the turn-on strobe.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dpwm_turn_on = dpwm_switching && !dpwm_high && dpwm_high_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // PIN AND CONTROL STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpwm_pin_q <= KVR_PWM_TRI;
      dpwm_run_q <= {KVR_COUNT_W{1'b0}};
      dpwm_match_late_q <= 1'b0;
      dpwm_requested_q <= 1'b0;
      dpwm_pending_q <= 1'b0;
      dpwm_cut_q <= 1'b0;
      dpwm_force_cut_q <= 1'b0;
    end else begin
      dpwm_pin_q <= dpwm_pin_next;

      if (dpwm_high != dpwm_high_next) begin
        dpwm_run_q <= {{(KVR_COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (dpwm_run_q != DPWM_RUN_MAX) begin
        dpwm_run_q <= dpwm_run_q + 1'b1;
      end

      dpwm_match_late_q <= dpwm_offset_match;
      if (dpwm_frame_start_i || dpwm_slot_request) begin
        dpwm_requested_q <= dpwm_slot_request;
      end

      dpwm_pending_q <= dpwm_switching && !dpwm_high && !dpwm_high_next &&
          (dpwm_request || dpwm_pending_q);
      dpwm_cut_q <= dpwm_switching && dpwm_high && dpwm_high_next && (ch_cut_i || dpwm_cut_q);
      dpwm_force_cut_q <= dpwm_forcing_on && dpwm_force_cut;
    end
  end

  // DITHER
  generate
    if (DITHER_BITS > 0) begin : g_dither
      localparam DPWM_DROP_W = KVR_FRAC_W - DITHER_BITS;
      reg [DITHER_BITS-1:0] dpwm_offset_acc_q;
      reg dpwm_offset_carry_q;
      reg [DITHER_BITS-1:0] dpwm_ontime_acc_q;
      reg dpwm_ontime_carry_q;
      wire [DITHER_BITS:0] dpwm_offset_sum = {1'b0, dpwm_offset_acc_q} +
          {1'b0, lock_offset_i[KVR_FRAC_W-1:DPWM_DROP_W]};
      wire [DITHER_BITS:0] dpwm_ontime_sum = {1'b0, dpwm_ontime_acc_q} +
          {1'b0, dpwm_ontime[KVR_FRAC_W-1:DPWM_DROP_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dpwm_offset_acc_q   <= {DITHER_BITS{1'b0}};
          dpwm_offset_carry_q <= 1'b0;
          dpwm_ontime_acc_q   <= {DITHER_BITS{1'b0}};
          dpwm_ontime_carry_q <= 1'b0;
        end else begin
          if (dpwm_slot_request) begin
            {dpwm_offset_carry_q, dpwm_offset_acc_q} <= dpwm_offset_sum;
          end
          if (dpwm_turn_on) begin
            {dpwm_ontime_carry_q, dpwm_ontime_acc_q} <= dpwm_ontime_sum;
          end
        end
      end

      assign dpwm_offset_carry = dpwm_offset_carry_q;
      assign dpwm_ontime_carry = dpwm_ontime_carry_q;
    end else begin : g_no_dither
      assign dpwm_offset_carry = 1'b0;
      assign dpwm_ontime_carry = 1'b0;
    end
  endgenerate

  // OUTPUTS
  assign pwm_o = dpwm_pin_q;
  assign dpwm_high_o = dpwm_high;

endmodule
