// Join of a die into a running stack, on the joiner and on the leader.
module kvr_enum_join #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    join_state_i,
    old_index_valid_i,
    old_index_i,
    phase_en_i,
    share_absent_i,
    prot_phase_fault_i,
    entropy_i,
    announce_clear_i,
    announce_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    rx_own_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    tx_free_i,
    dpwm_frame_start_i,
    lock_locked_i,
    share_interval_i,
    seq_table_sum_i,
    seq_table_sent_i,
    run_active_i,
    run_leading_i,
    run_members_i,
    run_missed_i,
    run_index_i,
    run_epoch_i,
    run_frame_num_i,
    run_switch_i,
    run_switch_members_i,
    run_retry_i,
    run_no_go_i,
    hold_o,
    hold_load_o,
    hold_frame_o,
    hold_epoch_o,
    hold_leader_o,
    grant_index_o,
    grant_first_o,
    grant_live_o,
    join_done_o,
    join_member_o,
    enum_acquire_o,
    enum_joining_o,
    enum_table_send_o,
    enum_join_add_o,
    enum_join_index_o,
    enum_join_live_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"

  input wire clk;
  input wire rst_n;

  // DIE STATE
  input wire join_state_i;
  input wire old_index_valid_i;  // left RUN without a reset
  input wire [KVR_DIE_W-1:0] old_index_i;
  input wire [PHASES_PER_DIE-1:0] phase_en_i;
  input wire [PHASES_PER_DIE-1:0] share_absent_i;
  input wire [PHASES_PER_DIE-1:0] prot_phase_fault_i;
  input wire [20:0] entropy_i;  // nonce bits that identify the joiner
  input wire announce_clear_i;
  input wire announce_i;  // ANNOUNCE of the followed tag delivered

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  input wire rx_own_i;
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;
  input wire tx_free_i;  // start-up and run registers idle

  // TIMEBASE, LOCK AND SEQUENCER
  input wire dpwm_frame_start_i;
  input wire lock_locked_i;
  input wire [15:0] share_interval_i;
  input wire [KVR_TABLE_SUM_W-1:0] seq_table_sum_i;
  input wire seq_table_sent_i;

  // RUN
  input wire run_active_i;  // running member
  input wire run_leading_i;
  input wire [MAX_DIES-1:0] run_members_i;
  input wire run_missed_i;  // a member went a whole interval without heartbeat
  input wire [KVR_DIE_W-1:0] run_index_i;
  input wire [KVR_EPOCH_W-1:0] run_epoch_i;
  input wire [KVR_FRAME_NUM_W-1:0] run_frame_num_i;
  input wire run_switch_i;
  input wire [MAX_DIES-1:0] run_switch_members_i;
  input wire run_retry_i;  // CONFIG naming the joiner with another checksum
  input wire run_no_go_i;  // F passed without GO while holding the grant

  // JOINER
  output wire hold_o;
  output wire hold_load_o;
  output wire [KVR_FRAME_NUM_W-1:0] hold_frame_o;
  output wire [KVR_EPOCH_W-1:0] hold_epoch_o;
  output wire [KVR_DIE_W-1:0] hold_leader_o;
  output wire [KVR_DIE_W-1:0] grant_index_o;
  output wire [KVR_PHASE_W-1:0] grant_first_o;
  output wire [PHASES_PER_DIE-1:0] grant_live_o;
  output wire join_done_o;

  // LEADER
  output wire [MAX_DIES-1:0] join_member_o;  // reported joiner, kept in the next commit

  // LOCK AND SEQUENCER
  output wire enum_acquire_o;
  output wire enum_joining_o;
  output wire enum_table_send_o;
  output wire enum_join_add_o;
  output wire [KVR_DIE_W-1:0] enum_join_index_o;
  output wire [KVR_NPHASE_W-1:0] enum_join_live_o;

  localparam P = PHASES_PER_DIE;
  localparam NONCE_W = 28;  // JOIN id and payload
  localparam WAIT_W = 26;
  localparam SPAN_W = 10;  // cycles within a frame
  localparam [SPAN_W-1:0] GUARD = 10'd32;  // cycles kept clear of a frame start
  localparam SETTLE_W = 5;
  localparam LIMIT_W = 21;  // grant run out without TABLE or the granting leader's CONFIG
  localparam ABANDON_W = 22;  // twice the grant limit, so a held index is never granted again

  // NONCE BITS
  localparam SEL_BIT = 0;  // 0 asks for frame number [7:0], 1 for [15:8]
  localparam TRY_LSB = 1;  // attempt count, so a late GRANT is told apart
  localparam NONCE_ID_LSB = 3;  // bits that identify the joiner

  // JOINER STEPS
  localparam [2:0] JN_IDLE = 3'd0;
  localparam [2:0] JN_WAIT = 3'd1;
  localparam [2:0] JN_LOW = 3'd2;
  localparam [2:0] JN_HIGH = 3'd3;
  localparam [2:0] JN_HOLD = 3'd4;

  // LEADER STEPS
  localparam [2:0] LD_IDLE = 3'd0;
  localparam [2:0] LD_GRANT = 3'd1;
  localparam [2:0] LD_TABLE = 3'd2;
  localparam [2:0] LD_REPORT = 3'd3;
  localparam [2:0] LD_READY = 3'd4;

  // TABLE LAYOUT, first global phase of every index that owns entries
  reg [MAX_DIES-1:0] map_owned_q;
  reg [MAX_DIES*KVR_PHASE_W-1:0] map_first_q;
  reg [KVR_NPHASE_W-1:0] map_length_q;

  // JOINER
  reg [2:0] jn_step_q;
  reg [NONCE_W-1:0] jn_nonce_q;
  reg jn_sent_q;  // JOIN of this nonce delivered
  reg [WAIT_W-1:0] jn_timer_q;
  reg jn_waited_q;
  reg [KVR_FRAME_NUM_W-1:0] jn_count_q;  // frame starts while joining
  reg [KVR_FRAME_NUM_W-1:0] jn_ref_q;  // count at the last JOIN delivery
  reg [7:0] jn_low_q;  // leader frame number less count, low byte
  reg [KVR_FRAME_NUM_W-1:0] jn_offset_q;  // leader frame number less count
  reg [KVR_DIE_W-1:0] jn_index_q;
  reg [KVR_PHASE_W-1:0] jn_first_q;
  reg [KVR_DIE_W-1:0] jn_leader_q;
  reg [KVR_EPOCH_W-1:0] jn_epoch_q;
  reg [P-1:0] jn_live_q;
  reg jn_old_valid_q;
  reg [KVR_DIE_W-1:0] jn_old_index_q;
  reg jn_table_q;  // last TABLE entry seen, REPORT to follow
  reg [SETTLE_W-1:0] jn_settle_q;
  reg [KVR_EPOCH_W-1:0] jn_table_epoch_q;
  reg [LIMIT_W-1:0] jn_limit_q;
  reg jn_load_q;
  reg jn_done_q;
  reg jn_state_prev_q;

  // LEADER
  reg [2:0] ld_step_q;
  reg [NONCE_W-1:0] ld_nonce_q;
  reg [KVR_DIE_W-1:0] ld_index_q;
  reg [KVR_PHASE_W-1:0] ld_first_q;
  reg [P-1:0] ld_live_q;
  reg ld_new_q;  // index owns no entries yet
  reg [KVR_FRAME_NUM_W-1:0] ld_ref_q;  // frame number at the JOIN delivery
  reg [KVR_TABLE_SUM_W-1:0] ld_sum_q;
  reg [ABANDON_W-1:0] ld_limit_q;
  reg ld_add_q;
  reg ld_send_q;
  reg ld_send_next_q;
  reg [SPAN_W-1:0] ld_since_q;  // cycles since the last frame start
  reg [SPAN_W-1:0] ld_period_q;  // length of the last frame

  // LAST JOIN HEARD FROM ANOTHER DIE, for id collisions
  reg heard_valid_q;  // heard within the last interval
  reg [7:0] heard_id_q;
  reg [19:0] heard_upper_q;  // nonce[27:8]
  reg [WAIT_W-1:0] heard_age_q;

  // TRANSMIT
  reg pend_join_q;
  reg pend_grant_q;
  reg pend_report_q;
  reg tx_req_q;
  reg [KVR_FTYPE_W-1:0] tx_type_q;
  reg [KVR_FID_W-1:0] tx_id_q;
  reg [KVR_PAYLOAD_W-1:0] tx_payload_q;

  // RECEIVED FRAME
  wire rx_other = rx_valid_i && !rx_own_i;
  wire rx_mine = rx_valid_i && rx_own_i;
  wire rx_join = rx_type_i == KVR_FT_JOIN;
  wire rx_grant = rx_type_i == KVR_FT_GRANT;
  wire rx_table = rx_type_i == KVR_FT_TABLE;
  wire rx_report = rx_type_i == KVR_FT_REPORT;
  wire [KVR_DIE_W-1:0] rx_index = rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W];
  wire [KVR_EPOCH_W-1:0] rx_epoch = rx_id_i[KVR_EPOCH_W-1:0];
  wire [NONCE_W-1:0] rx_nonce = {rx_payload_i[19:0], rx_id_i};
  wire [P-1:0] rx_join_live = rx_payload_i[KVR_PL_JOIN_LIVE_LSB+:P];
  wire rx_ask_valid = rx_payload_i[19];  // nonce[27], old index follows
  wire [KVR_DIE_W-1:0] rx_ask_index = rx_payload_i[16+:KVR_DIE_W];
  wire [7:0] rx_grant_nonce = rx_payload_i[KVR_PL_GRANT_NONCE_LSB+:8];
  wire [KVR_DIE_W-1:0] rx_grant_index = rx_payload_i[KVR_PL_GRANT_INDEX_LSB+:KVR_DIE_W];
  wire [KVR_PHASE_W-1:0] rx_grant_first = rx_payload_i[KVR_PL_GRANT_FIRST_LSB+:KVR_PHASE_W];
  wire [7:0] rx_grant_byte = rx_payload_i[7:0];
  wire [KVR_PHASE_W-1:0] rx_table_phase = rx_payload_i[KVR_PL_TABLE_PHASE_LSB+:KVR_PHASE_W];
  wire rx_table_last = rx_payload_i[KVR_PL_TABLE_LAST];
  wire [KVR_TABLE_SUM_W-1:0] rx_report_sum = rx_payload_i[KVR_PL_REPORT_SUM_LSB+:KVR_TABLE_SUM_W];
  wire [31:0] rx_index_wide = {{(32 - KVR_DIE_W) {1'b0}}, rx_index};

  // LIVE PHASES
  wire [P-1:0] live_now = phase_en_i & ~share_absent_i & ~prot_phase_fault_i;
  reg [KVR_NPHASE_W-1:0] ld_live_count;
  integer phase;
  always @* begin
    ld_live_count = {KVR_NPHASE_W{1'b0}};
    for (phase = 0; phase < P; phase = phase + 1) begin
      ld_live_count = ld_live_count + {{(KVR_NPHASE_W - 1) {1'b0}}, ld_live_q[phase]};
    end
  end

  // TIMER LIMITS, in SHARE_INTERVAL units of 256 cycles
  wire share_on = share_interval_i != 16'd0;
  wire [WAIT_W-1:0] one_interval = {2'b00, share_interval_i, 8'h00};
  wire [WAIT_W-1:0] three_intervals = {1'b0, share_interval_i, 9'h000} + one_interval;

  // JOINER DECISIONS
  wire jn_active = jn_step_q != JN_IDLE;
  wire jn_enter = join_state_i && !jn_state_prev_q;
  wire jn_asking = (jn_step_q == JN_LOW) || (jn_step_q == JN_HIGH);
  wire jn_hold = jn_step_q == JN_HOLD;
  wire jn_ready = (jn_step_q == JN_WAIT) && share_on && lock_locked_i &&
      (jn_waited_q || jn_timer_q >= three_intervals);
  wire join_queued = pend_join_q || (tx_req_q && (tx_type_q == KVR_FT_JOIN));
  wire jn_retry = jn_asking && share_on && !join_queued && (jn_timer_q >= one_interval);

  // A JOIN of another die with our id, heard now or within the last
  // interval, means a GRANT with that id may answer the other joiner, so we
  // draw a new nonce.
  wire [7:0] jn_id = jn_nonce_q[7:0];
  wire jn_clash = jn_asking &&
      ((rx_other && rx_join && (rx_id_i == jn_id)) || (heard_valid_q && (heard_id_q == jn_id)));
  wire jn_lock_lost = jn_asking && !lock_locked_i;
  wire grant_mine = rx_other && rx_grant && jn_sent_q && (rx_grant_nonce == jn_nonce_q[7:0]);
  wire grant_low = grant_mine && (jn_step_q == JN_LOW);
  wire grant_high_same = (rx_grant_index == jn_index_q) && (rx_index == jn_leader_q);
  wire grant_high = grant_mine && (jn_step_q == JN_HIGH) && grant_high_same;
  wire grant_other = grant_mine && (jn_step_q == JN_HIGH) && !grant_high_same;
  wire jn_high_late = jn_retry && (jn_step_q == JN_HIGH);  // second GRANT missing, ask from the first
  wire jn_restart = (jn_hold && (run_retry_i || (jn_limit_q == {LIMIT_W{1'b1}}))) ||
      grant_other || jn_high_late;
  wire jn_switched = jn_hold && run_switch_i;
  wire jn_leader_config = (rx_type_i == KVR_FT_CONFIG) && (rx_index == jn_leader_q);

  // The leader's frame number at the second JOIN delivery is the GRANT byte
  // above the low byte known from the first, and the count since then is
  // added.
  wire [KVR_FRAME_NUM_W-1:0] leader_at_ref = {rx_grant_byte, jn_ref_q[7:0] + jn_low_q};
  wire [KVR_FRAME_NUM_W-1:0] count_next = jn_count_q + {15'd0, dpwm_frame_start_i};

  // LEADER DECISIONS
  // A JOIN whose delivery lies within GUARD cycles of a frame start is left
  // unanswered, because the joiner could place it in the neighbouring frame.
  wire guard_ok = (ld_since_q >= GUARD) && ({1'b0, ld_since_q} + {1'b0, GUARD} < {1'b0, ld_period_q});
  wire [MAX_DIES-1:0] free = ~run_members_i;
  reg [KVR_DIE_W-1:0] lowest_free;
  integer die;
  always @* begin
    lowest_free = {KVR_DIE_W{1'b0}};
    for (die = MAX_DIES - 1; die >= 0; die = die - 1) begin
      if (free[die]) begin
        lowest_free = die[KVR_DIE_W-1:0];
      end
    end
  end
  wire [MAX_DIES-1:0] ask_bit = {{(MAX_DIES - 1) {1'b0}}, 1'b1} << rx_ask_index;
  wire [31:0] ask_wide = {{(32 - KVR_DIE_W) {1'b0}}, rx_ask_index};
  wire ask_ok = rx_ask_valid && (ask_wide < MAX_DIES) && |(free & ask_bit);
  wire [KVR_DIE_W-1:0] pick = ask_ok ? rx_ask_index : lowest_free;
  wire [MAX_DIES-1:0] pick_bit = {{(MAX_DIES - 1) {1'b0}}, 1'b1} << pick;
  wire pick_owned = |(map_owned_q & pick_bit);
  reg [KVR_PHASE_W-1:0] pick_first;
  always @* begin
    pick_first = map_length_q[KVR_PHASE_W-1:0];
    for (die = 0; die < MAX_DIES; die = die + 1) begin
      if (pick_bit[die] && map_owned_q[die]) begin
        pick_first = map_first_q[die*KVR_PHASE_W+:KVR_PHASE_W];
      end
    end
  end
  wire [MAX_DIES-1:0] ld_bit = {{(MAX_DIES - 1) {1'b0}}, 1'b1} << ld_index_q;
  wire ld_same = (ld_step_q != LD_IDLE) &&
      (rx_nonce[NONCE_W-1:NONCE_ID_LSB] == ld_nonce_q[NONCE_W-1:NONCE_ID_LSB]);
  // JOIN id collisions. A JOIN whose id was heard from another nonce in
  // this interval is not answered, and a join not yet granted twice is
  // given up when another nonce sends its id.
  wire rx_upper_other = rx_payload_i[19:0] != heard_upper_q;
  wire id_clash = rx_other && rx_join && heard_valid_q && (rx_id_i == heard_id_q) && rx_upper_other;
  wire ld_collide = rx_other && rx_join && (ld_step_q == LD_GRANT) &&
      (rx_id_i == ld_nonce_q[7:0]) && (rx_payload_i[19:0] != ld_nonce_q[NONCE_W-1:8]);
  wire join_heard = rx_other && rx_join && run_leading_i && guard_ok && !id_clash;
  wire ld_accept = join_heard && !ld_same && !rx_nonce[SEL_BIT] && (ld_step_q == LD_IDLE) &&
      |free && !run_missed_i;
  wire ld_again = join_heard && ld_same;
  wire own_grant = rx_mine && rx_grant && (ld_step_q != LD_IDLE) &&
      (rx_grant_nonce == ld_nonce_q[7:0]) && rx_grant_nonce[SEL_BIT];
  wire ld_report = rx_other && rx_report && (rx_index == ld_index_q) &&
      ((ld_step_q == LD_REPORT) || (ld_step_q == LD_READY));
  wire ld_void = (ld_step_q == LD_READY) && (seq_table_sum_i != ld_sum_q);
  wire ld_finish = (ld_step_q != LD_IDLE) && run_switch_i && |(run_switch_members_i & ld_bit);
  // Before the second GRANT no die holds the grant, so a joiner that went
  // quiet for two intervals is given up early. It may have drawn a new nonce.
  wire ld_grant_late = (ld_step_q == LD_GRANT) &&
      ({3'b000, ld_limit_q[ABANDON_W-1:9]} >= share_interval_i);
  wire ld_abandon = (ld_step_q != LD_IDLE) &&
      (!run_leading_i || (ld_limit_q == {ABANDON_W{1'b1}}) || ld_collide || ld_grant_late);

  // The leader restarts its limit on every frame that restarts the joiner's,
  // and on the joiner's own JOIN and REPORT, so its limit ends later.
  wire ld_progress = rx_valid_i && ((rx_join && ld_same) || rx_table ||
      (rx_type_i == KVR_FT_CONFIG) || (rx_report && (rx_index == ld_index_q))) || own_grant;

  // TRANSMIT CONTENTS
  wire [KVR_FRAME_NUM_W-1:0] ref_frame = ld_ref_q;
  wire [7:0] grant_byte = ld_nonce_q[SEL_BIT] ? ref_frame[15:8] : ref_frame[7:0];
  wire [3:0] jn_live_nibble = {{(4 - P) {1'b0}}, jn_live_q};
  wire [KVR_PAYLOAD_W-1:0] join_payload = {jn_live_nibble, jn_nonce_q[NONCE_W-1:8]};
  wire [KVR_PAYLOAD_W-1:0] grant_payload = {ld_nonce_q[7:0], ld_index_q, ld_first_q, grant_byte};
  wire [KVR_PAYLOAD_W-1:0] report_payload = {seq_table_sum_i, jn_live_nibble, 12'h000};
  wire tx_load = !tx_req_q && tx_free_i && !rx_valid_i &&
      (pend_grant_q || pend_report_q || pend_join_q);

  // TABLE LAYOUT
  // Every die learns where each index's entries start, from the
  // announcements at start-up and from every TABLE pass, so whichever die
  // leads can grant an index with its first global phase. Only a joiner
  // starts its layout again at entry 0, because a running die also takes
  // single entry writes, and no entry of a running stack changes owner.
  wire table_taken = rx_valid_i && rx_table && (run_active_i || jn_hold);
  wire [KVR_PHASE_W-1:0] announce_first = rx_payload_i[23:19];
  wire [KVR_NPHASE_W-1:0] announce_end = {1'b0, announce_first} +
      {{(KVR_NPHASE_W - 3) {1'b0}}, rx_payload_i[18:16]};

  integer entry;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_owned_q  <= {MAX_DIES{1'b0}};
      map_first_q  <= {MAX_DIES * KVR_PHASE_W{1'b0}};
      map_length_q <= {KVR_NPHASE_W{1'b0}};
    end else if (announce_clear_i) begin
      map_owned_q  <= {MAX_DIES{1'b0}};
      map_length_q <= {KVR_NPHASE_W{1'b0}};
    end else if (announce_i) begin
      for (entry = 0; entry < MAX_DIES; entry = entry + 1) begin
        if (rx_index_wide == entry) begin
          map_owned_q[entry] <= 1'b1;
          map_first_q[entry*KVR_PHASE_W+:KVR_PHASE_W] <= announce_first;
        end else if (announce_first == {KVR_PHASE_W{1'b0}}) begin
          map_owned_q[entry] <= 1'b0;
        end
      end
      if (announce_end > map_length_q || announce_first == {KVR_PHASE_W{1'b0}}) begin
        map_length_q <= announce_end;
      end
    end else if (table_taken) begin
      for (entry = 0; entry < MAX_DIES; entry = entry + 1) begin
        if (rx_index_wide == entry) begin
          if (rx_table_phase == {KVR_PHASE_W{1'b0}} || !map_owned_q[entry]) begin
            map_first_q[entry*KVR_PHASE_W+:KVR_PHASE_W] <= rx_table_phase;
          end
          map_owned_q[entry] <= 1'b1;
        end else if (rx_table_phase == {KVR_PHASE_W{1'b0}} && jn_hold) begin
          map_owned_q[entry] <= 1'b0;
        end
      end
      if (rx_table_last) begin
        map_length_q <= {1'b0, rx_table_phase} + 1'b1;
      end
    end
  end

  // JOINER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jn_step_q <= JN_IDLE;
      jn_nonce_q <= {NONCE_W{1'b0}};
      jn_sent_q <= 1'b0;
      jn_timer_q <= {WAIT_W{1'b0}};
      jn_waited_q <= 1'b0;
      jn_count_q <= {KVR_FRAME_NUM_W{1'b0}};
      jn_ref_q <= {KVR_FRAME_NUM_W{1'b0}};
      jn_low_q <= 8'h00;
      jn_offset_q <= {KVR_FRAME_NUM_W{1'b0}};
      jn_index_q <= {KVR_DIE_W{1'b0}};
      jn_first_q <= {KVR_PHASE_W{1'b0}};
      jn_leader_q <= {KVR_DIE_W{1'b0}};
      jn_epoch_q <= {KVR_EPOCH_W{1'b0}};
      jn_live_q <= {P{1'b0}};
      jn_old_valid_q <= 1'b0;
      jn_old_index_q <= {KVR_DIE_W{1'b0}};
      jn_table_q <= 1'b0;
      jn_settle_q <= {SETTLE_W{1'b0}};
      jn_table_epoch_q <= {KVR_EPOCH_W{1'b0}};
      jn_limit_q <= {LIMIT_W{1'b0}};
      jn_load_q <= 1'b0;
      jn_done_q <= 1'b0;
      jn_state_prev_q <= 1'b0;
      pend_join_q <= 1'b0;
      pend_report_q <= 1'b0;
    end else begin
      jn_state_prev_q <= join_state_i;
      jn_load_q <= 1'b0;
      jn_done_q <= 1'b0;

      // timers and the frame count
      if (jn_active && jn_timer_q != {WAIT_W{1'b1}}) begin
        jn_timer_q <= jn_timer_q + 1'b1;
      end
      if (dpwm_frame_start_i) begin
        jn_count_q <= jn_count_q + 1'b1;
      end
      if (!jn_hold || rx_valid_i && (rx_table || jn_leader_config)) begin
        jn_limit_q <= {LIMIT_W{1'b0}};
      end else if (jn_limit_q != {LIMIT_W{1'b1}}) begin
        jn_limit_q <= jn_limit_q + 1'b1;
      end
      if (old_index_valid_i) begin
        jn_old_valid_q <= 1'b1;
        jn_old_index_q <= old_index_i;
      end

      // entry, and a fresh nonce for every join
      if (jn_enter) begin
        jn_step_q <= JN_WAIT;
        jn_timer_q <= {WAIT_W{1'b0}};
        jn_waited_q <= 1'b0;
        jn_nonce_q[NONCE_W-1:NONCE_ID_LSB] <= {
          jn_old_valid_q || old_index_valid_i,
          old_index_valid_i ? old_index_i : jn_old_index_q,
          entropy_i
        };
        jn_nonce_q[NONCE_ID_LSB-1:0] <= {(NONCE_ID_LSB) {1'b0}};
      end
      if (jn_ready) begin
        jn_step_q <= JN_LOW;
        jn_live_q <= live_now;
        jn_nonce_q[SEL_BIT] <= 1'b0;
        jn_sent_q <= 1'b0;
        jn_timer_q <= {WAIT_W{1'b0}};
        pend_join_q <= 1'b1;
      end
      if (jn_retry) begin
        jn_nonce_q[TRY_LSB+:2] <= jn_nonce_q[TRY_LSB+:2] + 1'b1;
        jn_sent_q <= 1'b0;
        jn_timer_q <= {WAIT_W{1'b0}};
        pend_join_q <= 1'b1;
      end
      if (tx_load && !pend_grant_q && !pend_report_q) begin
        pend_join_q <= 1'b0;
      end

      // own JOIN delivered, the reference for the frame number
      if (rx_mine && rx_join && jn_asking && (rx_id_i == jn_id)) begin
        jn_sent_q <= 1'b1;
        jn_ref_q  <= jn_count_q;
      end

      // grants
      if (grant_low) begin
        jn_step_q <= JN_HIGH;
        jn_index_q <= rx_grant_index;
        jn_first_q <= rx_grant_first;
        jn_leader_q <= rx_index;
        jn_low_q <= rx_grant_byte - jn_ref_q[7:0];
        jn_nonce_q[SEL_BIT] <= 1'b1;
        jn_sent_q <= 1'b0;
        jn_timer_q <= {WAIT_W{1'b0}};
        pend_join_q <= 1'b1;
      end
      if (grant_high) begin
        jn_step_q <= JN_HOLD;
        jn_epoch_q <= rx_epoch;
        jn_offset_q <= leader_at_ref - jn_ref_q;
        jn_load_q <= 1'b1;
        jn_table_q <= 1'b0;
        jn_old_valid_q <= 1'b1;
        jn_old_index_q <= jn_index_q;
      end

      // table and report
      if (jn_hold && rx_valid_i && rx_table && rx_table_last) begin
        jn_table_q <= 1'b1;
        jn_settle_q <= {SETTLE_W{1'b0}};
        jn_table_epoch_q <= rx_epoch;
      end else if (jn_table_q && jn_settle_q != {SETTLE_W{1'b1}}) begin
        jn_settle_q <= jn_settle_q + 1'b1;
      end
      if (jn_table_q && jn_settle_q == {SETTLE_W{1'b1}} && lock_locked_i) begin
        jn_table_q <= 1'b0;
        pend_report_q <= 1'b1;
      end
      if (tx_load && !pend_grant_q && pend_report_q) begin
        pend_report_q <= 1'b0;
      end

      // restart, lock lost or the join done
      if (jn_restart) begin
        jn_step_q <= JN_LOW;
        jn_nonce_q[SEL_BIT] <= 1'b0;
        jn_nonce_q[TRY_LSB+:2] <= jn_nonce_q[TRY_LSB+:2] + 1'b1;
        jn_sent_q <= 1'b0;
        jn_timer_q <= {WAIT_W{1'b0}};
        jn_table_q <= 1'b0;
        pend_join_q <= 1'b1;
        pend_report_q <= 1'b0;
      end
      if (jn_clash) begin
        jn_step_q <= JN_LOW;
        jn_nonce_q[NONCE_ID_LSB+:21] <= entropy_i;
        jn_nonce_q[NONCE_ID_LSB-1:0] <= {(NONCE_ID_LSB) {1'b0}};
        jn_sent_q <= 1'b0;
        jn_timer_q <= {WAIT_W{1'b0}};
        pend_join_q <= 1'b1;
      end
      // Our index became a member without us, so we wait for its drop and
      // ask for it again under a new nonce.
      if (jn_hold && run_no_go_i) begin
        jn_step_q <= JN_WAIT;
        jn_timer_q <= {WAIT_W{1'b0}};
        jn_waited_q <= 1'b0;
        jn_nonce_q[NONCE_W-1:NONCE_W-4] <= {1'b1, jn_index_q};
        jn_table_q <= 1'b0;
        pend_report_q <= 1'b0;
      end
      if (jn_lock_lost) begin
        jn_step_q   <= JN_WAIT;
        jn_waited_q <= 1'b1;
        pend_join_q <= 1'b0;
      end
      if (jn_switched) begin
        jn_step_q <= JN_IDLE;
        jn_done_q <= 1'b1;
        jn_table_q <= 1'b0;
        pend_report_q <= 1'b0;
      end
      if (!join_state_i && !jn_hold) begin
        jn_step_q   <= JN_IDLE;
        pend_join_q <= 1'b0;
      end
    end
  end

  // LEADER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_step_q <= LD_IDLE;
      ld_nonce_q <= {NONCE_W{1'b0}};
      ld_index_q <= {KVR_DIE_W{1'b0}};
      ld_first_q <= {KVR_PHASE_W{1'b0}};
      ld_live_q <= {P{1'b0}};
      ld_new_q <= 1'b0;
      ld_ref_q <= {KVR_FRAME_NUM_W{1'b0}};
      ld_sum_q <= {KVR_TABLE_SUM_W{1'b0}};
      ld_limit_q <= {ABANDON_W{1'b0}};
      ld_add_q <= 1'b0;
      ld_send_q <= 1'b0;
      ld_send_next_q <= 1'b0;
      ld_since_q <= {SPAN_W{1'b0}};
      ld_period_q <= {SPAN_W{1'b0}};
      pend_grant_q <= 1'b0;
    end else begin
      ld_add_q <= 1'b0;
      ld_send_q <= ld_send_next_q;
      ld_send_next_q <= 1'b0;

      // frame phase for the guard
      if (dpwm_frame_start_i) begin
        ld_since_q  <= {SPAN_W{1'b0}};
        ld_period_q <= ld_since_q + 1'b1;
      end else if (ld_since_q != {SPAN_W{1'b1}}) begin
        ld_since_q <= ld_since_q + 1'b1;
      end

      if (ld_step_q == LD_IDLE || ld_progress) begin
        ld_limit_q <= {ABANDON_W{1'b0}};
      end else if (ld_limit_q != {ABANDON_W{1'b1}}) begin
        ld_limit_q <= ld_limit_q + 1'b1;
      end

      // JOIN answered with a GRANT
      if (ld_accept) begin
        ld_step_q  <= LD_GRANT;
        ld_index_q <= pick;
        ld_first_q <= pick_first;
        ld_new_q   <= !pick_owned;
        ld_live_q  <= rx_join_live;
      end
      if (ld_accept || ld_again) begin
        ld_nonce_q <= rx_nonce;
        ld_ref_q <= run_frame_num_i;
        pend_grant_q <= 1'b1;
        if (ld_again && !rx_nonce[SEL_BIT] && ld_step_q != LD_GRANT) begin
          ld_step_q <= LD_GRANT;
        end
      end
      if (tx_load && pend_grant_q) begin
        pend_grant_q <= 1'b0;
      end

      // The second GRANT is delivered, so the joiner holds its grant and
      // takes TABLE. A die new to the stack has its entries appended first.
      if (own_grant) begin
        ld_step_q <= LD_TABLE;
        ld_add_q <= ld_new_q;
        ld_new_q <= 1'b0;
        ld_send_next_q <= 1'b1;
      end
      if (seq_table_sent_i && ld_step_q == LD_TABLE && !ld_send_q && !ld_send_next_q) begin
        ld_step_q <= LD_REPORT;
      end

      // REPORT checked against our own table
      if (ld_report) begin
        if (rx_report_sum == seq_table_sum_i) begin
          ld_step_q <= LD_READY;
          ld_sum_q  <= rx_report_sum;
        end else begin
          ld_step_q <= LD_TABLE;
          ld_send_next_q <= 1'b1;
        end
      end
      if (ld_void && !ld_report) begin
        ld_step_q <= LD_TABLE;
        ld_send_next_q <= 1'b1;
      end

      if (ld_finish || ld_abandon) begin
        ld_step_q <= LD_IDLE;
        pend_grant_q <= 1'b0;
        ld_send_next_q <= 1'b0;
      end
    end
  end

  // LAST JOIN HEARD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard_valid_q <= 1'b0;
      heard_id_q <= 8'h00;
      heard_upper_q <= 20'h00000;
      heard_age_q <= {WAIT_W{1'b0}};
    end else if (rx_other && rx_join) begin
      heard_valid_q <= 1'b1;
      heard_id_q <= rx_id_i;
      heard_upper_q <= rx_payload_i[19:0];
      heard_age_q <= {WAIT_W{1'b0}};
    end else if (heard_valid_q) begin
      heard_age_q <= heard_age_q + 1'b1;
      if (heard_age_q >= one_interval) begin
        heard_valid_q <= 1'b0;
      end
    end
  end

  // TRANSMIT REGISTER
  // Join frames are never withdrawn. A GRANT of a stale JOIN carries the
  // old attempt count, and the joiner ignores it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_req_q <= 1'b0;
      tx_type_q <= {KVR_FTYPE_W{1'b0}};
      tx_id_q <= {KVR_FID_W{1'b0}};
      tx_payload_q <= {KVR_PAYLOAD_W{1'b0}};
    end else if (tx_req_q) begin
      if (tx_done_i) begin
        tx_req_q <= 1'b0;
      end
    end else if (tx_load) begin
      tx_req_q <= 1'b1;
      if (pend_grant_q) begin
        tx_type_q <= KVR_FT_GRANT;
        tx_id_q <= {run_index_i, run_epoch_i};
        tx_payload_q <= grant_payload;
      end else if (pend_report_q) begin
        tx_type_q <= KVR_FT_REPORT;
        tx_id_q <= {jn_index_q, jn_table_epoch_q};
        tx_payload_q <= report_payload;
      end else begin
        tx_type_q <= KVR_FT_JOIN;
        tx_id_q <= jn_nonce_q[7:0];
        tx_payload_q <= join_payload;
      end
    end
  end

  // OUTPUTS
  assign tx_req_o = tx_req_q;
  assign tx_type_o = tx_type_q;
  assign tx_id_o = tx_id_q;
  assign tx_payload_o = tx_payload_q;
  assign hold_o = jn_hold;
  assign hold_load_o = jn_load_q;
  assign hold_frame_o = count_next + jn_offset_q;
  assign hold_epoch_o = jn_epoch_q;
  assign hold_leader_o = jn_leader_q;
  assign grant_index_o = jn_index_q;
  assign grant_first_o = jn_first_q;
  assign grant_live_o = jn_live_q;
  assign join_done_o = jn_done_q;
  assign join_member_o = (ld_step_q == LD_READY) ? ld_bit : {MAX_DIES{1'b0}};
  // A joiner from start-up enters RUN a cycle after its switch, and acquire
  // is held for that cycle, because the lock unit clears its lock and trim
  // in a cycle with neither acquire nor SYNC enabled.
  assign enum_acquire_o = jn_active || (jn_done_q && join_state_i);
  assign enum_joining_o = jn_hold;
  assign enum_table_send_o = ld_send_q;
  assign enum_join_add_o = ld_add_q;
  assign enum_join_index_o = ld_index_q;
  assign enum_join_live_o = ld_live_count;

endmodule
