// Overcurrent, overvoltage and undervoltage protection.
module kvr_prot #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    oc_limit_i,
    oc_count_i,
    ov_limit_i,
    uv_limit_i,
    uv_count_i,
    fault_clear_i,
    isense_i,
    isense_valid_i,
    verr_i,
    verr_valid_i,
    vloop_regulating_i,
    enum_run_i,
    enum_index_i,
    enum_epoch_i,
    dpwm_frame_start_i,
    dpwm_high_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    prot_cut_o,
    prot_phase_fault_o,
    prot_force_low_o,
    prot_uv_o,
    prot_fault_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [KVR_ISENSE_W-1:0] oc_limit_i;
  input wire [3:0] oc_count_i;
  input wire signed [KVR_VERR_W-1:0] ov_limit_i;  // negative error
  input wire signed [KVR_VERR_W-1:0] uv_limit_i;  // positive error
  input wire [7:0] uv_count_i;
  input wire [6:0] fault_clear_i;  // write-one-to-clear pulses

  // SAMPLES
  input wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] isense_i;
  input wire [PHASES_PER_DIE-1:0] isense_valid_i;
  input wire signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // DIE STATE
  input wire vloop_regulating_i;
  input wire enum_run_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;
  input wire dpwm_frame_start_i;
  input wire [PHASES_PER_DIE-1:0] dpwm_high_i;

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
  output wire [PHASES_PER_DIE-1:0] prot_cut_o;  // end the on-time now
  output wire [PHASES_PER_DIE-1:0] prot_phase_fault_o;  // latched OC
  output wire prot_force_low_o;  // OV, local or remote
  output wire prot_uv_o;  // latched, tri-state the die
  output wire [6:0] prot_fault_o;  // FAULT register bits

endmodule
