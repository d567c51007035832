`timescale 1ns / 1fs
module kvr_enum_checker #(
    parameter MAX_DIES = 8,
    parameter FTYPE_W = 4,
    parameter FID_W = 8,
    parameter PAYLOAD_W = 24,
    parameter STATE_W = 3,
    parameter DIE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic tx_req_o,
    input logic [FTYPE_W-1:0] tx_type_o,
    input logic [FID_W-1:0] tx_id_o,
    input logic [PAYLOAD_W-1:0] tx_payload_o,
    input logic tx_done_i,
    input logic rx_valid_i,
    input logic rx_own_i,
    input logic [FTYPE_W-1:0] rx_type_i,
    input logic [FID_W-1:0] rx_id_i,
    input logic [PAYLOAD_W-1:0] rx_payload_i,
    input logic ring_tx_req_o,
    input logic [FID_W-1:0] ring_tx_id_o,
    input logic [PAYLOAD_W-1:0] ring_tx_payload_o,
    input logic ring_tx_done_i,
    input logic [STATE_W-1:0] enum_state_o,
    input logic enum_leader_q,
    input logic [DIE_W-1:0] enum_index_o,
    input logic enum_index_valid_o,
    input logic [DIE_W:0] enum_dies_o,
    input logic enum_run_o,
    input logic enum_frame_align_o,
    input logic enum_leader_o,
    input logic [4:0] enum_epoch_o,
    input logic [15:0] enum_frame_num_o,
    input logic dpwm_frame_start_i,
    input logic enum_cfg_start_o,
    input logic enum_cfg_switch_o,
    input logic run_candidate_q,
    input logic [4:0] run_top_q,
    input logic [4:0] run_held_epoch_q,
    input logic hold_load,
    input logic enum_joining_o,
    input logic enum_acquire_o,
    input logic run_act_valid_q,
    input logic [4:0] run_act_epoch_q,
    input logic enum_commit_busy_o,
    input logic start_tx_req,
    input logic run_tx_req,
    input logic join_tx_req,
    input logic fault_tx_req,
    input logic [PAYLOAD_W-1:0] fault_tx_payload,
    input logic [FID_W-1:0] fault_tx_id,
    input logic fault_tx_done,
    input logic run_leader_q,
    input logic run_entry_q,
    input logic entry_commit,
    input logic [DIE_W-1:0] join_hold_leader,
    input logic [MAX_DIES-1:0] enum_members_o,
    input logic [15:0] share_interval_i,
    input logic phases_off,
    input logic [5:0] enum_active_count_o,
    input logic enum_shed_held_o,
    input logic run_override_q,
    input logic overridden,
    input logic at_f,  // frame start that begins F of the held commit
    input logic run_go_q,
    input logic run_off_q,
    input logic deaf,
    input logic fall_off,
    input logic over_take,
    input logic own_cancel
);
  localparam [STATE_W-1:0] ST_LISTEN = 3'd0;
  localparam [STATE_W-1:0] ST_CONTEND = 3'd1;
  localparam [STATE_W-1:0] ST_RING = 3'd2;
  localparam [STATE_W-1:0] ST_CHARGE = 3'd3;
  localparam [STATE_W-1:0] ST_START = 3'd4;
  localparam [STATE_W-1:0] ST_RUN = 3'd5;
  localparam [STATE_W-1:0] ST_JOIN = 3'd6;
  localparam [STATE_W-1:0] ST_FOLLOW = 3'd7;
  localparam [FTYPE_W-1:0] FT_START = 4'd3;
  localparam [FTYPE_W-1:0] FT_CONFIG = 4'd1;
  localparam [FTYPE_W-1:0] FT_LEADER_CLAIM = 4'd6;
  localparam [FTYPE_W-1:0] FT_ACK = 4'd2;
  localparam [FTYPE_W-1:0] FT_GRANT = 4'd9;
  localparam [FTYPE_W-1:0] FT_ACTIVE = 4'd15;
  localparam GO_BIT = 23;
  localparam READD_BIT = 15;
  localparam [FTYPE_W-1:0] FT_SHARE = 4'd12;

  // The stack testbench runs the clocks before its first reset, so checks
  // start only after a reset has been seen.
  bit reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (rst_n === 1'b0) reset_seen <= 1'b1;
  wire checking = reset_seen && (rst_n === 1'b1);

  wire other_delivered = rx_valid_i && !rx_own_i;
  wire switching = dpwm_frame_start_i && enum_cfg_switch_o;
  wire index_state = (enum_state_o == ST_RING) || (enum_state_o == ST_CHARGE) ||
      (enum_state_o == ST_START) || (enum_state_o == ST_RUN);

  // TRANSMIT HANDSHAKE
  // A request may only leave at tx_done or in the cycle another die's frame
  // is delivered, the one time our own frame cannot be on the line.
  property p_tx_held;
    @(posedge clk) disable iff (!checking) tx_req_o && !tx_done_i && !other_delivered |=> tx_req_o;
  endproperty
  assert property (p_tx_held)
  else $error("kvr_enum_checker: tx_req_o dropped while its frame could be on the line");

  property p_tx_stable;
    @(posedge clk) disable iff (!checking) tx_req_o && !tx_done_i |=> !tx_req_o || ($stable(
        tx_type_o
    ) && $stable(
        tx_id_o
    ) && $stable(
        tx_payload_o
    ));
  endproperty
  assert property (p_tx_stable)
  else $error("kvr_enum_checker: frame changed while tx_req_o was held");

  property p_ring_held;
    @(posedge clk) disable iff (!checking) ring_tx_req_o && !ring_tx_done_i |=> ring_tx_req_o && $stable(
        ring_tx_id_o
    ) && $stable(
        ring_tx_payload_o
    );
  endproperty
  assert property (p_ring_held)
  else $error("kvr_enum_checker: ring token request dropped or changed before ring_tx_done_i");

  // STATE ENCODING
  property p_leader_state;
    @(posedge clk) disable iff (!checking) enum_leader_q |-> index_state;
  endproperty
  assert property (p_leader_state)
  else $error("kvr_enum_checker: leader flag outside RING, CHARGE, START and RUN");

  property p_start_leader;
    @(posedge clk) disable iff (!checking) enum_state_o == ST_START |-> enum_leader_q;
  endproperty
  assert property (p_start_leader)
  else $error("kvr_enum_checker: START state without the leader flag");

  property p_no_skip_to_run;
    @(posedge clk) disable iff (!checking) enum_state_o == ST_RUN && $past(
        enum_state_o
    ) != ST_RUN |-> $past(
        enum_state_o
    ) == ST_CHARGE || $past(
        enum_state_o
    ) == ST_START || $past(
        enum_state_o
    ) == ST_JOIN;
  endproperty
  assert property (p_no_skip_to_run)
  else $error("kvr_enum_checker: RUN entered from a state other than CHARGE, START or JOIN");

  property p_run_stays;
    @(posedge clk) disable iff (!checking) enum_state_o == ST_RUN |=> enum_state_o == ST_RUN ||
        enum_state_o == ST_JOIN;
  endproperty
  assert property (p_run_stays)
  else $error("kvr_enum_checker: RUN left for a state other than JOIN");

  // A joiner leaves JOIN only for RUN, right after the switch into its
  // first configuration.
  property p_join_stays;
    @(posedge clk) disable iff (!checking) enum_state_o == ST_JOIN ##1 enum_state_o != ST_JOIN |->
        enum_state_o == ST_RUN && ($past(
        switching, 1
    ) || $past(
        switching, 2
    ));
  endproperty
  assert property (p_join_stays)
  else $error("kvr_enum_checker: JOIN left other than at a switch");

  property p_joining_state;
    @(posedge clk) disable iff (!checking) (enum_joining_o || enum_acquire_o) |-> enum_state_o == ST_JOIN;
  endproperty
  assert property (p_joining_state)
  else $error("kvr_enum_checker: joining or acquire outside JOIN");

  // A joiner holding a grant starts a configuration only from a CONFIG of
  // the leader that granted it.
  logic [DIE_W-1:0] cfg_index_q;
  wire rx_config_other = rx_valid_i && !rx_own_i && rx_type_i == FT_CONFIG;
  wire [DIE_W-1:0] cfg_index = rx_config_other ? rx_id_i[FID_W-1-:DIE_W] : cfg_index_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_index_q <= '0;
    else if (rx_config_other) cfg_index_q <= rx_id_i[FID_W-1-:DIE_W];
  end

  property p_joiner_config_leader;
    @(posedge clk) disable iff (!checking) enum_cfg_start_o && enum_joining_o |->
        cfg_index == join_hold_leader;
  endproperty
  assert property (p_joiner_config_leader)
  else $error("kvr_enum_checker: a joiner took a CONFIG of a leader that did not grant it");

  // INDEX
  property p_index_state;
    @(posedge clk) disable iff (!checking) enum_index_valid_o |-> index_state;
  endproperty
  assert property (p_index_state)
  else $error("kvr_enum_checker: index valid before RING");

  property p_index_range;
    @(posedge clk) disable iff (!checking) enum_index_valid_o |-> enum_index_o < MAX_DIES;
  endproperty
  assert property (p_index_range)
  else $error("kvr_enum_checker: index at or above MAX_DIES");

  property p_index_below_dies;
    @(posedge clk) disable iff (!checking) enum_run_o |-> {1'b0, enum_index_o} < enum_dies_o;
  endproperty
  assert property (p_index_below_dies)
  else $error("kvr_enum_checker: index at or above D in RUN");

  // RUN AND ALIGN
  property p_run_state;
    @(posedge clk) disable iff (!checking) enum_run_o == (enum_state_o == ST_RUN);
  endproperty
  assert property (p_run_state)
  else $error("kvr_enum_checker: enum_run_o outside RUN");

  property p_align_on_start;
    @(posedge clk) disable iff (!checking) enum_frame_align_o |-> $past(
        rx_valid_i && rx_type_i == FT_START
    );
  endproperty
  assert property (p_align_on_start)
  else $error("kvr_enum_checker: frame align without a START delivery");

  // The count of aligns since the last START delivery stands in for an
  // unbounded "at most one" sequence, which Verilator does not check.
  int aligns_since_start;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligns_since_start <= 0;
    end else if (rx_valid_i && rx_type_i == FT_START) begin
      aligns_since_start <= 0;
    end else if (enum_frame_align_o) begin
      aligns_since_start <= aligns_since_start + 1;
    end
  end

  property p_one_align;
    @(posedge clk) disable iff (!checking) aligns_since_start <= 1;
  endproperty
  assert property (p_one_align)
  else $error("kvr_enum_checker: more than one frame align for one START");


  // COMMITS
  // The GO seen on the bus, our own included, for the activation frame.
  logic go_seen;
  logic [4:0] go_epoch;
  logic [6:0] go_frame;  // F[9:3]
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_seen  <= 1'b0;
      go_epoch <= '0;
      go_frame <= '0;
    end else if (rx_valid_i && rx_type_i == FT_CONFIG && rx_payload_i[GO_BIT]) begin
      go_seen  <= 1'b1;
      go_epoch <= rx_id_i[4:0];
      go_frame <= rx_payload_i[6:0];
    end else if ((dpwm_frame_start_i && enum_cfg_switch_o) || over_take) begin
      go_seen <= 1'b0;
    end
  end

  property p_switch_go;
    @(posedge clk) disable iff (!checking) switching |-> go_seen;
  endproperty
  assert property (p_switch_go)
  else $error("kvr_enum_checker: switch without a GO on the bus");

  property p_switch_frame;
    @(posedge clk) disable iff (!checking) switching |=> enum_epoch_o == $past(
        go_epoch
    ) && enum_frame_num_o[9:0] == {$past(
        go_frame
    ), 3'b000};
  endproperty
  assert property (p_switch_frame)
  else $error("kvr_enum_checker: switch into another epoch or frame than the GO named");

  a_take_go :
  assert property (@(posedge clk) disable iff (!checking) over_take |-> go_seen)
  else $error("kvr_enum_checker: overridden commit taken without a GO on the bus");

  a_take_frame :
  assert property (@(posedge clk) disable iff (!checking) over_take |=>
      enum_epoch_o == $past(go_epoch) && enum_frame_num_o[9:0] == {$past(go_frame), 3'b000})
  else $error("kvr_enum_checker: overridden commit taken into another epoch or frame than its GO");

  // The first cycle after the reset release is left out. Verilator flagged a
  // change there from random initial state that no other sampling showed.
  property p_epoch_only_at_switch;
    @(posedge clk) disable iff (!checking) $past(checking) && !$stable(
        enum_epoch_o
    ) |-> $past(
        switching || hold_load || over_take
    );
  endproperty
  assert property (p_epoch_only_at_switch)
  else $error("kvr_enum_checker: epoch changed outside a switch or a grant");

  // OVERRIDDEN SHED COMMIT
  // A full switch overrides a held shed commit. At its F the die moves no
  // slot, takes the epoch with A of 0 when it holds GO, and stays on either
  // way.
  a_override_no_switch :
  assert property (@(posedge clk) disable iff (!checking) at_f && overridden |-> !enum_cfg_switch_o)
  else $error("kvr_enum_checker: configuration switch signalled at F of an overridden commit");

  a_override_no_own_a :
  assert property (@(posedge clk) disable iff (!checking) over_take |=> enum_active_count_o == '0)
  else $error("kvr_enum_checker: overridden commit switched with its own A");

  a_override_on :
  assert property (@(posedge clk) disable iff (!checking) at_f && overridden |-> !fall_off)
  else $error("kvr_enum_checker: die tri-stated at F of an overridden commit");

  a_override_stays_on :
  assert property (@(posedge clk) disable iff (!checking)
      at_f && overridden && !run_off_q && !deaf |=> !run_off_q)
  else $error("kvr_enum_checker: die turned off at F of an overridden commit");

  a_override_not_shed_held :
  assert property (@(posedge clk) disable iff (!checking) run_override_q |-> !enum_shed_held_o)
  else $error("kvr_enum_checker: enum_shed_held_o high with the held commit overridden");

  cover_override_go :
  cover property (@(posedge clk) disable iff (!checking) at_f && overridden && run_go_q);
  cover_override_no_go :
  cover property (@(posedge clk) disable iff (!checking) at_f && overridden && !run_go_q);
  cover_own_cancel :
  cover property (@(posedge clk) disable iff (!checking) own_cancel);

  // ACTIVE AND JOIN FRAMES
  logic tx_req_prev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_req_prev <= 1'b0;
    else tx_req_prev <= tx_req_o;
  end
  wire tx_load = tx_req_o && !tx_req_prev;

  property p_ack_with_active;
    @(posedge clk) disable iff (!checking) tx_load && tx_type_o == FT_ACK && !tx_payload_o[READD_BIT]
        |-> run_act_valid_q && run_act_epoch_q == tx_payload_o[23:19];
  endproperty
  assert property (p_ack_with_active)
  else $error("kvr_enum_checker: ACK without the ACTIVE of that epoch");

  property p_grant_by_leader;
    @(posedge clk) disable iff (!checking) tx_load && tx_type_o == FT_GRANT |-> enum_leader_o;
  endproperty
  assert property (p_grant_by_leader)
  else $error("kvr_enum_checker: GRANT requested by a die that does not lead");

  property p_active_in_commit;
    @(posedge clk) disable iff (!checking) tx_load && tx_type_o == FT_ACTIVE |-> enum_commit_busy_o;
  endproperty
  assert property (p_active_in_commit)
  else $error("kvr_enum_checker: ACTIVE requested outside a commit");

  cover property (@(posedge clk) disable iff (!checking) enum_state_o == ST_JOIN ##1 enum_state_o == ST_RUN);

  property p_epoch_step;
    @(posedge clk) disable iff (!checking) enum_cfg_start_o && enum_leader_o |->
        run_held_epoch_q == $past(
        run_top_q
    ) + 5'd1;
  endproperty
  assert property (p_epoch_step)
  else $error("kvr_enum_checker: commit epoch not one above the newest epoch known");

  // LEADERSHIP
  // A die leads in RUN only at the end of a claim window in which it heard no
  // lower LEADER_CLAIM.
  logic lower_claim;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_claim <= 1'b0;
    end else if (rx_valid_i && rx_own_i && rx_type_i == FT_LEADER_CLAIM) begin
      lower_claim <= 1'b0;
    end else if (rx_valid_i && !rx_own_i && rx_type_i == FT_LEADER_CLAIM &&
                 rx_id_i[7:5] < enum_index_o) begin
      lower_claim <= 1'b1;
    end
  end

  property p_lead_after_window;
    @(posedge clk) disable iff (!checking) enum_run_o && $past(
        enum_run_o
    ) && enum_leader_o && !$past(
        enum_leader_o
    ) |-> $past(
        run_candidate_q
    ) && !$past(
        lower_claim
    );
  endproperty
  assert property (p_lead_after_window)
  else $error("kvr_enum_checker: leadership taken outside a claim window");

  cover property (@(posedge clk) disable iff (!checking) switching);
  cover property (@(posedge clk) disable iff (!checking) enum_run_o && $fell(enum_leader_o));

  // OC FAULT ENTRY WRITES
  // The four frame registers of the unit never hold a frame at once, an
  // entry write is never withdrawn, and it starts only with no pending
  // configuration at the die.
  a_one_register :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {start_tx_req, run_tx_req, join_tx_req, fault_tx_req}
  ))
  else $error("kvr_enum_checker: two frame registers hold a frame at once");

  a_entry_held :
  assert property (@(posedge clk) disable iff (!checking) fault_tx_req && !fault_tx_done |=>
      fault_tx_req && $stable(
      fault_tx_payload
  ) && $stable(
      fault_tx_id
  ))
  else $error("kvr_enum_checker: entry write changed or withdrawn before tx_done");

  a_entry_not_pending :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      fault_tx_req
  ) |-> $past(
      !enum_commit_busy_o && enum_run_o
  ))
  else $error("kvr_enum_checker: entry write started with a pending configuration or outside RUN");

  a_entry_format :
  assert property (@(posedge clk) disable iff (!checking) fault_tx_req |-> !fault_tx_payload[0] &&
      (fault_tx_id[7:5] == enum_index_o))
  else $error("kvr_enum_checker: entry write with the last bit set or another index");

  a_entry_commit_leader :
  assert property (@(posedge clk) disable iff (!checking) entry_commit |-> run_leader_q &&
      run_entry_q ##1 enum_cfg_start_o)
  else $error("kvr_enum_checker: entry commit outside a leader with an entry write waiting");

  cover property (@(posedge clk) disable iff (!checking) fault_tx_done);
  cover property (@(posedge clk) disable iff (!checking) entry_commit);

  // COVERAGE
  cover property (@(posedge clk) disable iff (!checking) enum_state_o == ST_FOLLOW);
  cover property (@(posedge clk) disable iff (!checking) enum_state_o == ST_JOIN);
  cover property (@(posedge clk) disable iff (!checking) tx_req_o && other_delivered ##1 !tx_req_o);

  // READ-BACK AND OWN INDEX
  // Counted here from the deliveries, so the limit (two intervals, three at
  // the leader) is checked against the die's own frames and not against the
  // unit's timer.
  logic [26:0] since_own_q;
  wire [26:0] deaf_limit = enum_leader_o ?
      {1'b0, share_interval_i, 9'd0} + {2'b00, share_interval_i, 8'd0} : {2'b00, share_interval_i, 9'd0};
  wire [MAX_DIES-1:0] self_bit = MAX_DIES'(1) << enum_index_o;
  wire company = |(enum_members_o & ~self_bit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_own_q <= '0;
    else if (!enum_run_o || !company || (rx_valid_i && rx_own_i)) since_own_q <= '0;
    else if (!since_own_q[26]) since_own_q <= since_own_q + 1'b1;
  end

  a_on_only_hearing :
  assert property (@(posedge clk) disable iff (!checking)
      enum_run_o && share_interval_i != 16'd0 && !phases_off |->
      since_own_q <= deaf_limit + 27'd2)
  else $error("kvr_enum_checker: phases on past the deaf limit without an own frame read back");

  wire rx_named = rx_type_i == FT_SHARE || rx_type_i == FT_ACK || rx_type_i == FT_LEADER_CLAIM ||
      rx_type_i == FT_ACTIVE || rx_type_i == FT_CONFIG;

  a_own_index_leaves :
  assert property (@(posedge clk) disable iff (!checking)
      enum_run_o && other_delivered && rx_named && rx_id_i[7:5] == enum_index_o |=> !enum_run_o)
  else $error("kvr_enum_checker: stayed in RUN after another die's frame with our index");

  a_readd_follower :
  assert property (@(posedge clk) disable iff (!checking)
      tx_load && tx_type_o == FT_ACK && tx_payload_o[READD_BIT] |-> enum_run_o && !enum_leader_o)
  else $error("kvr_enum_checker: re-add ACK outside a running follower");

  cover property (@(posedge clk) disable iff (!checking)
      tx_load && tx_type_o == FT_ACK && tx_payload_o[READD_BIT]);

  // KNOWN FRAMES
  a_tx_known :
  assert property (@(posedge clk) disable iff (!checking) tx_req_o |-> !$isunknown(
      {tx_type_o, tx_id_o, tx_payload_o}
  ))
  else $error("enumeration requests a frame with unknown bits");

  a_ring_tx_known :
  assert property (@(posedge clk) disable iff (!checking) ring_tx_req_o |-> !$isunknown(
      {ring_tx_id_o, ring_tx_payload_o}
  ))
  else $error("enumeration requests a token with unknown bits");

endmodule

bind kvr_enum kvr_enum_checker #(
    .MAX_DIES(MAX_DIES)
) u_enum_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .tx_req_o          (tx_req_o),
    .tx_type_o         (tx_type_o),
    .tx_id_o           (tx_id_o),
    .tx_payload_o      (tx_payload_o),
    .tx_done_i         (tx_done_i),
    .rx_valid_i        (rx_valid_i),
    .rx_own_i          (rx_own_i),
    .rx_type_i         (rx_type_i),
    .rx_id_i           (rx_id_i),
    .rx_payload_i      (rx_payload_i),
    .ring_tx_req_o     (ring_tx_req_o),
    .ring_tx_id_o      (ring_tx_id_o),
    .ring_tx_payload_o (ring_tx_payload_o),
    .ring_tx_done_i    (ring_tx_done_i),
    .enum_state_o      (enum_state_o),
    .enum_leader_q     (enum_leader_o),
    .enum_index_o      (enum_index_o),
    .enum_index_valid_o(enum_index_valid_o),
    .enum_dies_o       (enum_dies_o),
    .enum_run_o        (enum_run_o),
    .enum_frame_align_o(enum_frame_align_o),
    .enum_leader_o     (enum_leader_o),
    .enum_epoch_o      (enum_epoch_o),
    .enum_frame_num_o  (enum_frame_num_o),
    .dpwm_frame_start_i(dpwm_frame_start_i),
    .enum_cfg_start_o  (enum_cfg_start_o),
    .enum_cfg_switch_o (enum_cfg_switch_o),
    .run_candidate_q   (u_run.run_candidate_q),
    .run_top_q         (u_run.run_top_q),
    .run_held_epoch_q  (u_run.run_held_epoch_q),
    .hold_load         (u_run.hold_load_i),
    .enum_joining_o    (enum_joining_o),
    .enum_acquire_o    (enum_acquire_o),
    .run_act_valid_q   (u_run.run_act_valid_q),
    .run_act_epoch_q   (u_run.run_act_epoch_q),
    .enum_commit_busy_o(enum_commit_busy_o),
    .start_tx_req      (start_tx_req),
    .run_tx_req        (run_tx_req),
    .join_tx_req       (join_tx_req),
    .fault_tx_req      (fault_tx_req),
    .fault_tx_payload  (fault_tx_payload),
    .fault_tx_id       (fault_tx_id),
    .fault_tx_done     (fault_tx_done),
    .run_leader_q      (u_run.run_leader_q),
    .run_entry_q       (u_run.u_commit.commit_entry_q),
    .entry_commit      (u_run.u_commit.commit_begin && u_run.u_commit.entry_due),
    .join_hold_leader  (join_hold_leader),
    .enum_members_o    (enum_members_o),
    .share_interval_i  (share_interval_i),
    .phases_off        (~|enum_active_mask_o),
    .enum_active_count_o(enum_active_count_o),
    .enum_shed_held_o  (enum_shed_held_o),
    .run_override_q    (u_run.run_override_q),
    .overridden        (u_run.overridden),
    .at_f              (u_run.frame_step && u_run.frame_f),
    .run_go_q          (u_run.run_go_q),
    .run_off_q         (u_run.run_off_q),
    .deaf              (u_run.deaf),
    .fall_off          (u_run.fall_off),
    .over_take         (u_run.over_take),
    .own_cancel        (u_run.cancel_now)
);
