module kvr_seq_checker #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8,
    parameter FTYPE_W = 4,
    parameter FID_W = 8,
    parameter PAYLOAD_W = 24,
    parameter PHASE_W = 5,
    parameter NPHASE_W = 6,
    parameter STATE_W = 3,
    parameter PUBLISH_STATE = 3,
    parameter ADDR_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic tx_req_o,
    input logic [FTYPE_W-1:0] tx_type_o,
    input logic [FID_W-1:0] tx_id_o,
    input logic [PAYLOAD_W-1:0] tx_payload_o,
    input logic tx_done_i,
    input logic [PHASES_PER_DIE-1:0] seq_charge_o,
    input logic [PHASES_PER_DIE-1:0] seq_discharge_o,
    input logic seq_done_o,
    input logic [PHASES_PER_DIE*PHASE_W-1:0] seq_slot_o,
    input logic [PHASES_PER_DIE-1:0] seq_slot_valid_o,
    input logic [NPHASE_W-1:0] seq_phases_o,
    input logic enum_charge_start_i,
    input logic dpwm_frame_start_i,
    input logic enum_cfg_start_i,
    input logic enum_cfg_switch_i,
    input logic enum_joining_i,
    input logic [NPHASE_W-1:0] seq_next_phases_o,
    input logic [PHASES_PER_DIE*PHASE_W-1:0] seq_next_slot_o,
    input logic [PHASES_PER_DIE-1:0] seq_next_slot_valid_o,
    input logic seq_next_ready_o,
    // permutation table writes and the count they must cover
    input logic [STATE_W-1:0] seq_state_q,
    input logic [NPHASE_W-1:0] seq_phases_q,
    input logic [NPHASE_W-1:0] seq_present_q,
    input logic seq_perm_wr_en,
    input logic [ADDR_W-1:0] seq_perm_wr_addr,
    input logic [PHASE_W:0] seq_perm_wr_data,
    // table transfer and active count
    input logic seq_table_sent_o,
    input logic [NPHASE_W-1:0] seq_active_q,
    input logic seq_recompute,
    input logic seq_computing,
    input logic seq_cfg_defer,
    input logic seq_preempt,
    input logic seq_move,
    // full set of the members in force
    input logic lock_full_switch_i,
    input logic enum_cfg_cancel_i,
    input logic [NPHASE_W-1:0] seq_full_phases_o,
    input logic [PHASES_PER_DIE*PHASE_W-1:0] seq_full_slot_o,
    input logic [PHASES_PER_DIE-1:0] seq_full_slot_valid_o,
    input logic seq_full_held_o
);

  localparam MAX_PHASES = PHASES_PER_DIE * MAX_DIES;

  // TRANSMIT HANDSHAKE
  property p_tx_held;
    @(posedge clk) disable iff (!rst_n) tx_req_o && !tx_done_i |=> tx_req_o;
  endproperty
  assert property (p_tx_held)
  else $error("kvr_seq_checker: tx_req_o dropped before tx_done_i");

  property p_tx_stable;
    @(posedge clk) disable iff (!rst_n) tx_req_o && !tx_done_i |=> $stable(
        tx_type_o
    ) && $stable(
        tx_id_o
    ) && $stable(
        tx_payload_o
    );
  endproperty
  assert property (p_tx_stable)
  else $error("kvr_seq_checker: frame changed while tx_req_o was held");

  // ONE PHASE AT A TIME
  property p_one_phase;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        seq_charge_o | seq_discharge_o
    );
  endproperty
  assert property (p_one_phase)
  else $error("kvr_seq_checker: more than one local phase charging or discharging");

  property p_not_both;
    @(posedge clk) disable iff (!rst_n) (seq_charge_o & seq_discharge_o) == '0;
  endproperty
  assert property (p_not_both)
  else $error("kvr_seq_checker: charge and discharge requested together");

  // DISTINCT LOCAL SLOTS BELOW M, in force and pending
  genvar first, second;
  generate
    for (first = 0; first < PHASES_PER_DIE; first = first + 1) begin : g_first
      property p_below_count;
        @(posedge clk) disable iff (!rst_n)
        seq_done_o && seq_slot_valid_o[first] |->
          seq_slot_o[first*PHASE_W+:PHASE_W] < seq_phases_o;
      endproperty
      assert property (p_below_count)
      else $error("kvr_seq_checker: local phase %0d has a slot at or above M", first);

      property p_next_below_count;
        @(posedge clk) disable iff (!rst_n)
        seq_next_ready_o && seq_next_slot_valid_o[first] |->
          seq_next_slot_o[first*PHASE_W+:PHASE_W] < seq_next_phases_o;
      endproperty
      assert property (p_next_below_count)
      else $error("kvr_seq_checker: pending slot of local phase %0d at or above M", first);

      for (second = first + 1; second < PHASES_PER_DIE; second = second + 1) begin : g_second
        property p_distinct;
          @(posedge clk) disable iff (!rst_n)
          seq_done_o && seq_slot_valid_o[first] && seq_slot_valid_o[second] |->
            seq_slot_o[first*PHASE_W+:PHASE_W] != seq_slot_o[second*PHASE_W+:PHASE_W];
        endproperty
        assert property (p_distinct)
        else $error("kvr_seq_checker: local phases %0d and %0d share a slot", first, second);

        property p_next_distinct;
          @(posedge clk) disable iff (!rst_n)
          seq_next_ready_o && seq_next_slot_valid_o[first] && seq_next_slot_valid_o[second] |->
            seq_next_slot_o[first*PHASE_W+:PHASE_W] !=
              seq_next_slot_o[second*PHASE_W+:PHASE_W];
        endproperty
        assert property (p_next_distinct)
        else $error("kvr_seq_checker: pending slots of %0d and %0d are equal", first, second);
      end
    end
  endgenerate

  // FULL SET
  generate
    for (first = 0; first < PHASES_PER_DIE; first = first + 1) begin : g_full_first
      property p_full_below_count;
        @(posedge clk) disable iff (!rst_n)
        seq_full_held_o && seq_full_slot_valid_o[first] |->
          seq_full_slot_o[first*PHASE_W+:PHASE_W] < seq_full_phases_o;
      endproperty
      assert property (p_full_below_count)
      else $error("kvr_seq_checker: full-set slot of local phase %0d at or above N", first);

      for (second = first + 1; second < PHASES_PER_DIE; second = second + 1) begin : g_full_second
        property p_full_distinct;
          @(posedge clk) disable iff (!rst_n)
          seq_full_held_o && seq_full_slot_valid_o[first] && seq_full_slot_valid_o[second] |->
            seq_full_slot_o[first*PHASE_W+:PHASE_W] != seq_full_slot_o[second*PHASE_W+:PHASE_W];
        endproperty
        assert property (p_full_distinct)
        else $error("kvr_seq_checker: full-set slots of %0d and %0d are equal", first, second);
      end
    end
  endgenerate

  property p_full_move;
    @(posedge clk) disable iff (!rst_n)
    lock_full_switch_i && !seq_move && !enum_charge_start_i |=> seq_slot_o == $past(
        seq_full_slot_o
    ) && seq_slot_valid_o == $past(
        seq_full_slot_valid_o
    ) && seq_phases_o == $past(
        seq_full_phases_o
    );
  endproperty
  assert property (p_full_move)
  else $error("kvr_seq_checker: full switch did not move the full set into force");

  property p_cancel_drops_pending;
    @(posedge clk) disable iff (!rst_n) enum_cfg_cancel_i && !enum_cfg_start_i |=> !seq_next_ready_o;
  endproperty
  assert property (p_cancel_drops_pending)
  else $error("kvr_seq_checker: pending configuration kept after a cancel");

  cover_full_move :
  cover property (@(posedge clk) disable iff (!rst_n) lock_full_switch_i && !seq_move);
  cover_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) enum_cfg_cancel_i);

  // STACK PERMUTATION
  // A copy of the permutation table, kept from its write port, must be a
  // bijection from the present phases onto slots 0 to M - 1 when the slots
  // are published.
  logic [PHASE_W:0] perm_copy[MAX_PHASES];
  logic perm_bijection;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < MAX_PHASES; g++) perm_copy[g] <= '0;
    end else if (seq_perm_wr_en) begin
      perm_copy[seq_perm_wr_addr] <= seq_perm_wr_data;
    end
  end

  always_comb begin
    logic [31:0] used;
    int valid_count;
    used = '0;
    valid_count = 0;
    perm_bijection = 1'b1;
    for (int g = 0; g < MAX_PHASES; g++) begin
      if (g < seq_phases_q && perm_copy[g][PHASE_W]) begin
        valid_count++;
        if (perm_copy[g][PHASE_W-1:0] >= seq_present_q || used[perm_copy[g][PHASE_W-1:0]])
          perm_bijection = 1'b0;
        used[perm_copy[g][PHASE_W-1:0]] = 1'b1;
      end
    end
    if (valid_count != seq_present_q) perm_bijection = 1'b0;
  end

  property p_bijection;
    @(posedge clk) disable iff (!rst_n) seq_state_q == STATE_W'(PUBLISH_STATE) |-> perm_bijection;
  endproperty
  assert property (p_bijection)
  else $error("kvr_seq_checker: published permutation is not a bijection onto 0 to M - 1");

  // PENDING CONFIGURATION
  logic cfg_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_seen_q <= 1'b0;
    end else begin
      if (enum_charge_start_i) cfg_seen_q <= 1'b0;
      else if (enum_cfg_start_i && (seq_done_o || enum_joining_i)) cfg_seen_q <= 1'b1;
      else if (seq_move) cfg_seen_q <= 1'b0;
    end
  end

  property p_ready_after_start;
    @(posedge clk) disable iff (!rst_n) $rose(
        seq_next_ready_o
    ) |-> cfg_seen_q;
  endproperty
  assert property (p_ready_after_start)
  else $error("kvr_seq_checker: seq_next_ready_o rose without a configuration start");

  property p_ready_held;
    @(posedge clk) disable iff (!rst_n)
    seq_next_ready_o && !dpwm_frame_start_i && !enum_cfg_start_i && !enum_charge_start_i &&
      !enum_cfg_cancel_i && !seq_preempt |=> seq_next_ready_o;
  endproperty
  assert property (p_ready_held)
  else $error("kvr_seq_checker: seq_next_ready_o fell outside a frame start, restart or cancel");

  property p_switch_takes_next;
    @(posedge clk) disable iff (!rst_n)
    seq_next_ready_o && dpwm_frame_start_i && enum_cfg_switch_i && !enum_cfg_start_i &&
      !enum_charge_start_i |=> seq_slot_o == $past(
        seq_next_slot_o
    ) && seq_slot_valid_o == $past(
        seq_next_slot_valid_o
    ) && !seq_next_ready_o;
  endproperty
  assert property (p_switch_takes_next)
  else $error("kvr_seq_checker: switch did not move the pending slots into force");

  // COMMIT CASES
  property c_switch_ready;
    @(posedge clk) disable iff (!rst_n) seq_next_ready_o && dpwm_frame_start_i && enum_cfg_switch_i;
  endproperty
  property c_switch_early;
    @(posedge clk) disable iff (!rst_n)
    cfg_seen_q && !seq_next_ready_o && dpwm_frame_start_i && enum_cfg_switch_i;
  endproperty
  property c_start_superseded;
    @(posedge clk) disable iff (!rst_n) cfg_seen_q && !seq_next_ready_o && enum_cfg_start_i;
  endproperty

  cover_switch_ready :
  cover property (c_switch_ready);
  cover_switch_early :
  cover property (c_switch_early);
  cover_start_superseded :
  cover property (c_start_superseded);

  // TABLE TRANSFER
  property p_sent_pulse;
    @(posedge clk) disable iff (!rst_n) seq_table_sent_o |=> !seq_table_sent_o;
  endproperty
  assert property (p_sent_pulse)
  else $error("kvr_seq_checker: seq_table_sent_o high for more than one cycle");

  property p_sent_after_done;
    @(posedge clk) disable iff (!rst_n) $rose(
        seq_table_sent_o
    ) && $past(
        tx_req_o
    ) |-> $past(
        tx_done_i
    );
  endproperty
  assert property (p_sent_after_done)
  else $error("kvr_seq_checker: table sent while its last frame was still held");

  // ACTIVE COUNT, no more pending slots than A
  property p_next_within_active;
    @(posedge clk) disable iff (!rst_n)
    seq_next_ready_o && (seq_active_q != '0) |-> seq_next_phases_o <= seq_active_q;
  endproperty
  assert property (p_next_within_active)
  else $error("kvr_seq_checker: pending phase count above the active count");

  cover_table_recompute :
  cover property (@(posedge clk) disable iff (!rst_n) seq_recompute && seq_computing);
  cover_cfg_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cfg_defer);

  // SLOTS MOVE ONLY AT A FRAME START
  property p_slots_stable;
    @(posedge clk) disable iff (!rst_n)
    seq_done_o && !dpwm_frame_start_i && !enum_charge_start_i |=> $stable(
        seq_slot_o
    ) && $stable(
        seq_slot_valid_o
    );
  endproperty
  assert property (p_slots_stable)
  else $error("kvr_seq_checker: slots changed outside a frame start");

