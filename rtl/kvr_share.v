// Current averaging, the die share error and per-phase trims.
module kvr_share #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    share_gain_i,
    trim_gain_i,
    trim_limit_i,
    share_interval_i,
    isense_i,
    isense_valid_i,
    dpwm_frame_start_i,
    enum_run_i,
    enum_index_i,
    enum_epoch_i,
    enum_active_mask_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    share_absent_o,
    share_phase_avg_o,
    share_err_o,
    share_trim_o,
    share_heartbeat_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [7:0] share_gain_i;
  input wire [7:0] trim_gain_i;
  input wire [KVR_TRIM_W-1:0] trim_limit_i;
  input wire [15:0] share_interval_i;  // units of 256 cycles

  // CURRENT SAMPLES
  input wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] isense_i;
  input wire [PHASES_PER_DIE-1:0] isense_valid_i;

  // STACK
  input wire dpwm_frame_start_i;
  input wire enum_run_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;
  input wire [PHASES_PER_DIE-1:0] enum_active_mask_i;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;

  // OUTPUTS
  output wire [PHASES_PER_DIE-1:0] share_absent_o;  // stage reports code 1023
  output wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] share_phase_avg_o;
  output wire signed [KVR_SHARE_ERR_W-1:0] share_err_o;
  output wire [PHASES_PER_DIE*KVR_TRIM_W-1:0] share_trim_o;
  output wire share_heartbeat_o;

endmodule
