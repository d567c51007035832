// Run-time die state: heartbeats, re-election and configuration commits.
module kvr_enum_run #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    start_state_i,
    start_index_i,
    start_leader_i,
    start_dies_i,
    start_phases_i,
    start_live_mask_i,
    start_align_i,
    start_tx_busy_i,
    hold_i,
    hold_load_i,
    hold_frame_i,
    hold_epoch_i,
    hold_leader_i,
    join_member_i,
    join_tx_busy_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    rx_own_i,
    own_fail_i,
    link_bus_idle_i,
    link_bus_active_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    share_interval_i,
    dpwm_frame_start_i,
    seq_next_phases_i,
    seq_table_sum_i,
    vloop_ontime_i,
    share_shed_req_i,
    share_shed_count_i,
    entry_written_i,
    lock_full_switch_i,
    seq_full_phases_i,
    run_join_o,
    run_leader_o,
    run_phases_o,
    run_pending_o,
    run_active_o,
    run_leading_o,
    run_missed_o,
    run_switch_o,
    run_retry_o,
    run_no_go_o,
    enum_active_mask_o,
    enum_epoch_o,
    enum_frame_num_o,
    enum_run_o,
    enum_cfg_start_o,
    enum_cfg_members_o,
    enum_cfg_switch_o,
    enum_cfg_active_o,
    enum_cfg_leader_o,
    enum_cfg_ontime_o,
    enum_active_count_o,
    enum_members_o,
    enum_commit_busy_o,
    enum_leader_index_o,
    enum_cfg_cancel_o,
    enum_shed_held_o,
    enum_exchange_o,
    run_sync_off_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"

  input wire clk;
  input wire rst_n;

  // START-UP
  input wire [KVR_STATE_W-1:0] start_state_i;
  input wire [KVR_DIE_W-1:0] start_index_i;
  input wire start_leader_i;
  input wire [KVR_NDIE_W-1:0] start_dies_i;
  input wire [KVR_NPHASE_W-1:0] start_phases_i;
  input wire [PHASES_PER_DIE-1:0] start_live_mask_i;
  input wire start_align_i;
  input wire start_tx_busy_i;

  // JOIN
  input wire hold_i;  // joiner holding a grant
  input wire hold_load_i;
  input wire [KVR_FRAME_NUM_W-1:0] hold_frame_i;
  input wire [KVR_EPOCH_W-1:0] hold_epoch_i;
  input wire [KVR_DIE_W-1:0] hold_leader_i;
  input wire [MAX_DIES-1:0] join_member_i;  // reported joiner at the leader
  input wire join_tx_busy_i;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  input wire rx_own_i;
  input wire own_fail_i;  // own frame not read back
  input wire link_bus_idle_i;
  input wire link_bus_active_i;
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;
  input wire [15:0] share_interval_i;  // units of 256 cycles

  // TIMEBASE AND SEQUENCER
  input wire dpwm_frame_start_i;
  input wire [KVR_NPHASE_W-1:0] seq_next_phases_i;
  input wire [KVR_TABLE_SUM_W-1:0] seq_table_sum_i;

  // SHEDDING
  input wire [KVR_TIME_W-1:0] vloop_ontime_i;
  input wire share_shed_req_i;
  input wire [KVR_NPHASE_W-1:0] share_shed_count_i;

  // OC FAULT ENTRIES
  input wire entry_written_i;  // a table entry write of ours or another die is delivered

  // FULL SWITCH
  input wire lock_full_switch_i;
  input wire [KVR_NPHASE_W-1:0] seq_full_phases_i;

  // DIE STATE
  output wire run_join_o;
  output wire run_leader_o;
  output wire [KVR_NPHASE_W-1:0] run_phases_o;
  output wire run_pending_o;  // a frame waits for the transmit register
  output wire run_active_o;
  output wire run_leading_o;
  output wire run_missed_o;
  output wire run_switch_o;
  output wire run_retry_o;  // CONFIG naming the joiner with another checksum
  output wire run_no_go_o;  // F of the joiner's configuration passed without GO
  output wire [PHASES_PER_DIE-1:0] enum_active_mask_o;
  output wire [KVR_EPOCH_W-1:0] enum_epoch_o;
  output wire [KVR_FRAME_NUM_W-1:0] enum_frame_num_o;
  output wire enum_run_o;

  // COMMIT
  output wire enum_cfg_start_o;
  output wire [MAX_DIES-1:0] enum_cfg_members_o;
  output wire enum_cfg_switch_o;
  output wire [KVR_NPHASE_W-1:0] enum_cfg_active_o;
  output wire [KVR_DIE_W-1:0] enum_cfg_leader_o;
  output wire [KVR_TIME_W-1:0] enum_cfg_ontime_o;
  output wire [KVR_NPHASE_W-1:0] enum_active_count_o;
  output wire [MAX_DIES-1:0] enum_members_o;
  output wire [KVR_DIE_W-1:0] enum_leader_index_o;  // leader in force
  output wire enum_commit_busy_o;
  output wire enum_cfg_cancel_o;  // pending permutation dropped at a full switch
  output wire enum_shed_held_o;  // shed commit of the members in force held, not overridden
  output wire enum_exchange_o;  // a commit of ours waits for its GO to go out
  output wire run_sync_off_o;  // deaf leader, SYNC released

  localparam P = PHASES_PER_DIE;
  localparam MISS_W = 3;
  localparam [MISS_W-1:0] MISS_LIMIT = 3'd4;  // four ticks, three whole intervals silent
  localparam TICK_W = 24;
  localparam [KVR_FRAME_NUM_W-1:0] F_SPAN = 16'd1024;  // F field reaches this far ahead

  // STATE
  reg run_started_q;
  reg run_join_q;
  reg run_leader_q;
  reg run_candidate_q;
  reg [1:0] run_window_q;  // interval ticks since the last LEADER_CLAIM
  reg [KVR_DIE_W-1:0] run_leader_index_q;
  reg [KVR_EPOCH_W-1:0] run_epoch_q;  // in force
  reg [KVR_EPOCH_W-1:0] run_seen_q;  // newest epoch heard in a frame id
  reg [KVR_EPOCH_W-1:0] run_top_q;  // newest epoch used or heard
  reg [MAX_DIES-1:0] run_members_q;
  reg [KVR_NPHASE_W-1:0] run_phases_q;
  reg run_off_q;
  reg [KVR_FRAME_NUM_W-1:0] run_frame_num_q;
  reg run_align_prev_q;

  // PENDING CONFIGURATION
  reg run_held_q;
  reg run_go_q;
  reg [KVR_EPOCH_W-1:0] run_held_epoch_q;
  reg [KVR_DIE_W-1:0] run_held_leader_q;
  reg [MAX_DIES-1:0] run_held_members_q;
  reg [KVR_FRAME_NUM_W-1:0] run_held_frame_q;  // activation frame F
  reg run_cfg_start_q;
  reg [KVR_NPHASE_W-1:0] run_held_active_q;
  reg [KVR_TIME_W-1:0] run_held_ontime_q;
  reg run_override_q;  // held shed commit met a full switch

  // ACTIVE FRAME HEARD
  reg run_act_valid_q;
  reg [KVR_EPOCH_W-1:0] run_act_epoch_q;
  reg [KVR_DIE_W-1:0] run_act_leader_q;
  reg [KVR_NPHASE_W-1:0] run_act_count_q;
  reg [KVR_TIME_W-1:0] run_act_ontime_q;
  reg [KVR_NPHASE_W-1:0] run_active_q;  // A in force

  // LEADER IN FORCE
  reg [MISS_W-1:0] run_miss_leader_q;
  reg run_f_match_q;  // the next frame start begins F

  // TIMERS
  reg [TICK_W-1:0] run_tick_q;

  // TRANSMIT
  reg run_pend_config_q;
  reg run_pend_go_q;
  reg run_pend_active_q;
  reg run_pend_ack_q;
  reg run_pend_claim_q;
  reg run_pend_readd_q;
  reg [KVR_EPOCH_W-1:0] run_ack_epoch_q;
  reg [KVR_DIE_W-1:0] run_ack_leader_q;
  reg run_tx_req_q;
  reg [KVR_FTYPE_W-1:0] run_tx_type_q;
  reg [KVR_FID_W-1:0] run_tx_id_q;
  reg [KVR_PAYLOAD_W-1:0] run_tx_payload_q;

  // STATE DECODE
  wire st_run = start_state_i == KVR_ST_RUN;
  wire run_enter = st_run && !run_started_q;
  wire running = st_run && run_started_q && !run_join_q;
  wire [MAX_DIES-1:0] self_bit = {{(MAX_DIES - 1) {1'b0}}, 1'b1} << start_index_i;
  wire others_present = |(run_members_q & ~self_bit);
  wire cfg_live = running || hold_i;  // takes configurations

  // EPOCH ORDER, modulo 32
  function automatic newer;
    input [KVR_EPOCH_W-1:0] a;
    input [KVR_EPOCH_W-1:0] b;
    reg [KVR_EPOCH_W-1:0] diff;
    begin
      diff  = a - b;
      newer = (diff != {KVR_EPOCH_W{1'b0}}) && !diff[KVR_EPOCH_W-1];
    end
  endfunction

  // OWN FRAMES READ BACK
  // A leader is deaf only after three intervals, but like every die it
  // starts no commit and no claim once two have passed without a read-back.
  wire deaf;
  wire quiet;
  wire deaf_failed;
  wire hear_back;
  wire hear_readd;

  // INTERVAL TICK
  wire share_on = share_interval_i != 16'd0;
  wire tick = running && share_on && (run_tick_q >= {share_interval_i - 16'd1, 8'hff});

  // RECEIVED FRAME
  wire rx_other = running && rx_valid_i && !rx_own_i;
  wire rx_mine = running && rx_valid_i && rx_own_i;
  wire rx_cfg = cfg_live && rx_valid_i && !rx_own_i;
  wire [KVR_DIE_W-1:0] rx_index = rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W];
  wire [KVR_EPOCH_W-1:0] rx_epoch = rx_id_i[KVR_EPOCH_W-1:0];
  wire rx_config = rx_type_i == KVR_FT_CONFIG;
  wire rx_ack = rx_type_i == KVR_FT_ACK;
  wire rx_claim = rx_type_i == KVR_FT_LEADER_CLAIM;
  wire rx_share = rx_type_i == KVR_FT_SHARE;
  wire rx_active = rx_type_i == KVR_FT_ACTIVE;
  wire rx_indexed = rx_config || rx_ack || rx_claim || rx_share || rx_active;
  wire rx_stamped = rx_ack || rx_claim || rx_share;  // id holds the sender's epoch in force
  wire rx_go = rx_payload_i[KVR_PL_CONFIG_GO];
  wire rx_readd = rx_payload_i[KVR_PL_ACK_READD];
  wire [MAX_DIES-1:0] rx_members = rx_payload_i[KVR_PL_CONFIG_MEMBERS_LSB+:MAX_DIES];
  wire [KVR_TABLE_SUM_W-1:0] rx_sum = rx_payload_i[KVR_PL_CONFIG_SUM_LSB+:KVR_TABLE_SUM_W];
  wire [KVR_EPOCH_W-1:0] rx_pl_epoch = rx_payload_i[KVR_PL_EPOCH_LSB+:KVR_EPOCH_W];
  wire [KVR_DIE_W-1:0] rx_pl_leader = rx_payload_i[KVR_PL_ACK_LEADER_LSB+:KVR_DIE_W];
  wire rx_lower = rx_index < start_index_i;
  wire rx_member_self = |(rx_members & self_bit);
  wire rx_from_leader = rx_index == run_leader_index_q;
  wire rx_sum_ok = rx_sum == seq_table_sum_i;
  wire [KVR_NPHASE_W-1:0] rx_active_count = rx_payload_i[KVR_PL_ACTIVE_COUNT_LSB+:KVR_NPHASE_W];
  wire [KVR_TIME_W-1:0] rx_ontime = rx_payload_i[KVR_PL_ACTIVE_ONTIME_LSB+:KVR_TIME_W];

  // The F field holds F[9:3]. F lies less than 1,024 frames ahead, so the
  // first frame number with those bits after now is F.
  wire [KVR_FRAME_NUM_W-1:0] rx_frame_low = {
    run_frame_num_q[KVR_FRAME_NUM_W-1:10], rx_payload_i[KVR_PL_CONFIG_FRAME_LSB+:7], 3'b000
  };
  wire [KVR_FRAME_NUM_W-1:0] rx_frame_ahead = rx_frame_low - run_frame_num_q;
  wire [KVR_FRAME_NUM_W-1:0] rx_frame = (rx_frame_ahead[KVR_FRAME_NUM_W-1] ||
      (rx_frame_ahead == {KVR_FRAME_NUM_W{1'b0}})) ? rx_frame_low + F_SPAN : rx_frame_low;

  // RECEIVE RULES
  wire lead_or_claim = run_leader_q || run_candidate_q;
  wire hold_same = run_held_q && (run_held_epoch_q == rx_epoch) && (run_held_leader_q == rx_index);
  // A joiner holding a grant takes CONFIG only from the leader that granted
  // it, because another leader does not know the grant.
  wire cfg_granted = !hold_i || rx_from_leader;
  wire config_new = rx_cfg && rx_config && !rx_go && !(lead_or_claim && !rx_lower) && newer(
      rx_epoch, run_epoch_q
  ) && !run_go_q && cfg_granted;
  // A die that cannot be heard does not answer either. A leader back from
  // deafness would otherwise send a LEADER_CLAIM as its line returns and
  // unseat a leader elected meanwhile.
  wire act_answer = rx_other && lead_or_claim && !rx_lower && !quiet &&
      ((rx_config && !rx_go) || rx_claim);

  // A CONFIG is taken only with the ACTIVE of its epoch and leader. A
  // joiner ignores every CONFIG that leaves it out.
  wire active_held = run_act_valid_q && (run_act_epoch_q == rx_epoch) &&
      (run_act_leader_q == rx_index);
  wire act_accept = config_new && rx_member_self && rx_sum_ok && active_held;
  wire act_drop = config_new && running && !(rx_member_self && rx_sum_ok);
  wire act_mismatch = config_new && hold_i && rx_member_self && !rx_sum_ok;
  wire act_go = rx_cfg && rx_config && rx_go && hold_same;
  wire claim_queued = run_pend_claim_q || (run_tx_req_q && (run_tx_type_q == KVR_FT_LEADER_CLAIM));
  wire claim_heard = rx_other && rx_claim &&
      (lead_or_claim || claim_queued || (run_miss_leader_q == MISS_LIMIT));
  wire act_follow = (claim_heard && rx_lower) || act_accept;
  wire act_yield = act_follow && run_leader_q;
  wire older_member = rx_other && rx_share && run_leader_q && newer(
      run_epoch_q, rx_epoch
  ) && |(run_members_q & ({{(MAX_DIES - 1) {1'b0}}, 1'b1} << rx_index));
  wire readd_heard = rx_other && rx_ack && rx_readd && run_leader_q;

  // Another die's frame that names our index, or a deaf die that receives
  // but whose own frames fail, takes the die out of RUN into join. So does
  // a leader's first read-back after deafness, because the others may have
  // elected a new leader and changed the table meanwhile.
  wire rx_named = rx_share || rx_ack || rx_claim || rx_active || rx_config;
  wire own_index = rx_other && rx_named && (rx_index == start_index_i);
  wire deaf_leave = rx_other && deaf && deaf_failed;
  wire leader_back = hear_back && run_leader_q;
  wire leave = act_drop || own_index || deaf_leave || leader_back;

  // COMMITS
  wire commit_own;
  wire commit_begin;
  wire [KVR_FRAME_NUM_W-1:0] commit_frame;
  wire [MAX_DIES-1:0] keep_members;
  wire [KVR_NPHASE_W-1:0] commit_active;
  wire go_ready;
  wire repeat_due;
  wire commit_missed;
  wire commit_acked;
  wire config_queued = run_pend_config_q || run_pend_active_q ||
      (run_tx_req_q && ((run_tx_type_q == KVR_FT_CONFIG) || (run_tx_type_q == KVR_FT_ACTIVE)));
  wire commit_busy = run_held_q || commit_own;
  wire claim_due = running && !run_leader_q && !run_candidate_q && !claim_queued &&
      (run_miss_leader_q == MISS_LIMIT) && !rx_valid_i && !quiet;
  wire window_done = running && run_candidate_q && (run_window_q == 2'd2) && !rx_valid_i;

  // New commits use the next epoch after every epoch used or heard, so an
  // epoch names exactly one configuration.
  wire [KVR_EPOCH_W-1:0] commit_epoch = run_top_q + 1'b1;

  // FRAME START
  wire frame_step = (st_run || hold_i) && dpwm_frame_start_i && !run_align_prev_q;
  wire frame_f = cfg_live && run_held_q && run_f_match_q;
  // A full switch overrides a pending shed commit, one with the members in
  // force and A not 0: the die keeps its CONFIG and GO but switches no slot
  // at its F. A commit of the full set, a table entry commit included, is
  // kept as it is. The leader cancels its own shed commit instead while an
  // ACK was still missing at its last frame start, because a die that
  // switched before it held the CONFIG cannot have overridden it. The GO
  // waits for such a frame start, so it has not gone out then.
  wire full_now = running && lock_full_switch_i;
  wire shed_held = run_held_q && (run_held_members_q == run_members_q) &&
      (run_held_active_q != {KVR_NPHASE_W{1'b0}});
  wire shed_full = full_now && shed_held;
  wire held_own = run_held_leader_q == start_index_i;
  wire cancel_now = shed_full && held_own && commit_own && !commit_acked && !run_override_q;
  wire override_now = shed_full && !cancel_now;
  wire overridden = run_override_q || override_now;

  // F OF THE PENDING CONFIGURATION
  // At the F of an overridden commit the die takes its epoch with the full
  // set in force, or drops it without GO, and stays on in both cases.
  wire f_step = frame_step && frame_f && !cancel_now;
  wire switch_now = f_step && run_go_q && !overridden;
  wire fall_off = f_step && !run_go_q && !overridden;
  wire over_take = f_step && run_go_q && overridden;
  wire over_drop = f_step && !run_go_q && overridden;
  wire epoch_take = switch_now || over_take;

  kvr_enum_hear u_hear (
      .clk             (clk),
      .rst_n           (rst_n),
      .running_i       (running),
      .others_present_i(others_present),
      .leader_i        (run_leader_q),
      .share_interval_i(share_interval_i),
      .tick_i          (tick),
      .rx_valid_i      (rx_valid_i),
      .rx_own_i        (rx_own_i),
      .own_fail_i      (own_fail_i),
      .switch_i        (epoch_take),
      .held_i          (run_held_q),
      .hear_deaf_o     (deaf),
      .hear_quiet_o    (quiet),
      .hear_failed_o   (deaf_failed),
      .hear_back_o     (hear_back),
      .hear_readd_o    (hear_readd)
  );

  kvr_enum_commit #(
      .MAX_DIES(MAX_DIES)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .running_i         (running),
      .leading_i         (run_leader_q),
      .self_bit_i        (self_bit),
      .leader_index_i    (run_leader_index_q),
      .members_i         (run_members_q),
      .frame_num_i       (run_frame_num_q),
      .frame_step_i      (frame_step),
      .held_i            (run_held_q),
      .held_own_i        (held_own),
      .held_members_i    (run_held_members_q),
      .held_frame_i      (run_held_frame_q),
      .held_active_i     (run_held_active_q),
      .held_epoch_i      (run_held_epoch_q),
      .go_i              (run_go_q),
      .join_member_i     (join_member_i),
      .rx_valid_i        (rx_valid_i),
      .rx_heard_i        (rx_other && rx_indexed),
      .rx_index_i        (rx_index),
      .rx_ack_i          (rx_other && rx_ack && !rx_readd),
      .rx_pl_epoch_i     (rx_pl_epoch),
      .rx_pl_leader_i    (rx_pl_leader),
      .own_index_i       (start_index_i),
      .older_member_i    (older_member),
      .readd_heard_i     (readd_heard),
      .tick_i            (tick),
      .quiet_i           (quiet),
      .hear_back_i       (hear_back),
      .hear_readd_i      (hear_readd),
      .config_queued_i   (config_queued),
      .tx_busy_i         (run_tx_req_q),
      .link_bus_idle_i   (link_bus_idle_i),
      .link_bus_active_i (link_bus_active_i),
      .share_shed_req_i  (share_shed_req_i),
      .share_shed_count_i(share_shed_count_i),
      .entry_written_i   (entry_written_i),
      .hold_load_i       (hold_load_i),
      .full_i            (full_now),
      .cancel_i          (cancel_now),
      .switch_i          (epoch_take),
      .fall_off_i        (fall_off || over_drop),
      .yield_i           (act_yield),
      .win_i             (window_done),
      .leave_i           (leave),
      .commit_own_o      (commit_own),
      .commit_begin_o    (commit_begin),
      .commit_frame_o    (commit_frame),
      .commit_members_o  (keep_members),
      .commit_active_o   (commit_active),
      .commit_go_ready_o (go_ready),
      .commit_repeat_o   (repeat_due),
      .commit_missed_o   (commit_missed),
      .commit_acked_o    (commit_acked)
  );

  // TRANSMIT
  wire run_pending = run_pend_config_q || run_pend_go_q || run_pend_active_q ||
      run_pend_ack_q || run_pend_readd_q || run_pend_claim_q;
  wire tx_load = cfg_live && !run_tx_req_q && !rx_valid_i && !start_tx_busy_i &&
      !join_tx_busy_i && run_pending;
  wire [7:0] members_byte = {{(8 - MAX_DIES) {1'b0}}, run_held_members_q};
  wire [KVR_PAYLOAD_W-1:0] config_payload = {
    run_pend_go_q, members_byte, seq_table_sum_i, run_held_frame_q[9:3]
  };
  wire [KVR_PAYLOAD_W-1:0] active_payload = {run_held_active_q, run_held_ontime_q};
  wire [KVR_FID_W-1:0] own_id = {start_index_i, run_epoch_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_started_q <= 1'b0;
      run_join_q <= 1'b0;
      run_leader_q <= 1'b0;
      run_candidate_q <= 1'b0;
      run_window_q <= 2'd0;
      run_leader_index_q <= {KVR_DIE_W{1'b0}};
      run_epoch_q <= {KVR_EPOCH_W{1'b0}};
      run_seen_q <= {KVR_EPOCH_W{1'b0}};
      run_top_q <= {KVR_EPOCH_W{1'b0}};
      run_members_q <= {MAX_DIES{1'b0}};
      run_phases_q <= {KVR_NPHASE_W{1'b0}};
      run_off_q <= 1'b0;
      run_frame_num_q <= {KVR_FRAME_NUM_W{1'b0}};
      run_held_q <= 1'b0;
      run_go_q <= 1'b0;
      run_held_epoch_q <= {KVR_EPOCH_W{1'b0}};
      run_held_leader_q <= {KVR_DIE_W{1'b0}};
      run_held_members_q <= {MAX_DIES{1'b0}};
      run_held_frame_q <= {KVR_FRAME_NUM_W{1'b0}};
      run_cfg_start_q <= 1'b0;
      run_held_active_q <= {KVR_NPHASE_W{1'b0}};
      run_held_ontime_q <= {KVR_TIME_W{1'b0}};
      run_override_q <= 1'b0;
      run_act_valid_q <= 1'b0;
      run_act_epoch_q <= {KVR_EPOCH_W{1'b0}};
      run_act_leader_q <= {KVR_DIE_W{1'b0}};
      run_act_count_q <= {KVR_NPHASE_W{1'b0}};
      run_act_ontime_q <= {KVR_TIME_W{1'b0}};
      run_active_q <= {KVR_NPHASE_W{1'b0}};
      run_pend_active_q <= 1'b0;
      run_miss_leader_q <= {MISS_W{1'b0}};
      run_tick_q <= {TICK_W{1'b0}};
      run_pend_config_q <= 1'b0;
      run_pend_go_q <= 1'b0;
      run_pend_ack_q <= 1'b0;
      run_pend_claim_q <= 1'b0;
      run_pend_readd_q <= 1'b0;
      run_ack_epoch_q <= {KVR_EPOCH_W{1'b0}};
      run_ack_leader_q <= {KVR_DIE_W{1'b0}};
    end else begin
      run_cfg_start_q <= 1'b0;

      // entry from START
      if (run_enter) begin
        run_started_q <= 1'b1;
        run_leader_q  <= start_leader_i;
        run_members_q <= ~({MAX_DIES{1'b1}} << start_dies_i);
        run_phases_q  <= start_phases_i;
      end

      // grant held by a joiner, frame number from the grant
      if (hold_load_i) begin
        run_started_q <= 1'b1;
        run_leader_q <= 1'b0;
        run_candidate_q <= 1'b0;
        run_leader_index_q <= hold_leader_i;
        run_epoch_q <= hold_epoch_i;
        run_seen_q <= hold_epoch_i;
        run_top_q <= hold_epoch_i;
        run_members_q <= {MAX_DIES{1'b0}};
        run_phases_q <= {KVR_NPHASE_W{1'b0}};
        run_off_q <= 1'b1;
        run_held_q <= 1'b0;
        run_go_q <= 1'b0;
        run_override_q <= 1'b0;
        run_act_valid_q <= 1'b0;
        run_active_q <= {KVR_NPHASE_W{1'b0}};
        run_miss_leader_q <= {MISS_W{1'b0}};
        run_pend_config_q <= 1'b0;
        run_pend_go_q <= 1'b0;
        run_pend_active_q <= 1'b0;
        run_pend_ack_q <= 1'b0;
        run_pend_claim_q <= 1'b0;
        run_pend_readd_q <= 1'b0;
      end

      // interval tick
      if (!running || tick) begin
        run_tick_q <= {TICK_W{1'b0}};
      end else begin
        run_tick_q <= run_tick_q + 1'b1;
      end
      if (deaf) begin
        run_off_q <= 1'b1;
      end

      // missed leader heartbeats and the claim window
      if (tick) begin
        if (run_miss_leader_q != MISS_LIMIT && !run_leader_q) begin
          run_miss_leader_q <= run_miss_leader_q + 1'b1;
        end
        if (run_candidate_q && run_window_q != 2'd2) begin
          run_window_q <= run_window_q + 1'b1;
        end
      end
      if (rx_other && rx_indexed && rx_from_leader && !run_leader_q) begin
        run_miss_leader_q <= {MISS_W{1'b0}};
      end

      // frame starts and the activation frame
      if (start_align_i) begin
        run_frame_num_q <= {KVR_FRAME_NUM_W{1'b0}};
      end else if (hold_load_i) begin
        run_frame_num_q <= hold_frame_i;
      end else if (frame_step) begin
        run_frame_num_q <= run_frame_num_q + 1'b1;
      end
      if (full_now) begin
        run_active_q <= {KVR_NPHASE_W{1'b0}};
        run_phases_q <= seq_full_phases_i;
      end
      if (override_now) begin
        run_override_q <= 1'b1;
      end
      if (cancel_now) begin
        run_held_q <= 1'b0;
        run_go_q <= 1'b0;
        run_pend_active_q <= 1'b0;
        run_pend_config_q <= 1'b0;
        run_pend_go_q <= 1'b0;
      end

      // switch, or the epoch of an overridden commit with the slots in force
      if (epoch_take) begin
        run_pend_readd_q <= 1'b0;
        run_epoch_q <= run_held_epoch_q;
        run_members_q <= run_held_members_q;
        run_off_q <= deaf;
        run_join_q <= 1'b0;
        if (!newer(run_seen_q, run_held_epoch_q)) begin
          run_seen_q <= run_held_epoch_q;
        end
      end
      if (switch_now) begin
        run_phases_q <= seq_next_phases_i;
        run_active_q <= run_held_active_q;
      end
      if (over_take) begin
        run_active_q <= {KVR_NPHASE_W{1'b0}};
      end
      if (fall_off) begin
        run_off_q <= 1'b1;
      end
      if (f_step) begin
        run_held_q <= 1'b0;
        run_go_q <= 1'b0;
        run_override_q <= 1'b0;
      end

      // epochs heard
      if (rx_other && rx_stamped && newer(rx_epoch, run_seen_q)) begin
        run_seen_q <= rx_epoch;
      end
      if (rx_other && (rx_stamped || rx_config || rx_active) && newer(rx_epoch, run_top_q)) begin
        run_top_q <= rx_epoch;
      end
      if (rx_other && (rx_claim || rx_ack) && newer(rx_pl_epoch, run_top_q)) begin
        run_top_q <= rx_pl_epoch;
      end

      // Back from deafness, the leader count starts again so the leader has
      // three intervals to be heard, and a follower asks for a commit with a
      // re-add ACK.
      if (hear_back) begin
        run_miss_leader_q <= {MISS_W{1'b0}};
      end
      if (hear_readd && !run_leader_q) begin
        run_pend_readd_q <= 1'b1;
      end

      // ACTIVE of a commit
      if (rx_cfg && rx_active) begin
        run_act_valid_q  <= 1'b1;
        run_act_epoch_q  <= rx_epoch;
        run_act_leader_q <= rx_index;
        run_act_count_q  <= rx_active_count;
        run_act_ontime_q <= rx_ontime;
      end

      // transmit register loads
      if (tx_load) begin
        if (run_pend_go_q) begin
          run_pend_go_q <= 1'b0;
        end else if (run_pend_active_q) begin
          run_pend_active_q <= 1'b0;
        end else if (run_pend_config_q) begin
          run_pend_config_q <= 1'b0;
        end else if (run_pend_ack_q) begin
          run_pend_ack_q <= 1'b0;
        end else if (run_pend_readd_q) begin
          run_pend_readd_q <= 1'b0;
        end else begin
          run_pend_claim_q <= 1'b0;
        end
      end

      // leadership
      if (act_answer) begin
        run_pend_claim_q <= 1'b1;
      end
      if (rx_other && rx_claim && run_candidate_q) begin
        run_window_q <= 2'd0;
      end
      if (act_follow) begin
        run_leader_q <= 1'b0;
        run_candidate_q <= 1'b0;
        run_leader_index_q <= rx_index;
        run_miss_leader_q <= {MISS_W{1'b0}};
        run_pend_claim_q <= 1'b0;
      end
      if (act_yield) begin
        run_pend_config_q <= 1'b0;
        run_pend_active_q <= 1'b0;
        run_pend_go_q <= 1'b0;
        if (held_own && !run_go_q) begin
          run_held_q <= 1'b0;
          run_override_q <= 1'b0;
        end
      end
      if (claim_due) begin
        run_pend_claim_q <= 1'b1;
      end
      if (rx_mine && rx_claim && !run_leader_q) begin
        run_candidate_q <= 1'b1;
        run_window_q <= 2'd0;
      end

      // The new leader marks the old one as missed, so its first commit
      // drops it.
      if (window_done) begin
        run_candidate_q <= 1'b0;
        run_leader_q <= 1'b1;
        run_miss_leader_q <= {MISS_W{1'b0}};
        run_leader_index_q <= start_index_i;
      end

      // configurations received
      if (act_accept) begin
        run_pend_ack_q   <= 1'b1;
        run_ack_epoch_q  <= rx_epoch;
        run_ack_leader_q <= rx_index;
        if (!hold_same) begin
          run_held_q <= 1'b1;
          run_go_q <= 1'b0;
          run_override_q <= 1'b0;
          run_held_epoch_q <= rx_epoch;
          run_held_leader_q <= rx_index;
          run_held_members_q <= rx_members;
          run_held_frame_q <= rx_frame;
          run_held_active_q <= run_act_count_q;
          run_held_ontime_q <= run_act_ontime_q;
          run_cfg_start_q <= 1'b1;
        end
        if (newer(rx_epoch, run_top_q)) begin
          run_top_q <= rx_epoch;
        end
      end
      if (act_go) begin
        run_go_q <= 1'b1;
      end

      // commits of the leader
      if (commit_begin) begin
        run_top_q <= commit_epoch;
        run_held_q <= 1'b1;
        run_go_q <= 1'b0;
        run_override_q <= 1'b0;
        run_held_epoch_q <= commit_epoch;
        run_held_leader_q <= start_index_i;
        run_held_members_q <= keep_members;
        run_held_frame_q <= commit_frame;
        run_held_active_q <= commit_active;
        run_held_ontime_q <= vloop_ontime_i;
        run_cfg_start_q <= 1'b1;
        run_pend_active_q <= 1'b1;
        run_pend_config_q <= 1'b1;
        run_pend_go_q <= 1'b0;
      end
      if (repeat_due) begin
        run_pend_active_q <= 1'b1;
        run_pend_config_q <= 1'b1;
      end
      if (go_ready) begin
        run_go_q <= 1'b1;
        run_pend_go_q <= 1'b1;
      end

      // dropped, a table that differs, our index in use, or unable to send
      if (leave) begin
        run_join_q <= 1'b1;
        run_leader_q <= 1'b0;
        run_candidate_q <= 1'b0;
        run_held_q <= 1'b0;
        run_go_q <= 1'b0;
        run_override_q <= 1'b0;
        run_pend_config_q <= 1'b0;
        run_pend_active_q <= 1'b0;
        run_pend_go_q <= 1'b0;
        run_pend_ack_q <= 1'b0;
        run_pend_claim_q <= 1'b0;
        run_pend_readd_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_align_prev_q <= 1'b0;
      run_f_match_q <= 1'b0;
    end else begin
      run_align_prev_q <= start_align_i;
      run_f_match_q <= run_frame_num_q + 1'b1 == run_held_frame_q;
    end
  end

  // TRANSMIT REGISTER
  // A request leaves before tx_done only in a cycle that delivers a frame,
  // because no other frame of ours can be on the line then.
  wire tx_withdraw = run_tx_req_q && (leave ||
      (act_yield && ((run_tx_type_q == KVR_FT_CONFIG) || (run_tx_type_q == KVR_FT_ACTIVE))) ||
      (act_follow && (run_tx_type_q == KVR_FT_LEADER_CLAIM)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_tx_req_q <= 1'b0;
      run_tx_type_q <= {KVR_FTYPE_W{1'b0}};
      run_tx_id_q <= {KVR_FID_W{1'b0}};
      run_tx_payload_q <= {KVR_PAYLOAD_W{1'b0}};
    end else if (run_tx_req_q) begin
      if (tx_done_i || tx_withdraw) begin
        run_tx_req_q <= 1'b0;
      end
    end else if (tx_load) begin
      run_tx_req_q <= 1'b1;
      if (run_pend_active_q && !run_pend_go_q) begin
        run_tx_type_q <= KVR_FT_ACTIVE;
        run_tx_id_q <= {start_index_i, run_held_epoch_q};
        run_tx_payload_q <= active_payload;
      end else if (run_pend_go_q || run_pend_config_q) begin
        run_tx_type_q <= KVR_FT_CONFIG;
        run_tx_id_q <= {start_index_i, run_held_epoch_q};
        run_tx_payload_q <= config_payload;
      end else if (run_pend_ack_q) begin
        run_tx_type_q <= KVR_FT_ACK;
        run_tx_id_q <= own_id;
        run_tx_payload_q <= {run_ack_epoch_q, run_ack_leader_q, {(KVR_PAYLOAD_W - 8) {1'b0}}};
      end else if (run_pend_readd_q) begin
        run_tx_type_q <= KVR_FT_ACK;
        run_tx_id_q <= own_id;
        run_tx_payload_q <= {run_epoch_q, run_leader_index_q, 1'b1, {(KVR_PAYLOAD_W - 9) {1'b0}}};
      end else begin
        run_tx_type_q <= KVR_FT_LEADER_CLAIM;
        run_tx_id_q <= own_id;
        run_tx_payload_q <= {run_top_q, {(KVR_PAYLOAD_W - KVR_EPOCH_W) {1'b0}}};
      end
    end
  end

  // OUTPUTS
  // Phases are tri-stated once deaf, from the frame start of an activation
  // frame without GO unless a full switch overrode its commit, and while a
  // newer epoch than ours has been heard. The frame start cycle itself is
  // cut here, because a phase at offset 0 turns on in it.
  wire phases_on = running && !run_off_q && !fall_off && !deaf && !newer(run_seen_q, run_epoch_q);

  assign tx_req_o = run_tx_req_q;
  assign tx_type_o = run_tx_type_q;
  assign tx_id_o = run_tx_id_q;
  assign tx_payload_o = run_tx_payload_q;
  assign run_join_o = run_join_q;
  assign run_leader_o = run_started_q ? run_leader_q : start_leader_i;
  assign enum_leader_index_o = run_leader_index_q;
  assign run_phases_o = run_started_q ? run_phases_q : start_phases_i;
  assign enum_active_mask_o = phases_on ? start_live_mask_i : {P{1'b0}};
  assign enum_epoch_o = run_epoch_q;
  assign enum_frame_num_o = run_frame_num_q;
  assign enum_run_o = st_run && !run_join_q;
  assign enum_cfg_start_o = run_cfg_start_q;
  assign enum_cfg_members_o = run_held_members_q;
  assign enum_cfg_switch_o = frame_f && run_go_q && !cancel_now && !overridden;
  assign enum_cfg_active_o = run_held_active_q;
  assign enum_cfg_leader_o = run_held_leader_q;
  assign enum_cfg_ontime_o = run_held_ontime_q;
  assign enum_active_count_o = run_active_q;
  assign enum_members_o = run_members_q;
  assign enum_commit_busy_o = commit_busy;
  assign run_pending_o = run_pending;
  assign run_active_o = running;
  assign run_leading_o = running && run_leader_q;
  assign run_missed_o = commit_missed;
  assign run_switch_o = switch_now;
  assign run_retry_o = act_mismatch;
  assign run_no_go_o = fall_off && hold_i;
  assign enum_cfg_cancel_o = shed_full;
  assign enum_shed_held_o = running && shed_held && !run_override_q;
  assign enum_exchange_o = run_leader_q && commit_own &&
      (!run_go_q || run_pend_go_q || config_queued);
  // A deaf leader releases SYNC, because a new leader may be elected while
  // it cannot hear the stack and the followers must see one pulse only.
  assign run_sync_off_o = running && run_leader_q && deaf;

endmodule