endmodule

bind kvr_seq kvr_seq_checker #(
    .PHASES_PER_DIE(PHASES_PER_DIE),
    .MAX_DIES(MAX_DIES),
    .FTYPE_W(KVR_FTYPE_W),
    .FID_W(KVR_FID_W),
    .PAYLOAD_W(KVR_PAYLOAD_W),
    .PHASE_W(KVR_PHASE_W),
    .NPHASE_W(KVR_NPHASE_W),
    .STATE_W(SEQ_STATE_W),
    .PUBLISH_STATE(SEQ_PUBLISH),
    .ADDR_W(TABLE_ADDR_W)
) u_seq_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tx_req_o             (tx_req_o),
    .tx_type_o            (tx_type_o),
    .tx_id_o              (tx_id_o),
    .tx_payload_o         (tx_payload_o),
    .tx_done_i            (tx_done_i),
    .seq_charge_o         (seq_charge_o),
    .seq_discharge_o      (seq_discharge_o),
    .seq_done_o           (seq_done_o),
    .seq_slot_o           (seq_slot_o),
    .seq_slot_valid_o     (seq_slot_valid_o),
    .seq_phases_o         (seq_phases_o),
    .enum_charge_start_i  (enum_charge_start_i),
    .dpwm_frame_start_i   (dpwm_frame_start_i),
    .enum_cfg_start_i     (enum_cfg_start_i),
    .enum_cfg_switch_i    (enum_cfg_switch_i),
    .enum_joining_i       (enum_joining_i),
    .seq_next_phases_o    (seq_next_phases_o),
    .seq_next_slot_o      (seq_next_slot_o),
    .seq_next_slot_valid_o(seq_next_slot_valid_o),
    .seq_next_ready_o     (seq_next_ready_o),
    .seq_state_q          (seq_state_q),
    .seq_phases_q         (seq_phases_q),
    .seq_present_q        (seq_present_q),
    .seq_perm_wr_en       (seq_perm_wr_en),
    .seq_perm_wr_addr     (seq_perm_wr_addr),
    .seq_perm_wr_data     (seq_perm_wr_data),
    .seq_table_sent_o     (seq_table_sent_o),
    .seq_active_q         (seq_active_q),
    .seq_recompute        (seq_recompute),
    .seq_computing        (seq_computing),
    .seq_cfg_defer        (seq_cfg_defer),
    .seq_preempt          (seq_preempt),
    .seq_move             (seq_move),
    .lock_full_switch_i   (lock_full_switch_i),
    .enum_cfg_cancel_i    (enum_cfg_cancel_i),
    .seq_full_phases_o    (seq_full_phases_o),
    .seq_full_slot_o      (seq_full_slot_o),
    .seq_full_slot_valid_o(seq_full_slot_valid_o),
    .seq_full_held_o      (seq_full_held_o)
);
