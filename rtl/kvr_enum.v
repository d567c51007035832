// Die state, enumeration, leadership and membership.
module kvr_enum #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    enable_i,
    phase_en_i,
    share_absent_i,
    prot_phase_fault_i,
    isense_i,
    isense_valid_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    rx_own_i,
    link_bus_idle_i,
    link_bus_active_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    rin_sync_i,
    ring_toggle_o,
    ring_tx_req_o,
    ring_tx_id_o,
    ring_tx_payload_o,
    ring_tx_done_i,
    ring_rx_valid_i,
    ring_rx_id_i,
    ring_rx_payload_i,
    dpwm_frame_start_i,
    enum_frame_align_o,
    seq_charge_start_o,
    seq_done_i,
    enum_state_o,
    enum_index_o,
    enum_index_valid_o,
    enum_leader_o,
    enum_dies_o,
    enum_phases_o,
    enum_first_phase_o,
    enum_live_mask_o,
    enum_active_mask_o,
    enum_epoch_o,
    enum_frame_num_o,
    enum_run_o,
    enum_softstart_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS AND PHASE PRESENCE
  input wire enable_i;
  input wire [PHASES_PER_DIE-1:0] phase_en_i;
  input wire [PHASES_PER_DIE-1:0] share_absent_i;
  input wire [PHASES_PER_DIE-1:0] prot_phase_fault_i;
  input wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] isense_i;  // entropy
  input wire [PHASES_PER_DIE-1:0] isense_valid_i;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  input wire rx_own_i;
  input wire link_bus_idle_i;
  input wire link_bus_active_i;
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;

  // RING
  input wire rin_sync_i;
  output wire ring_toggle_o;
  output wire ring_tx_req_o;
  output wire [KVR_FID_W-1:0] ring_tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] ring_tx_payload_o;
  input wire ring_tx_done_i;
  input wire ring_rx_valid_i;
  input wire [KVR_FID_W-1:0] ring_rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] ring_rx_payload_i;

  // TIMEBASE AND SEQUENCER
  input wire dpwm_frame_start_i;
  output wire enum_frame_align_o;
  output wire seq_charge_start_o;
  input wire seq_done_i;  // permutation ready

  // DIE STATE
  output wire [KVR_STATE_W-1:0] enum_state_o;
  output wire [KVR_DIE_W-1:0] enum_index_o;
  output wire enum_index_valid_o;
  output wire enum_leader_o;
  output wire [KVR_NDIE_W-1:0] enum_dies_o;  // D
  output wire [KVR_NPHASE_W-1:0] enum_phases_o;  // N
  output wire [KVR_PHASE_W-1:0] enum_first_phase_o;
  output wire [PHASES_PER_DIE-1:0] enum_live_mask_o;
  output wire [PHASES_PER_DIE-1:0] enum_active_mask_o;
  output wire [KVR_EPOCH_W-1:0] enum_epoch_o;
  output wire [KVR_FRAME_NUM_W-1:0] enum_frame_num_o;
  output wire enum_run_o;
  output wire enum_softstart_o;


  localparam P = PHASES_PER_DIE;

  // START-UP
  wire [KVR_STATE_W-1:0] start_state;
  wire [P-1:0] start_live_mask;
  wire start_align;

  kvr_enum_start #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable_i          (enable_i),
      .phase_en_i        (phase_en_i),
      .share_absent_i    (share_absent_i),
      .prot_phase_fault_i(prot_phase_fault_i),
      .isense_i          (isense_i),
      .isense_valid_i    (isense_valid_i),
      .rx_valid_i        (rx_valid_i),
      .rx_type_i         (rx_type_i),
      .rx_id_i           (rx_id_i),
      .rx_payload_i      (rx_payload_i),
      .rx_own_i          (rx_own_i),
      .link_bus_idle_i   (link_bus_idle_i),
      .link_bus_active_i (link_bus_active_i),
      .tx_req_o          (tx_req_o),
      .tx_type_o         (tx_type_o),
      .tx_id_o           (tx_id_o),
      .tx_payload_o      (tx_payload_o),
      .tx_done_i         (tx_done_i),
      .rin_sync_i        (rin_sync_i),
      .ring_toggle_o     (ring_toggle_o),
      .ring_tx_req_o     (ring_tx_req_o),
      .ring_tx_id_o      (ring_tx_id_o),
      .ring_tx_payload_o (ring_tx_payload_o),
      .ring_tx_done_i    (ring_tx_done_i),
      .ring_rx_valid_i   (ring_rx_valid_i),
      .ring_rx_id_i      (ring_rx_id_i),
      .ring_rx_payload_i (ring_rx_payload_i),
      .enum_frame_align_o(start_align),
      .seq_charge_start_o(seq_charge_start_o),
      .seq_done_i        (seq_done_i),
      .enum_state_o      (start_state),
      .enum_index_o      (enum_index_o),
      .enum_index_valid_o(enum_index_valid_o),
      .enum_leader_o     (enum_leader_o),
      .enum_dies_o       (enum_dies_o),
      .enum_phases_o     (enum_phases_o),
      .enum_first_phase_o(enum_first_phase_o),
      .enum_live_mask_o  (start_live_mask),
      .enum_softstart_o  (enum_softstart_o)
  );

  // RUN
  kvr_enum_run #(
      .PHASES_PER_DIE(P)
  ) u_run (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_state_i     (start_state),
      .start_live_mask_i (start_live_mask),
      .start_align_i     (start_align),
      .dpwm_frame_start_i(dpwm_frame_start_i),
      .enum_active_mask_o(enum_active_mask_o),
      .enum_epoch_o      (enum_epoch_o),
      .enum_frame_num_o  (enum_frame_num_o),
      .enum_run_o        (enum_run_o)
  );

  // OUTPUTS
  assign enum_state_o = start_state;
  assign enum_live_mask_o = start_live_mask;
  assign enum_frame_align_o = start_align;

endmodule
