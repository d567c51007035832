// Slots and phase counts of the sequencer, in force, pending and full.
module kvr_seq_result #(
    parameter PHASES_PER_DIE = 4,
    parameter SUM_W = 8
) (
    clk,
    rst_n,
    result_start_i,
    result_join_i,
    result_cfg_take_i,
    result_renew_i,
    result_next_i,
    result_count_end_i,
    result_sum_i,
    result_publish_i,
    result_publish_end_i,
    result_publish_phase_i,
    result_perm_i,
    result_live_i,
    result_global_i,
    result_phases_i,
    result_present_i,
    result_walk_wr_i,
    result_walk_match_i,
    result_walk_time_i,
    result_rx_table_i,
    result_rx_phase_i,
    result_rx_time_i,
    result_shed_end_i,
    result_shed_none_i,
    dpwm_frame_start_i,
    enum_cfg_switch_i,
    enum_cfg_cancel_i,
    lock_full_switch_i,
    result_move_o,
    result_cfg_pending_o,
    result_done_o,
    result_slot_o,
    result_slot_valid_o,
    result_local_charge_o,
    result_phases_o,
    result_table_sum_o,
    result_next_phases_o,
    result_next_slot_o,
    result_next_slot_valid_o,
    result_next_ready_o,
    result_full_phases_o,
    result_full_slot_o,
    result_full_slot_valid_o,
    result_full_held_o
);
  `include "kvr_widths.vh"

  localparam LOCAL_W = (PHASES_PER_DIE > 2) ? 2 : 1;
  localparam [SUM_W-1:0] SUM_INIT = 8'hff;

  input wire clk;
  input wire rst_n;

  // SEQUENCER
  input wire result_start_i;  // charge walk starts
  input wire result_join_i;
  input wire result_cfg_take_i;
  input wire result_renew_i;  // pending computation restarts
  input wire result_next_i;  // computation is for a pending configuration
  input wire result_count_end_i;
  input wire [SUM_W-1:0] result_sum_i;
  input wire result_publish_i;
  input wire result_publish_end_i;
  input wire [LOCAL_W-1:0] result_publish_phase_i;
  input wire [KVR_PHASE_W:0] result_perm_i;  // valid bit and slot
  input wire [PHASES_PER_DIE-1:0] result_live_i;
  input wire [PHASES_PER_DIE*KVR_NPHASE_W-1:0] result_global_i;
  input wire [KVR_NPHASE_W-1:0] result_phases_i;  // N, entries in the table
  input wire [KVR_NPHASE_W-1:0] result_present_i;

  // CHARGE TIMES
  input wire result_walk_wr_i;
  input wire [PHASES_PER_DIE-1:0] result_walk_match_i;
  input wire [KVR_CHARGE_W-1:0] result_walk_time_i;
  input wire result_rx_table_i;
  input wire [KVR_PHASE_W-1:0] result_rx_phase_i;
  input wire [KVR_CHARGE_W-1:0] result_rx_time_i;

  // SHED
  input wire result_shed_end_i;
  input wire result_shed_none_i;

  // SWITCH
  input wire dpwm_frame_start_i;
  input wire enum_cfg_switch_i;
  input wire enum_cfg_cancel_i;
  input wire lock_full_switch_i;  // frame start of a full switch
  output wire result_move_o;
  output wire result_cfg_pending_o;

  // IN FORCE
  output wire result_done_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] result_slot_o;
  output wire [PHASES_PER_DIE-1:0] result_slot_valid_o;
  output wire [PHASES_PER_DIE*KVR_CHARGE_W-1:0] result_local_charge_o;
  output wire [KVR_NPHASE_W-1:0] result_phases_o;  // M in force
  output wire [SUM_W-1:0] result_table_sum_o;

  // PENDING
  output wire [KVR_NPHASE_W-1:0] result_next_phases_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] result_next_slot_o;
  output wire [PHASES_PER_DIE-1:0] result_next_slot_valid_o;
  output wire result_next_ready_o;

  // FULL SET
  output wire [KVR_NPHASE_W-1:0] result_full_phases_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] result_full_slot_o;
  output wire [PHASES_PER_DIE-1:0] result_full_slot_valid_o;
  output wire result_full_held_o;

  reg [PHASES_PER_DIE*KVR_CHARGE_W-1:0] result_local_charge_q;
  reg [PHASES_PER_DIE*KVR_PHASE_W-1:0] result_slot_q;
  reg [PHASES_PER_DIE-1:0] result_slot_valid_q;
  reg result_done_q;
  reg [KVR_NPHASE_W-1:0] result_phases_q;
  reg [SUM_W-1:0] result_table_sum_q;
  reg [KVR_NPHASE_W-1:0] result_next_phases_q;
  reg [PHASES_PER_DIE*KVR_PHASE_W-1:0] result_next_slot_q;
  reg [PHASES_PER_DIE-1:0] result_next_slot_valid_q;
  reg result_next_ready_q;
  reg result_cfg_pending_q;
  reg result_late_q;  // switch came before the pending configuration was ready
  reg result_full_q;  // the configuration in force sheds no phase
  reg result_next_full_q;  // the pending configuration sheds no phase
  reg result_full_held_q;
  reg [KVR_NPHASE_W-1:0] result_full_phases_q;
  reg [PHASES_PER_DIE*KVR_PHASE_W-1:0] result_full_slot_q;
  reg [PHASES_PER_DIE-1:0] result_full_slot_valid_q;

  // SWITCH
  wire result_move = dpwm_frame_start_i && result_next_ready_q &&
      (enum_cfg_switch_i || result_late_q) && !enum_cfg_cancel_i;
  wire result_full_move = lock_full_switch_i && !result_move;
  wire result_switch_early = dpwm_frame_start_i && enum_cfg_switch_i && result_cfg_pending_q &&
      !result_next_ready_q;

  // LOCAL CHARGE TIMES AND SLOTS
  integer ph;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_local_charge_q <= {(PHASES_PER_DIE * KVR_CHARGE_W) {1'b0}};
      result_slot_q <= {(PHASES_PER_DIE * KVR_PHASE_W) {1'b0}};
      result_slot_valid_q <= {PHASES_PER_DIE{1'b0}};
      result_next_slot_q <= {(PHASES_PER_DIE * KVR_PHASE_W) {1'b0}};
      result_next_slot_valid_q <= {PHASES_PER_DIE{1'b0}};
    end else begin
      if (result_start_i) begin
        result_local_charge_q <= {(PHASES_PER_DIE * KVR_CHARGE_W) {1'b0}};
        result_slot_valid_q   <= {PHASES_PER_DIE{1'b0}};
      end

      for (ph = 0; ph < PHASES_PER_DIE; ph = ph + 1) begin
        if (result_walk_wr_i && result_walk_match_i[ph]) begin
          result_local_charge_q[ph*KVR_CHARGE_W+:KVR_CHARGE_W] <= result_walk_time_i;
        end
        if (result_rx_table_i && result_live_i[ph] &&
            (result_global_i[ph*KVR_NPHASE_W+:KVR_NPHASE_W] == {1'b0, result_rx_phase_i})) begin
          result_local_charge_q[ph*KVR_CHARGE_W+:KVR_CHARGE_W] <= result_rx_time_i;
        end
        if (result_publish_i && (result_publish_phase_i == ph[LOCAL_W-1:0])) begin
          if (result_next_i) begin
            result_next_slot_q[ph*KVR_PHASE_W+:KVR_PHASE_W] <= result_perm_i[KVR_PHASE_W-1:0];
            result_next_slot_valid_q[ph] <= result_perm_i[KVR_PHASE_W] && result_live_i[ph] &&
                (result_global_i[ph*KVR_NPHASE_W+:KVR_NPHASE_W] < result_phases_i);
          end else begin
            result_slot_q[ph*KVR_PHASE_W+:KVR_PHASE_W] <= result_perm_i[KVR_PHASE_W-1:0];
            result_slot_valid_q[ph] <= result_perm_i[KVR_PHASE_W] && result_live_i[ph] &&
                (result_global_i[ph*KVR_NPHASE_W+:KVR_NPHASE_W] < result_phases_i);
          end
        end
      end

      // A switch before the pending slots are ready leaves the local phases
      // without a slot, so no two phases can meet in one slot.
      if (result_move) begin
        result_slot_q <= result_next_slot_q;
        result_slot_valid_q <= result_next_slot_valid_q;
      end else if (result_switch_early) begin
        result_slot_valid_q <= {PHASES_PER_DIE{1'b0}};
      end else if (result_full_move) begin
        result_slot_q <= result_full_slot_q;
        result_slot_valid_q <= result_full_slot_valid_q;
      end
    end
  end

  // FULL SET
  // The slots of a configuration that sheds nothing are kept as the full
  // set. Every member change commits such a configuration, so the copy
  // always belongs to the members in force.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_full_q <= 1'b0;
      result_next_full_q <= 1'b0;
      result_full_held_q <= 1'b0;
      result_full_phases_q <= {KVR_NPHASE_W{1'b0}};
      result_full_slot_q <= {(PHASES_PER_DIE * KVR_PHASE_W) {1'b0}};
      result_full_slot_valid_q <= {PHASES_PER_DIE{1'b0}};
    end else begin
      if (result_start_i || result_join_i) begin
        result_full_q <= 1'b0;
      end else if (result_publish_end_i && !result_next_i) begin
        result_full_q <= 1'b1;
      end else if (result_move) begin
        result_full_q <= result_next_full_q;
      end else if (result_full_move) begin
        result_full_q <= 1'b1;
      end

      if (result_shed_end_i) begin
        result_next_full_q <= result_shed_none_i;
      end

      if (result_start_i || result_join_i) begin
        result_full_held_q <= 1'b0;
      end else if (result_full_q) begin
        result_full_held_q <= 1'b1;
        result_full_phases_q <= result_phases_q;
        result_full_slot_q <= result_slot_q;
        result_full_slot_valid_q <= result_slot_valid_q;
      end
    end
  end

  // RESULT STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_done_q <= 1'b0;
      result_phases_q <= {KVR_NPHASE_W{1'b0}};
      result_next_phases_q <= {KVR_NPHASE_W{1'b0}};
      result_next_ready_q <= 1'b0;
      result_cfg_pending_q <= 1'b0;
      result_late_q <= 1'b0;
      result_table_sum_q <= SUM_INIT;
    end else if (result_start_i) begin
      result_done_q <= 1'b0;
      result_next_ready_q <= 1'b0;
      result_cfg_pending_q <= 1'b0;
      result_late_q <= 1'b0;
    end else if (result_join_i || result_cfg_take_i) begin
      result_next_ready_q <= 1'b0;
      result_cfg_pending_q <= result_cfg_take_i;
      result_late_q <= 1'b0;
    end else begin
      if (result_renew_i) begin
        result_next_ready_q <= 1'b0;
      end
      if (result_count_end_i) begin
        result_table_sum_q <= result_sum_i;
      end
      if (result_publish_end_i) begin
        if (result_next_i) begin
          result_next_phases_q <= result_present_i;
          result_next_ready_q  <= 1'b1;
        end else begin
          result_phases_q <= result_present_i;
          result_done_q   <= 1'b1;
        end
      end
      if (result_move) begin
        result_done_q <= 1'b1;
        result_phases_q <= result_next_phases_q;
        result_next_ready_q <= 1'b0;
        result_cfg_pending_q <= 1'b0;
        result_late_q <= 1'b0;
      end else if (result_switch_early) begin
        result_late_q <= 1'b1;
      end else if (result_full_move) begin
        result_phases_q <= result_full_phases_q;
      end
      if (enum_cfg_cancel_i) begin
        result_next_ready_q <= 1'b0;
        result_cfg_pending_q <= 1'b0;
        result_late_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign result_move_o = result_move;
  assign result_cfg_pending_o = result_cfg_pending_q;
  assign result_done_o = result_done_q;
  assign result_slot_o = result_slot_q;
  assign result_slot_valid_o = result_slot_valid_q;
  assign result_local_charge_o = result_local_charge_q;
  assign result_phases_o = result_phases_q;
  assign result_table_sum_o = result_table_sum_q;
  assign result_next_phases_o = result_next_phases_q;
  assign result_next_slot_o = result_next_slot_q;
  assign result_next_slot_valid_o = result_next_slot_valid_q;
  assign result_next_ready_o = result_next_ready_q;
  assign result_full_phases_o = result_full_phases_q;
  assign result_full_slot_o = result_full_slot_q;
  assign result_full_slot_valid_o = result_full_slot_valid_q;
  assign result_full_held_o = result_full_held_q;

endmodule
