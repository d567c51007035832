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
  input wire [7:0] line_delay_i;
  input wire [7:0] capture_window_i;  // half width, counts
  input wire [7:0] max_slew_i;
  input wire [3:0] log2_m_i;
  input wire [3:0] loss_count_i;  // K
  input wire [7:0] zero_bin_i;
  input wire [7:0] fallback_bin_i;
  input wire [7:0] blackout_i;

  // STACK
  input wire enum_leader_i;
  input wire enum_sync_en_i;  // frames are running
  input wire [KVR_NPHASE_W-1:0] enum_phases_i;  // N
  input wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_slot_i;
  input wire [PHASES_PER_DIE-1:0] seq_slot_valid_i;

  // TIMEBASE
  input wire dpwm_frame_start_i;
  input wire [KVR_COUNT_W-1:0] dpwm_frame_count_i;

  // SYNC LINE
  input wire sync_sync_i;
  output wire sync_pull_o;

  // OUTPUTS
  output wire [KVR_TIME_W-1:0] lock_period_o;
  output wire signed [KVR_COUNT_W-1:0] lock_adjust_o;
  output wire lock_adjust_valid_o;
  output wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_offset_o;
  output wire lock_locked_o;
  output wire lock_fallback_o;
  output wire signed [KVR_TIME_W-1:0] lock_trim_o;

endmodule
