// Charge-time estimation and the slot permutation.
module kvr_seq #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    charge_ontime_i,
    charge_threshold_i,
    settle_cycles_i,
    charge_timeout_i,
    verr_i,
    verr_valid_i,
    enum_charge_start_i,
    enum_leader_i,
    enum_index_i,
    enum_phases_i,
    enum_first_phase_i,
    enum_live_mask_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    enum_epoch_i,
    seq_charge_o,
    seq_discharge_o,
    seq_done_o,
    seq_slot_o,
    seq_slot_valid_o,
    seq_local_charge_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  localparam MAX_PHASES = PHASES_PER_DIE * MAX_DIES;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [KVR_COUNT_W-1:0] charge_ontime_i;
  input wire signed [KVR_VERR_W-1:0] charge_threshold_i;
  input wire [15:0] settle_cycles_i;
  input wire [15:0] charge_timeout_i;  // units of 16 cycles

  // ERROR SAMPLES
  input wire signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // STACK
  input wire enum_charge_start_i;
  input wire enum_leader_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_NPHASE_W-1:0] enum_phases_i;  // N
  input wire [KVR_PHASE_W-1:0] enum_first_phase_i;
  input wire [PHASES_PER_DIE-1:0] enum_live_mask_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;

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

  // CHANNEL REQUESTS
  output wire [PHASES_PER_DIE-1:0] seq_charge_o;
  output wire [PHASES_PER_DIE-1:0] seq_discharge_o;

  // RESULTS
  output wire seq_done_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_slot_o;
  output wire [PHASES_PER_DIE-1:0] seq_slot_valid_o;
  output wire [PHASES_PER_DIE*KVR_CHARGE_W-1:0] seq_local_charge_o;

endmodule
