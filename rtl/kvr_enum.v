// Die state, enumeration, leadership and membership.
module kvr_enum #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8,
    parameter [22:0] LISTEN_CYCLES = 23'd36864,
    parameter [22:0] RING_QUIET_CYCLES = 23'd16384,
    parameter [22:0] FOLLOW_QUIET_CYCLES = 23'd65536,
    parameter [22:0] CHARGE_QUIET_CYCLES = 23'd4194304,
    parameter BACKOFF_W = 8,
    parameter BACKOFF_SHIFT = 3,
    parameter CLOSE_W = 11,
    parameter [9:0] GUARD_QUIET_CYCLES = 10'd1023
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
    link_own_fail_i,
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
    seq_charge_abort_o,
    seq_done_i,
    seq_phases_i,
    seq_next_phases_i,
    seq_table_sum_i,
    seq_table_sent_i,
    seq_local_charge_i,
    share_interval_i,
    share_shed_req_i,
    share_shed_count_i,
    vloop_ontime_i,
    lock_locked_i,
    enum_acquire_o,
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
    enum_softstart_o,
    enum_cfg_start_o,
    enum_cfg_members_o,
    enum_cfg_switch_o,
    enum_cfg_active_o,
    enum_cfg_leader_o,
    enum_cfg_ontime_o,
    enum_active_count_o,
    enum_members_o,
    enum_leader_index_o,
    enum_commit_busy_o,
    lock_full_switch_i,
    seq_full_phases_i,
    enum_cfg_cancel_o,
    enum_shed_held_o,
    enum_exchange_o,
    enum_sync_off_o,
    enum_table_send_o,
    enum_joining_o,
    enum_join_add_o,
    enum_join_index_o,
    enum_join_live_o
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
  input wire link_own_fail_i;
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
  output wire seq_charge_abort_o;
  input wire seq_done_i;  // permutation ready
  input wire [KVR_NPHASE_W-1:0] seq_phases_i;  // present phases M, with seq_done_i
  input wire [KVR_NPHASE_W-1:0] seq_next_phases_i;  // N of the pending configuration
  input wire [KVR_TABLE_SUM_W-1:0] seq_table_sum_i;
  input wire seq_table_sent_i;  // last TABLE frame done
  input wire [PHASES_PER_DIE*KVR_CHARGE_W-1:0] seq_local_charge_i;
  input wire [15:0] share_interval_i;  // units of 256 cycles

  // SHEDDING AND LOCK
  input wire share_shed_req_i;
  input wire [KVR_NPHASE_W-1:0] share_shed_count_i;
  input wire [KVR_TIME_W-1:0] vloop_ontime_i;  // sent in ACTIVE by the leader
  input wire lock_locked_i;
  output wire enum_acquire_o;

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

  // COMMIT
  output wire enum_cfg_start_o;
  output wire [MAX_DIES-1:0] enum_cfg_members_o;
  output wire enum_cfg_switch_o;
  output wire [KVR_NPHASE_W-1:0] enum_cfg_active_o;  // A of the pending configuration
  output wire [KVR_DIE_W-1:0] enum_cfg_leader_o;
  output wire [KVR_TIME_W-1:0] enum_cfg_ontime_o;
  output wire [KVR_NPHASE_W-1:0] enum_active_count_o;  // A in force
  output wire [MAX_DIES-1:0] enum_members_o;
  output wire [KVR_DIE_W-1:0] enum_leader_index_o;  // leader in force
  output wire enum_commit_busy_o;

  // FULL SWITCH
  input wire lock_full_switch_i;
  input wire [KVR_NPHASE_W-1:0] seq_full_phases_i;
  output wire enum_cfg_cancel_o;
  output wire enum_shed_held_o;
  output wire enum_exchange_o;
  output wire enum_sync_off_o;  // deaf leader, SYNC released

  // JOIN
  output wire enum_table_send_o;
  output wire enum_joining_o;
  output wire enum_join_add_o;
  output wire [KVR_DIE_W-1:0] enum_join_index_o;
  output wire [KVR_NPHASE_W-1:0] enum_join_live_o;

  localparam P = PHASES_PER_DIE;

  // START-UP
  wire start_tx_req;
  wire [KVR_FTYPE_W-1:0] start_tx_type;
  wire [KVR_FID_W-1:0] start_tx_id;
  wire [KVR_PAYLOAD_W-1:0] start_tx_payload;
  wire [KVR_STATE_W-1:0] start_state;
  wire [KVR_DIE_W-1:0] start_index;
  wire start_index_valid;
  wire start_leader;
  wire [KVR_NDIE_W-1:0] start_dies;
  wire [KVR_NPHASE_W-1:0] start_phases;
  wire [P-1:0] start_live_mask;
  wire start_align;
  wire [20:0] start_entropy;
  wire start_announce;
  wire start_announce_clear;
  wire [KVR_PHASE_W-1:0] start_first_phase;
  wire [KVR_NDIE_W-1:0] join_dies;

  // JOIN
  wire join_tx_req;
  wire [KVR_FTYPE_W-1:0] join_tx_type;
  wire [KVR_FID_W-1:0] join_tx_id;
  wire [KVR_PAYLOAD_W-1:0] join_tx_payload;
  wire join_hold;
  wire join_hold_load;
  wire [KVR_FRAME_NUM_W-1:0] join_hold_frame;
  wire [KVR_EPOCH_W-1:0] join_hold_epoch;
  wire [KVR_DIE_W-1:0] join_hold_leader;
  wire [KVR_DIE_W-1:0] join_grant_index;
  wire [KVR_PHASE_W-1:0] join_grant_first;
  wire [P-1:0] join_grant_live;
  wire join_done;
  wire [MAX_DIES-1:0] join_member;

  // OC FAULT ENTRIES
  // A TABLE frame of another die in RUN is an entry write, because only the
  // leader sends table passes and its own come back marked as its own.
  wire fault_tx_req;
  wire [KVR_FTYPE_W-1:0] fault_tx_type;
  wire [KVR_FID_W-1:0] fault_tx_id;
  wire [KVR_PAYLOAD_W-1:0] fault_tx_payload;
  wire fault_pending;
  wire fault_written;
  wire entry_written = fault_written || (rx_valid_i && !rx_own_i && (rx_type_i == KVR_FT_TABLE));

  kvr_enum_start #(
      .PHASES_PER_DIE     (P),
      .MAX_DIES           (MAX_DIES),
      .LISTEN_CYCLES      (LISTEN_CYCLES),
      .RING_QUIET_CYCLES  (RING_QUIET_CYCLES),
      .FOLLOW_QUIET_CYCLES(FOLLOW_QUIET_CYCLES),
      .CHARGE_QUIET_CYCLES(CHARGE_QUIET_CYCLES),
      .BACKOFF_W          (BACKOFF_W),
      .BACKOFF_SHIFT      (BACKOFF_SHIFT),
      .CLOSE_W            (CLOSE_W),
      .GUARD_QUIET_CYCLES (GUARD_QUIET_CYCLES)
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
      .tx_req_o          (start_tx_req),
      .tx_type_o         (start_tx_type),
      .tx_id_o           (start_tx_id),
      .tx_payload_o      (start_tx_payload),
      .tx_done_i         (tx_done_i && start_tx_req),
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
      .seq_charge_abort_o(seq_charge_abort_o),
      .seq_done_i        (seq_done_i),
      .seq_phases_i      (seq_phases_i),
      .enum_state_o      (start_state),
      .enum_index_o      (start_index),
      .enum_index_valid_o(start_index_valid),
      .enum_leader_o     (start_leader),
      .enum_dies_o       (start_dies),
      .enum_phases_o     (start_phases),
      .enum_first_phase_o(start_first_phase),
      .enum_live_mask_o  (start_live_mask),
      .enum_softstart_o  (enum_softstart_o),
      .entropy_o         (start_entropy),
      .announce_o        (start_announce),
      .announce_clear_o  (start_announce_clear),
      .join_done_i       (join_done),
      .join_index_i      (join_grant_index),
      .join_first_i      (join_grant_first),
      .join_live_i       (join_grant_live),
      .join_dies_i       (join_dies)
  );

  // RUN
  wire run_tx_req;
  wire [KVR_FTYPE_W-1:0] run_tx_type;
  wire [KVR_FID_W-1:0] run_tx_id;
  wire [KVR_PAYLOAD_W-1:0] run_tx_payload;
  wire run_join;
  wire run_leader;
  wire [KVR_NPHASE_W-1:0] run_phases;
  wire run_pending;
  wire run_active;
  wire run_leading;
  wire run_missed;
  wire run_switch;
  wire run_retry;
  wire run_no_go;
  wire [MAX_DIES-1:0] run_cfg_members;
  wire [MAX_DIES-1:0] run_members;
  wire [KVR_EPOCH_W-1:0] run_epoch;
  wire [KVR_FRAME_NUM_W-1:0] run_frame_num;

  // A joiner answers with its grant from the second GRANT until the
  // start-up unit takes the grant in RUN. A die that the run rules sent to
  // JOIN keeps its old mask in the start-up unit, so it is shown as empty.
  wire join_shown = join_hold || join_done;
  wire [KVR_DIE_W-1:0] own_index = join_shown ? join_grant_index : start_index;
  wire [KVR_PHASE_W-1:0] own_first = join_shown ? join_grant_first : start_first_phase;
  wire [P-1:0] own_live = join_shown ? join_grant_live : run_join ? {P{1'b0}} : start_live_mask;

  kvr_enum_run #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) u_run (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_state_i      (start_state),
      .start_index_i      (own_index),
      .start_leader_i     (start_leader),
      .start_dies_i       (start_dies),
      .start_phases_i     (start_phases),
      .start_live_mask_i  (own_live),
      .start_align_i      (start_align),
      .start_tx_busy_i    (start_tx_req),
      .hold_i             (join_hold),
      .hold_load_i        (join_hold_load),
      .hold_frame_i       (join_hold_frame),
      .hold_epoch_i       (join_hold_epoch),
      .hold_leader_i      (join_hold_leader),
      .join_member_i      (join_member),
      .join_tx_busy_i     (join_tx_req || fault_tx_req),
      .rx_valid_i         (rx_valid_i),
      .rx_type_i          (rx_type_i),
      .rx_id_i            (rx_id_i),
      .rx_payload_i       (rx_payload_i),
      .rx_own_i           (rx_own_i),
      .own_fail_i         (link_own_fail_i),
      .link_bus_idle_i    (link_bus_idle_i),
      .link_bus_active_i  (link_bus_active_i),
      .tx_req_o           (run_tx_req),
      .tx_type_o          (run_tx_type),
      .tx_id_o            (run_tx_id),
      .tx_payload_o       (run_tx_payload),
      .tx_done_i          (tx_done_i && !start_tx_req && run_tx_req),
      .share_interval_i   (share_interval_i),
      .dpwm_frame_start_i (dpwm_frame_start_i),
      .seq_next_phases_i  (seq_next_phases_i),
      .seq_table_sum_i    (seq_table_sum_i),
      .vloop_ontime_i     (vloop_ontime_i),
      .share_shed_req_i   (share_shed_req_i),
      .share_shed_count_i (share_shed_count_i),
      .entry_written_i    (entry_written),
      .lock_full_switch_i (lock_full_switch_i),
      .seq_full_phases_i  (seq_full_phases_i),
      .run_join_o         (run_join),
      .run_leader_o       (run_leader),
      .run_phases_o       (run_phases),
      .run_pending_o      (run_pending),
      .run_active_o       (run_active),
      .run_leading_o      (run_leading),
      .run_missed_o       (run_missed),
      .run_switch_o       (run_switch),
      .run_retry_o        (run_retry),
      .run_no_go_o        (run_no_go),
      .enum_active_mask_o (enum_active_mask_o),
      .enum_epoch_o       (run_epoch),
      .enum_frame_num_o   (run_frame_num),
      .enum_run_o         (enum_run_o),
      .enum_cfg_start_o   (enum_cfg_start_o),
      .enum_cfg_members_o (run_cfg_members),
      .enum_cfg_switch_o  (enum_cfg_switch_o),
      .enum_cfg_active_o  (enum_cfg_active_o),
      .enum_cfg_leader_o  (enum_cfg_leader_o),
      .enum_cfg_ontime_o  (enum_cfg_ontime_o),
      .enum_active_count_o(enum_active_count_o),
      .enum_members_o     (run_members),
      .enum_commit_busy_o (enum_commit_busy_o),
      .enum_leader_index_o(enum_leader_index_o),
      .enum_cfg_cancel_o  (enum_cfg_cancel_o),
      .enum_shed_held_o   (enum_shed_held_o),
      .enum_exchange_o    (enum_exchange_o),
      .run_sync_off_o     (enum_sync_off_o)
  );

  // Each register loads only while the others are idle and have nothing
  // pending, so the port holds one frame at a time.
  wire join_tx_free = !start_tx_req && !run_tx_req && !run_pending && !fault_tx_req &&
      !fault_pending;
  wire fault_tx_free = !start_tx_req && !run_tx_req && !run_pending && !join_tx_req;
  wire fault_tx_done = tx_done_i && !start_tx_req && !run_tx_req && !join_tx_req && fault_tx_req;

  kvr_enum_join #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) u_join (
      .clk                 (clk),
      .rst_n               (rst_n),
      .join_state_i        ((start_state == KVR_ST_JOIN) || run_join),
      .old_index_valid_i   (run_join && !join_hold),
      .old_index_i         (start_index),
      .phase_en_i          (phase_en_i),
      .share_absent_i      (share_absent_i),
      .prot_phase_fault_i  (prot_phase_fault_i),
      .entropy_i           (start_entropy),
      .announce_clear_i    (start_announce_clear),
      .announce_i          (start_announce),
      .rx_valid_i          (rx_valid_i),
      .rx_type_i           (rx_type_i),
      .rx_id_i             (rx_id_i),
      .rx_payload_i        (rx_payload_i),
      .rx_own_i            (rx_own_i),
      .tx_req_o            (join_tx_req),
      .tx_type_o           (join_tx_type),
      .tx_id_o             (join_tx_id),
      .tx_payload_o        (join_tx_payload),
      .tx_done_i           (tx_done_i && !start_tx_req && !run_tx_req && join_tx_req),
      .tx_free_i           (join_tx_free),
      .dpwm_frame_start_i  (dpwm_frame_start_i),
      .lock_locked_i       (lock_locked_i),
      .share_interval_i    (share_interval_i),
      .seq_table_sum_i     (seq_table_sum_i),
      .seq_table_sent_i    (seq_table_sent_i),
      .run_active_i        (run_active),
      .run_leading_i       (run_leading),
      .run_members_i       (run_members),
      .run_missed_i        (run_missed),
      .run_index_i         (start_index),
      .run_epoch_i         (run_epoch),
      .run_frame_num_i     (run_frame_num),
      .run_switch_i        (run_switch),
      .run_switch_members_i(run_cfg_members),
      .run_retry_i         (run_retry),
      .run_no_go_i         (run_no_go),
      .hold_o              (join_hold),
      .hold_load_o         (join_hold_load),
      .hold_frame_o        (join_hold_frame),
      .hold_epoch_o        (join_hold_epoch),
      .hold_leader_o       (join_hold_leader),
      .grant_index_o       (join_grant_index),
      .grant_first_o       (join_grant_first),
      .grant_live_o        (join_grant_live),
      .join_done_o         (join_done),
      .join_member_o       (join_member),
      .enum_acquire_o      (enum_acquire_o),
      .enum_joining_o      (enum_joining_o),
      .enum_table_send_o   (enum_table_send_o),
      .enum_join_add_o     (enum_join_add_o),
      .enum_join_index_o   (enum_join_index_o),
      .enum_join_live_o    (enum_join_live_o)
  );

  kvr_enum_fault #(
      .PHASES_PER_DIE(P)
  ) u_fault (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_active_i      (run_active),
      .commit_busy_i     (enum_commit_busy_o),
      .seq_done_i        (seq_done_i),
      .live_mask_i       (start_live_mask),
      .first_phase_i     (start_first_phase),
      .index_i           (start_index),
      .epoch_i           (run_epoch),
      .prot_phase_fault_i(prot_phase_fault_i),
      .seq_local_charge_i(seq_local_charge_i),
      .rx_valid_i        (rx_valid_i),
      .tx_free_i         (fault_tx_free),
      .tx_req_o          (fault_tx_req),
      .tx_type_o         (fault_tx_type),
      .tx_id_o           (fault_tx_id),
      .tx_payload_o      (fault_tx_payload),
      .tx_done_i         (fault_tx_done),
      .fault_pending_o   (fault_pending),
      .fault_written_o   (fault_written)
  );

  // D IN RUN, one above the highest member in force, so a joiner and the
  // members show the same D
  reg [KVR_NDIE_W-1:0] members_top;
  integer die;
  always @* begin
    members_top = {KVR_NDIE_W{1'b0}};
    for (die = 0; die < MAX_DIES; die = die + 1) begin
      if (run_members[die]) begin
        members_top = die[KVR_NDIE_W-1:0] + 1'b1;
      end
    end
  end
  assign join_dies = members_top;

  // OUTPUTS
  // The start-up register keeps the port until its frame is done, and the
  // run register loads only while it is free.
  wire st_run = start_state == KVR_ST_RUN;

  assign tx_req_o = start_tx_req || run_tx_req || join_tx_req || fault_tx_req;
  assign tx_type_o = start_tx_req ? start_tx_type : run_tx_req ? run_tx_type :
      join_tx_req ? join_tx_type : fault_tx_type;
  assign tx_id_o = start_tx_req ? start_tx_id : run_tx_req ? run_tx_id :
      join_tx_req ? join_tx_id : fault_tx_id;
  assign tx_payload_o = start_tx_req ? start_tx_payload : run_tx_req ? run_tx_payload :
      join_tx_req ? join_tx_payload : fault_tx_payload;
  assign enum_state_o = run_join ? KVR_ST_JOIN : start_state;
  assign enum_index_o = join_shown ? join_grant_index : run_join ? {KVR_DIE_W{1'b0}} : start_index;
  assign enum_first_phase_o = own_first;
  assign enum_epoch_o = run_epoch;
  assign enum_frame_num_o = run_frame_num;
  assign enum_cfg_members_o = run_cfg_members;
  assign enum_members_o = run_members;
  assign enum_index_valid_o = start_index_valid && !run_join;
  assign enum_leader_o = st_run ? (run_leader && !run_join) : start_leader;
  assign enum_dies_o = (st_run && !run_join && |run_members) ? members_top : start_dies;
  assign enum_phases_o = run_phases;
  assign enum_live_mask_o = own_live;
  assign enum_frame_align_o = start_align;

endmodule
