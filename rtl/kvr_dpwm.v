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
  input wire signed [KVR_COUNT_W-1:0] lock_adjust_i;  // counts added to the frame in progress
  input wire lock_adjust_valid_i;
  input wire enum_frame_align_i;  // restart the frame now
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

endmodule
