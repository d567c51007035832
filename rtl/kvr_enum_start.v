// Start-up of the die state, from reset to RUN or JOIN.
module kvr_enum_start #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8,
    parameter [22:0] LISTEN_CYCLES = 23'd36864,
    parameter [22:0] RING_QUIET_CYCLES = 23'd16384,
    parameter [22:0] FOLLOW_QUIET_CYCLES = 23'd65536,
    parameter [22:0] CHARGE_QUIET_CYCLES = 23'd4194304,
    parameter BACKOFF_W = 8,
    parameter BACKOFF_SHIFT = 3,  // backoff unit of 8 cycles
    parameter CLOSE_W = 11,  // close wait of 0 to 2,047 cycles
    parameter [9:0] GUARD_QUIET_CYCLES = 10'd1023  // ENUM to charge start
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
    enum_frame_align_o,
    seq_charge_start_o,
    seq_charge_abort_o,
    seq_done_i,
    seq_phases_i,
    enum_state_o,
    enum_index_o,
    enum_index_valid_o,
    enum_leader_o,
    enum_dies_o,
    enum_phases_o,
    enum_first_phase_o,
    enum_live_mask_o,
    enum_softstart_o,
    entropy_o,
    announce_o,
    announce_clear_o,
    join_done_i,
    join_index_i,
    join_first_i,
    join_live_i,
    join_dies_i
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
  output wire enum_frame_align_o;
  output wire seq_charge_start_o;
  output wire seq_charge_abort_o;  // CHARGE or START left for anything but RUN
  input wire seq_done_i;  // permutation ready
  input wire [KVR_NPHASE_W-1:0] seq_phases_i;  // present phases M, with seq_done_i

  // DIE STATE
  output wire [KVR_STATE_W-1:0] enum_state_o;
  output wire [KVR_DIE_W-1:0] enum_index_o;
  output wire enum_index_valid_o;
  output wire enum_leader_o;
  output wire [KVR_NDIE_W-1:0] enum_dies_o;  // D
  output wire [KVR_NPHASE_W-1:0] enum_phases_o;  // N
  output wire [KVR_PHASE_W-1:0] enum_first_phase_o;
  output wire [PHASES_PER_DIE-1:0] enum_live_mask_o;
  output wire enum_softstart_o;

  // JOIN
  output wire [20:0] entropy_o;  // joiner nonce
  output wire announce_o;  // ANNOUNCE of the followed tag, own included
  output wire announce_clear_o;  // tag dropped or changed
  input wire join_done_i;
  input wire [KVR_DIE_W-1:0] join_index_i;
  input wire [KVR_PHASE_W-1:0] join_first_i;
  input wire [PHASES_PER_DIE-1:0] join_live_i;
  input wire [KVR_NDIE_W-1:0] join_dies_i;


  localparam P = PHASES_PER_DIE;
  localparam TAG_W = 12;
  localparam COUNT_W = 3;  // live phases of one die, 0 to 4
  localparam TIMER_W = 23;
  localparam HOP_W = BACKOFF_W + BACKOFF_SHIFT;  // token hold of 0 to 255 times 8 cycles
  localparam GUARD_W = 10;
  localparam [31:0] DIES_LIMIT_WIDE = MAX_DIES;
  localparam [KVR_NDIE_W-1:0] DIES_LIMIT = DIES_LIMIT_WIDE[KVR_NDIE_W-1:0];

  // PAYLOAD FIELDS
  localparam PL_PHASE_LSB = 19;  // ANNOUNCE first global phase
  localparam PL_COUNT_LSB = 16;  // ANNOUNCE live count
  localparam PL_DIES_LSB = 20;  // ENUM, START and token die count
  localparam PL_PHASES_LSB = 14;  // ENUM, START and token phase count
  localparam PL_TOKEN_NONCE_W = 14;  // token nonce[21:8]

  // STATE
  reg [KVR_STATE_W-1:0] enum_state_q;
  reg enum_leader_q;
  reg [TAG_W-1:0] enum_tag_q;  // tag of the starter followed
  reg [KVR_NONCE_W-1:0] enum_nonce_q;
  reg [KVR_DIE_W-1:0] enum_index_q;
  reg [KVR_PHASE_W-1:0] enum_first_q;
  reg [P-1:0] enum_live_q;
  reg [KVR_NDIE_W-1:0] enum_dies_q;
  reg [KVR_NPHASE_W-1:0] enum_phases_q;
  reg [TIMER_W-1:0] enum_timer_q;
  reg [BACKOFF_W-1:0] enum_backoff_q;
  reg enum_claim_drawn_q;
  reg enum_charge_started_q;
  reg enum_seq_busy_seen_q;
  reg enum_home_q;  // own token back, waiting for the announcements
  reg [KVR_NDIE_W-1:0] enum_home_dies_q;
  reg [CLOSE_W-1:0] enum_cycle_q;  // free-running
  reg [CLOSE_W-1:0] enum_close_wait_q;  // ENUM held after the ring is complete
  reg [MAX_DIES-1:0] enum_announced_q;
  reg [MAX_DIES*KVR_NPHASE_W-1:0] enum_ends_q;  // first phase plus live count per index
  reg enum_charge_wait_q;  // ENUM taken, charge start held for a quiet bus
  reg enum_exclude_q;  // left out by an ENUM of its tag, join held for a quiet bus
  reg [GUARD_W-1:0] enum_guard_q;
  reg [TAG_W-1:0] enum_voided_q;  // tag of the last void ENUM taken
  reg enum_voided_valid_q;

  // PENDING FRAMES AND TRANSMIT REGISTER
  reg enum_pend_claim_q;
  reg enum_pend_announce_q;
  reg enum_pend_enum_q;
  reg enum_pend_start_q;
  reg enum_pend_void_q;
  reg enum_tx_req_q;
  reg [KVR_FTYPE_W-1:0] enum_tx_type_q;
  reg [KVR_FID_W-1:0] enum_tx_id_q;
  reg [KVR_PAYLOAD_W-1:0] enum_tx_payload_q;

  // RING
  reg enum_ring_req_q;
  reg [KVR_FID_W-1:0] enum_ring_id_q;
  reg [KVR_PAYLOAD_W-1:0] enum_ring_payload_q;
  reg enum_token_q;  // token held until the transmit ports are free
  reg [KVR_FID_W-1:0] enum_token_id_q;
  reg [KVR_PAYLOAD_W-1:0] enum_token_payload_q;
  reg [HOP_W-1:0] enum_hop_q;

  // TIMEBASE
  reg enum_align_q;
  reg enum_softstart_q;
  reg enum_charge_start_q;
  reg enum_was_ready_q;  // CHARGE or START in the cycle before

  // ENTROPY
  wire [KVR_NONCE_W-1:0] enum_entropy;
  reg act_twin;
  wire [KVR_NONCE_W-1:0] twin_fold_word;

  kvr_enum_entropy #(
      .PHASES_PER_DIE(P)
  ) u_entropy (
      .clk           (clk),
      .rst_n         (rst_n),
      .rin_sync_i    (rin_sync_i),
      .isense_i      (isense_i),
      .isense_valid_i(isense_valid_i),
      .fold_i        (act_twin),
      .fold_word_i   (twin_fold_word),
      .entropy_o     (enum_entropy)
  );

  // STATE DECODE
  wire st_listen = enum_state_q == KVR_ST_LISTEN;
  wire st_contend = enum_state_q == KVR_ST_CONTEND;
  wire st_follow = enum_state_q == KVR_ST_FOLLOW;
  wire st_ring = enum_state_q == KVR_ST_RING;
  wire st_ready = (enum_state_q == KVR_ST_CHARGE) || (enum_state_q == KVR_ST_START);
  wire st_run = enum_state_q == KVR_ST_RUN;
  wire st_starter = st_ring && enum_leader_q;
  wire st_ringed = st_ring && !enum_leader_q;
  wire st_early = st_listen || st_contend;
  wire st_waiting = st_follow || st_ringed || (st_ready && !enum_leader_q);

  // LIVE PHASES
  wire [P-1:0] live_now = phase_en_i & ~share_absent_i & ~prot_phase_fault_i;
  reg [COUNT_W-1:0] live_now_count;
  reg [COUNT_W-1:0] live_count;
  integer phase;
  always @* begin
    live_now_count = {COUNT_W{1'b0}};
    live_count = {COUNT_W{1'b0}};
    for (phase = 0; phase < P; phase = phase + 1) begin
      live_now_count = live_now_count + {{(COUNT_W - 1) {1'b0}}, live_now[phase]};
      live_count = live_count + {{(COUNT_W - 1) {1'b0}}, enum_live_q[phase]};
    end
  end

  // RECEIVED FRAME
  wire bus_quiet = link_bus_idle_i && !link_bus_active_i;
  wire rx_claim = rx_type_i == KVR_FT_CLAIM;
  wire rx_announce = rx_type_i == KVR_FT_ANNOUNCE;
  wire rx_enum = rx_type_i == KVR_FT_ENUM;
  wire rx_start = rx_type_i == KVR_FT_START;
  wire rx_share = rx_type_i == KVR_FT_SHARE;
  wire rx_walk = (rx_type_i == KVR_FT_CHARGE) || (rx_type_i == KVR_FT_SKIP);
  wire [TAG_W-1:0] rx_tag = rx_claim ? {rx_payload_i[3:0], rx_id_i} : rx_payload_i[TAG_W-1:0];
  wire rx_lower = rx_tag < enum_tag_q;
  wire rx_same = rx_tag == enum_tag_q;
  wire [KVR_NDIE_W-1:0] rx_dies = rx_payload_i[PL_DIES_LSB+:KVR_NDIE_W];

  // VOID ENUM
  // An ENUM with D = 0 voids the enumeration of its tag. Frames and tokens of
  // the voided tag that are still on their way are ignored until the listen
  // window ends, which outlasts all of them.
  wire rx_void = rx_enum && (rx_dies == {KVR_NDIE_W{1'b0}});
  wire rx_tagged = rx_claim || rx_announce || rx_enum || rx_start;
  wire rx_voided = enum_voided_valid_q && rx_tagged && (rx_tag == enum_voided_q);
  // The walk of a voided enumeration can still be sending its last CHARGE or
  // SKIP frame, which must not make a die that has just voided join.
  wire rx_voided_walk = enum_voided_valid_q && rx_walk;
  wire rx_other = rx_valid_i && !rx_own_i && !(st_listen && !enable_i) &&
      !(st_early && (rx_voided || rx_voided_walk));
  wire rx_mine = rx_valid_i && rx_own_i;
  wire void_take = rx_valid_i && rx_void && rx_same && !(st_listen && !enable_i) &&
      (st_follow || st_ring || st_ready);
  wire [KVR_NPHASE_W-1:0] rx_phases = rx_payload_i[PL_PHASES_LSB+:KVR_NPHASE_W];
  wire rx_index_in = {1'b0, enum_index_q} < rx_dies;
  wire [31:0] rx_index_wide = {{(32 - KVR_DIE_W) {1'b0}}, rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W]};
  wire [KVR_NPHASE_W-1:0] rx_end = {1'b0, rx_payload_i[PL_PHASE_LSB+:KVR_PHASE_W]} +
      {{(KVR_NPHASE_W - COUNT_W) {1'b0}}, rx_payload_i[PL_COUNT_LSB+:COUNT_W]};

  // A claim whose tag equals ours is ranked on the rest of its nonce, so two
  // starters with equal tags cannot answer each other for ever.
  wire rx_claim_lower = {rx_tag, rx_payload_i[KVR_PAYLOAD_W-1:4]} <
      {enum_nonce_q[TAG_W-1:0], enum_nonce_q[KVR_NONCE_W-1:TAG_W]};
  wire rx_claim_twin = {rx_payload_i, rx_id_i} == enum_nonce_q;

  // SECOND STARTER
  // Another die that sends our tag at index 0 won contention with us. Its
  // frames reach us as another die's only when they differ from ours in
  // content or time, which is when the two enumerations can disagree.
  wire rx_index_zero = rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W] == {KVR_DIE_W{1'b0}};
  wire rx_index_own = rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W] == enum_index_q;
  wire [MAX_DIES-1:0] rx_index_bit = {{(MAX_DIES - 1) {1'b0}}, 1'b1} <<
      rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W];
  wire rx_index_recorded = |(enum_announced_q & rx_index_bit);
  wire twin_leader = rx_other && rx_same && !rx_void &&
      (st_starter || (st_ready && enum_leader_q)) &&
      ((rx_announce && (rx_index_zero || rx_index_recorded)) || rx_enum ||
       (rx_start && st_ready) || (rx_claim && rx_claim_twin));

  // Each twin's token gives out the same follower indices, so two followers
  // of one tag can hold one index. Either one voids when it hears the other,
  // because the starter that would see the clash may be reset or miss it.
  wire twin_follower = rx_other && rx_same && rx_announce && rx_index_own &&
      (st_ringed || (st_ready && !enum_leader_q));
  wire twin_heard = twin_leader || twin_follower;
  assign twin_fold_word = {1'b1, rx_payload_i[KVR_PAYLOAD_W-2:0], rx_id_i};

  // RECEIVE RULES
  reg act_follow;
  reg act_join;
  reg act_ready;
  reg act_run;
  reg act_record;
  reg act_claim;
  reg act_enum;
  always @* begin
    act_follow = 1'b0;
    act_join = 1'b0;
    act_ready = 1'b0;
    act_run = 1'b0;
    act_record = 1'b0;
    act_claim = 1'b0;
    act_enum = 1'b0;
    act_twin = twin_heard;
    if (rx_other && !twin_heard) begin
      if (rx_claim) begin
        if (st_early) begin
          act_follow = 1'b1;
        end else if (st_follow || st_ringed) begin
          act_follow = rx_lower;
        end else if (st_ready) begin
          act_follow = rx_lower;
          act_enum   = !rx_lower && enum_leader_q;
        end else if (st_starter) begin
          act_follow = rx_claim_lower;
          act_claim  = !rx_claim_lower;
        end
      end else if (rx_announce) begin
        if (st_listen) begin
          act_join = 1'b1;
        end else if (st_contend) begin
          act_follow = 1'b1;
        end else if (st_follow || st_ringed || st_ready) begin
          act_follow = rx_lower;
        end else if (st_starter) begin
          act_record = rx_same;
          act_follow = rx_lower;
          act_claim  = !rx_same && !rx_lower;
        end
      end else if (rx_void) begin
        // taken by the void rule alone
        act_join = 1'b0;
      end else if (rx_enum) begin
        if (st_early) begin
          act_join = 1'b1;
        end else if (st_follow || st_ringed || st_ready) begin
          act_ready = rx_same && !st_follow && rx_index_in;
          act_join  = (rx_same && !(!st_follow && rx_index_in)) || (!rx_same && rx_lower);
          act_enum  = !rx_same && !rx_lower && enum_leader_q;
        end else if (st_starter) begin
          act_join  = rx_lower;
          act_claim = !rx_lower;
        end
      end else if (rx_start) begin
        if (st_ready) begin
          act_run  = rx_same && rx_index_in;
          act_join = !(rx_same && rx_index_in);
        end else if (st_early || st_follow || st_ring) begin
          act_join = 1'b1;
        end
      end else if (rx_share) begin
        act_join = st_early || st_follow || st_ring || (st_ready && !enum_leader_q);
      end else begin
        act_join = st_early;
      end
    end
  end

  wire own_claim = rx_mine && rx_claim && st_contend;
  wire own_enum = rx_mine && rx_enum && !rx_void && st_ready && enum_leader_q &&
      !enum_charge_started_q && !enum_charge_wait_q;
  wire own_start = rx_mine && rx_start && (enum_state_q == KVR_ST_START);
  wire leave_request = act_follow || act_join || act_twin || void_take;

  // A die that an ENUM of its tag leaves out joins only once the bus has been
  // quiet, because a void ENUM for that tag may still follow.
  wire act_exclude = act_join && rx_enum && rx_same && (st_follow || st_ringed || st_ready);
  wire act_join_now = act_join && !act_exclude;

  // TOKEN RULES
  // A held token waits for a free bus and ring port, so taking it never has
  // to withdraw a frame that may already be on the line.
  wire [TAG_W-1:0] token_tag = {enum_token_payload_q[3:0], enum_token_id_q};
  wire [KVR_NDIE_W-1:0] token_dies = enum_token_payload_q[PL_DIES_LSB+:KVR_NDIE_W];
  wire [KVR_NPHASE_W-1:0] token_phases = enum_token_payload_q[PL_PHASES_LSB+:KVR_NPHASE_W];
  wire token_full = token_dies >= DIES_LIMIT;
  wire token_lower = token_tag < enum_tag_q;
  wire token_same = token_tag == enum_tag_q;
  wire token_voided = enum_voided_valid_q && (token_tag == enum_voided_q);
  wire token_turn = enum_token_q && (enum_hop_q == {HOP_W{1'b0}}) && !enum_tx_req_q &&
      !enum_ring_req_q && !rx_valid_i;
  wire token_pass = token_turn && st_listen && !enable_i;
  wire token_take = token_turn && !token_full && !token_pass &&
      ((st_early && !token_voided) ||
       (st_follow && (token_lower || (token_same && !enum_exclude_q))) ||
       ((st_ringed || st_ready) && token_lower) || (st_starter && !token_same && token_lower));
  wire token_home = token_turn && st_starter && token_same;

  // TIMERS
  wire timer_hold = enum_tx_req_q || enum_ring_req_q || enum_token_q || !bus_quiet || rx_valid_i;
  // The listen timer stops at the end of the window, so a die enabled after the
  // window has passed leaves LISTEN at once.
  wire listen_full = enum_timer_q >= LISTEN_CYCLES - 1'b1;
  wire listen_done = st_listen && enable_i && !rx_valid_i && listen_full;
  wire backoff_done = st_contend && !enum_claim_drawn_q && !rx_valid_i && !token_turn &&
      (enum_timer_q[BACKOFF_W+BACKOFF_SHIFT-1:0] == {enum_backoff_q, {BACKOFF_SHIFT{1'b0}}});
  wire ring_timeout = st_starter && !timer_hold && (enum_timer_q == RING_QUIET_CYCLES);
  wire [TIMER_W-1:0] wait_limit = st_ready ? CHARGE_QUIET_CYCLES : FOLLOW_QUIET_CYCLES;
  wire wait_timeout = st_waiting && !timer_hold && (enum_timer_q == wait_limit);
  wire guard_done = (enum_charge_wait_q || enum_exclude_q) && !timer_hold &&
      (enum_guard_q == GUARD_QUIET_CYCLES);
  wire charge_done = (enum_state_q == KVR_ST_CHARGE) && enum_leader_q && enum_charge_started_q &&
      enum_seq_busy_seen_q && seq_done_i && !rx_valid_i;

  // ENUM RESULT
  // D is the unbroken run of announced indices from 0, and N ends with the
  // last of them.
  reg [KVR_NDIE_W-1:0] close_dies;
  reg [KVR_NPHASE_W-1:0] close_phases;
  reg close_open;
  integer die;
  always @* begin
    close_dies   = {{(KVR_NDIE_W - 1) {1'b0}}, 1'b1};
    close_phases = enum_ends_q[0+:KVR_NPHASE_W];
    close_open   = 1'b1;
    for (die = 1; die < MAX_DIES; die = die + 1) begin
      if (close_open && enum_announced_q[die]) begin
        close_dies   = close_dies + 1'b1;
        close_phases = enum_ends_q[die*KVR_NPHASE_W+:KVR_NPHASE_W];
      end else begin
        close_open = 1'b0;
      end
    end
  end
  // The returning token can overtake the last ANNOUNCE, so the starter waits
  // for the run to reach the token's die count or for the ring timeout.
  // The starter then waits the low bits of its cycle count at the token's
  // return. Two starters with one tag usually complete on the same ANNOUNCE,
  // and only their token returns differ in time.
  wire home_ready = st_starter && enum_home_q && (close_dies == enum_home_dies_q);
  wire home_complete = home_ready && !rx_valid_i && (enum_close_wait_q == {CLOSE_W{1'b0}});
  wire enum_close = home_complete || ring_timeout;

  // TOKEN FORWARD
  wire [KVR_NDIE_W-1:0] forward_dies = token_dies + 4'd1;
  wire [KVR_NPHASE_W-1:0] forward_phases = token_phases +
      {{(KVR_NPHASE_W - COUNT_W) {1'b0}}, live_now_count};

  // FRAME CONTENTS
  wire [KVR_FID_W-1:0] own_id = {enum_index_q, {KVR_EPOCH_W{1'b0}}};
  wire [3:0] live_nibble = {{(4 - P) {1'b0}}, enum_live_q};
  wire [KVR_PAYLOAD_W-1:0] announce_payload = {enum_first_q, live_count, live_nibble, enum_tag_q};
  wire [KVR_PAYLOAD_W-1:0] result_payload = {enum_dies_q, enum_phases_q, 2'b00, enum_tag_q};
  wire tx_load = !enum_tx_req_q && !rx_valid_i && !token_turn && !st_run &&
      (enum_pend_claim_q || enum_pend_announce_q || enum_pend_enum_q || enum_pend_start_q ||
       enum_pend_void_q);
  wire [KVR_PAYLOAD_W-1:0] void_payload = {{(KVR_PAYLOAD_W - TAG_W) {1'b0}}, enum_tag_q};

  // DIE STATE
  integer entry;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enum_state_q <= KVR_ST_LISTEN;
      enum_leader_q <= 1'b0;
      enum_tag_q <= {TAG_W{1'b0}};
      enum_nonce_q <= {KVR_NONCE_W{1'b0}};
      enum_index_q <= {KVR_DIE_W{1'b0}};
      enum_first_q <= {KVR_PHASE_W{1'b0}};
      enum_live_q <= {P{1'b0}};
      enum_dies_q <= {KVR_NDIE_W{1'b0}};
      enum_phases_q <= {KVR_NPHASE_W{1'b0}};
      enum_timer_q <= {TIMER_W{1'b0}};
      enum_backoff_q <= {BACKOFF_W{1'b0}};
      enum_claim_drawn_q <= 1'b0;
      enum_charge_started_q <= 1'b0;
      enum_seq_busy_seen_q <= 1'b0;
      enum_announced_q <= {MAX_DIES{1'b0}};
      enum_ends_q <= {MAX_DIES * KVR_NPHASE_W{1'b0}};
      enum_home_q <= 1'b0;
      enum_home_dies_q <= {KVR_NDIE_W{1'b0}};
      enum_cycle_q <= {CLOSE_W{1'b0}};
      enum_close_wait_q <= {CLOSE_W{1'b0}};
      enum_pend_claim_q <= 1'b0;
      enum_pend_announce_q <= 1'b0;
      enum_pend_enum_q <= 1'b0;
      enum_pend_start_q <= 1'b0;
      enum_pend_void_q <= 1'b0;
      enum_charge_wait_q <= 1'b0;
      enum_exclude_q <= 1'b0;
      enum_guard_q <= {GUARD_W{1'b0}};
      enum_voided_q <= {TAG_W{1'b0}};
      enum_voided_valid_q <= 1'b0;
      enum_align_q <= 1'b0;
      enum_softstart_q <= 1'b0;
      enum_charge_start_q <= 1'b0;
      enum_was_ready_q <= 1'b0;
    end else begin
      enum_was_ready_q <= st_ready;
      enum_align_q <= 1'b0;
      enum_softstart_q <= 1'b0;
      enum_charge_start_q <= 1'b0;
      enum_cycle_q <= enum_cycle_q + 1'b1;
      if (home_ready && (enum_close_wait_q != {CLOSE_W{1'b0}})) begin
        enum_close_wait_q <= enum_close_wait_q - 1'b1;
      end

      // timer, restarted by every state change below
      if (st_listen || st_starter || st_waiting) begin
        if (timer_hold) begin
          enum_timer_q <= {TIMER_W{1'b0}};
        end else if (st_listen && listen_full) begin
          enum_timer_q <= enum_timer_q;
        end else begin
          enum_timer_q <= enum_timer_q + 1'b1;
        end
      end else if (st_contend) begin
        enum_timer_q <= enum_timer_q + 1'b1;
      end

      if (!enum_seq_busy_seen_q && enum_charge_started_q && !seq_done_i) begin
        enum_seq_busy_seen_q <= 1'b1;
      end

      // charge start held until the bus has been quiet, so that a void ENUM
      // requested at the delivery of this ENUM is heard before any walk starts
      if (enum_charge_wait_q || enum_exclude_q) begin
        enum_guard_q <= timer_hold ? {GUARD_W{1'b0}} : enum_guard_q + 1'b1;
      end
      if (guard_done && enum_charge_wait_q) begin
        enum_charge_wait_q <= 1'b0;
        enum_charge_start_q <= 1'b1;
        enum_charge_started_q <= 1'b1;
        enum_seq_busy_seen_q <= 1'b0;
      end
      if (guard_done && enum_exclude_q) begin
        enum_exclude_q <= 1'b0;
        enum_state_q <= KVR_ST_JOIN;
        enum_tag_q <= {TAG_W{1'b0}};
      end

      // frames handed to the transmit register
      if (tx_load) begin
        if (enum_pend_void_q) begin
          enum_pend_void_q <= 1'b0;
        end else if (enum_pend_start_q) begin
          enum_pend_start_q <= 1'b0;
        end else if (enum_pend_announce_q) begin
          enum_pend_announce_q <= 1'b0;
        end else if (enum_pend_enum_q) begin
          enum_pend_enum_q <= 1'b0;
        end else begin
          enum_pend_claim_q <= 1'b0;
        end
      end

      // bus frames
      if (act_follow || act_join) begin
        enum_state_q <= act_join_now ? KVR_ST_JOIN : KVR_ST_FOLLOW;
        enum_leader_q <= 1'b0;
        enum_tag_q <= act_exclude ? enum_tag_q : act_join ? {TAG_W{1'b0}} : rx_tag;
        enum_live_q <= {P{1'b0}};
        enum_dies_q <= {KVR_NDIE_W{1'b0}};
        enum_phases_q <= {KVR_NPHASE_W{1'b0}};
        enum_timer_q <= {TIMER_W{1'b0}};
        enum_charge_started_q <= 1'b0;
        enum_charge_wait_q <= 1'b0;
        enum_pend_claim_q <= 1'b0;
        enum_pend_announce_q <= 1'b0;
        enum_pend_enum_q <= 1'b0;
        enum_pend_start_q <= 1'b0;
        enum_pend_void_q <= 1'b0;
        enum_voided_valid_q <= 1'b0;
        enum_exclude_q <= act_exclude;
        enum_guard_q <= {GUARD_W{1'b0}};
      end
      if (act_ready) begin
        enum_state_q  <= KVR_ST_CHARGE;
        enum_dies_q   <= rx_dies;
        enum_phases_q <= rx_phases;
        enum_timer_q  <= {TIMER_W{1'b0}};
        if (st_ringed) begin
          enum_charge_wait_q <= 1'b1;
          enum_guard_q <= {GUARD_W{1'b0}};
        end
      end
      if (act_run || own_start) begin
        enum_state_q <= KVR_ST_RUN;
        enum_dies_q <= act_run ? rx_dies : enum_dies_q;
        enum_phases_q <= act_run ? rx_phases : enum_phases_q;
        enum_align_q <= 1'b1;
        enum_softstart_q <= 1'b1;
      end
      for (entry = 1; entry < MAX_DIES; entry = entry + 1) begin
        if (act_record && (rx_index_wide == entry)) begin
          enum_announced_q[entry] <= 1'b1;
          enum_ends_q[entry*KVR_NPHASE_W+:KVR_NPHASE_W] <= rx_end;
        end
      end
      if (act_claim) begin
        enum_pend_claim_q <= 1'b1;
      end
      if (act_enum) begin
        enum_pend_enum_q <= 1'b1;
      end

      // second starter with our tag, the enumeration is voided
      if (act_twin) begin
        enum_pend_claim_q <= 1'b0;
        enum_pend_announce_q <= 1'b0;
        enum_pend_enum_q <= 1'b0;
        enum_pend_start_q <= 1'b0;
        enum_pend_void_q <= 1'b1;
      end
      if (void_take) begin
        enum_state_q <= KVR_ST_LISTEN;
        enum_leader_q <= 1'b0;
        enum_tag_q <= {TAG_W{1'b0}};
        enum_voided_q <= enum_tag_q;
        enum_voided_valid_q <= 1'b1;
        enum_exclude_q <= 1'b0;
        enum_live_q <= {P{1'b0}};
        enum_dies_q <= {KVR_NDIE_W{1'b0}};
        enum_phases_q <= {KVR_NPHASE_W{1'b0}};
        enum_timer_q <= {TIMER_W{1'b0}};
        enum_home_q <= 1'b0;
        enum_charge_started_q <= 1'b0;
        enum_charge_wait_q <= 1'b0;
        enum_pend_claim_q <= 1'b0;
        enum_pend_announce_q <= 1'b0;
        enum_pend_enum_q <= 1'b0;
        enum_pend_start_q <= 1'b0;
        enum_pend_void_q <= 1'b0;
      end

      // own frames delivered
      if (own_claim) begin
        enum_state_q <= KVR_ST_RING;
        enum_leader_q <= 1'b1;
        enum_tag_q <= enum_nonce_q[TAG_W-1:0];
        enum_index_q <= {KVR_DIE_W{1'b0}};
        enum_first_q <= {KVR_PHASE_W{1'b0}};
        enum_live_q <= live_now;
        enum_announced_q <= {MAX_DIES{1'b0}};
        enum_home_q <= 1'b0;
        enum_ends_q[0+:KVR_NPHASE_W] <= {{(KVR_NPHASE_W - COUNT_W) {1'b0}}, live_now_count};
        enum_timer_q <= {TIMER_W{1'b0}};
        enum_pend_announce_q <= 1'b1;
        enum_voided_valid_q <= 1'b0;
      end
      if (own_enum) begin
        enum_charge_wait_q <= 1'b1;
        enum_guard_q <= {GUARD_W{1'b0}};
      end

      // ring token
      if (token_take) begin
        enum_state_q <= KVR_ST_RING;
        enum_leader_q <= 1'b0;
        enum_tag_q <= token_tag;
        enum_index_q <= token_dies[KVR_DIE_W-1:0];
        enum_first_q <= token_phases[KVR_PHASE_W-1:0];
        enum_live_q <= live_now;
        enum_dies_q <= {KVR_NDIE_W{1'b0}};
        enum_phases_q <= {KVR_NPHASE_W{1'b0}};
        enum_timer_q <= {TIMER_W{1'b0}};
        enum_charge_started_q <= 1'b0;
        enum_charge_wait_q <= 1'b0;
        enum_pend_claim_q <= 1'b0;
        enum_pend_announce_q <= 1'b1;
        enum_pend_enum_q <= 1'b0;
        enum_pend_start_q <= 1'b0;
        enum_voided_valid_q <= 1'b0;
      end
      if (token_home) begin
        enum_home_q <= 1'b1;
        enum_home_dies_q <= token_dies;
        enum_close_wait_q <= enum_cycle_q;
      end
      if (enum_close) begin
        enum_home_q <= 1'b0;
        enum_state_q <= KVR_ST_CHARGE;
        enum_dies_q <= close_dies;
        enum_phases_q <= close_phases;
        enum_charge_started_q <= 1'b0;
        enum_pend_enum_q <= 1'b1;
      end

      // timers
      if (listen_done) begin
        enum_state_q <= KVR_ST_CONTEND;
        enum_voided_valid_q <= 1'b0;
        enum_timer_q <= {TIMER_W{1'b0}};
        enum_backoff_q <= enum_entropy[KVR_NONCE_W-1-:BACKOFF_W];
        enum_claim_drawn_q <= 1'b0;
      end
      if (backoff_done && !leave_request && !token_take) begin
        enum_claim_drawn_q <= 1'b1;
        enum_nonce_q <= enum_entropy;
        enum_pend_claim_q <= 1'b1;
      end
      if (wait_timeout) begin
        enum_state_q <= KVR_ST_LISTEN;
        enum_leader_q <= 1'b0;
        enum_tag_q <= {TAG_W{1'b0}};
        enum_live_q <= {P{1'b0}};
        enum_dies_q <= {KVR_NDIE_W{1'b0}};
        enum_phases_q <= {KVR_NPHASE_W{1'b0}};
        enum_timer_q <= {TIMER_W{1'b0}};
        enum_charge_started_q <= 1'b0;
        enum_charge_wait_q <= 1'b0;
        enum_exclude_q <= 1'b0;
      end
      if (charge_done) begin
        enum_state_q <= KVR_ST_START;
        enum_phases_q <= seq_phases_i;
        enum_pend_start_q <= 1'b1;
      end

      // joined at the switch into the first configuration
      if (join_done_i) begin
        enum_state_q  <= KVR_ST_RUN;
        enum_leader_q <= 1'b0;
        enum_index_q  <= join_index_i;
        enum_first_q  <= join_first_i;
        enum_live_q   <= join_live_i;
        enum_dies_q   <= join_dies_i;
      end
    end
  end

  // TRANSMIT REGISTER
  // A request leaves before tx_done only in the cycle another die's frame is
  // delivered, because our own frame cannot be on the line then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enum_tx_req_q <= 1'b0;
      enum_tx_type_q <= {KVR_FTYPE_W{1'b0}};
      enum_tx_id_q <= {KVR_FID_W{1'b0}};
      enum_tx_payload_q <= {KVR_PAYLOAD_W{1'b0}};
    end else if (enum_tx_req_q) begin
      if (tx_done_i || leave_request) begin
        enum_tx_req_q <= 1'b0;
      end
    end else if (tx_load) begin
      enum_tx_req_q <= 1'b1;
      if (enum_pend_void_q) begin
        enum_tx_type_q <= KVR_FT_ENUM;
        enum_tx_id_q <= own_id;
        enum_tx_payload_q <= void_payload;
      end else if (enum_pend_start_q) begin
        enum_tx_type_q <= KVR_FT_START;
        enum_tx_id_q <= own_id;
        enum_tx_payload_q <= result_payload;
      end else if (enum_pend_announce_q) begin
        enum_tx_type_q <= KVR_FT_ANNOUNCE;
        enum_tx_id_q <= own_id;
        enum_tx_payload_q <= announce_payload;
      end else if (enum_pend_enum_q) begin
        enum_tx_type_q <= KVR_FT_ENUM;
        enum_tx_id_q <= own_id;
        enum_tx_payload_q <= result_payload;
      end else begin
        enum_tx_type_q <= KVR_FT_CLAIM;
        enum_tx_id_q <= enum_nonce_q[KVR_FID_W-1:0];
        enum_tx_payload_q <= enum_nonce_q[KVR_NONCE_W-1:KVR_FID_W];
      end
    end
  end

  // RING PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enum_ring_req_q <= 1'b0;
      enum_ring_id_q <= {KVR_FID_W{1'b0}};
      enum_ring_payload_q <= {KVR_PAYLOAD_W{1'b0}};
      enum_token_q <= 1'b0;
      enum_token_id_q <= {KVR_FID_W{1'b0}};
      enum_token_payload_q <= {KVR_PAYLOAD_W{1'b0}};
      enum_hop_q <= {HOP_W{1'b0}};
    end else begin
      // Every token is held for a random time from the pool. Two starters
      // with one tag on a ring that is symmetric about them would otherwise
      // get their tokens back in the same cycle and send one ENUM between them.
      if (ring_rx_valid_i) begin
        enum_token_q <= 1'b1;
        enum_token_id_q <= ring_rx_id_i;
        enum_token_payload_q <= ring_rx_payload_i;
        enum_hop_q <= {enum_entropy[8+:BACKOFF_W], {BACKOFF_SHIFT{1'b0}}};
      end else if (token_turn) begin
        enum_token_q <= 1'b0;
      end
      if (!ring_rx_valid_i && (enum_hop_q != {HOP_W{1'b0}})) begin
        enum_hop_q <= enum_hop_q - 1'b1;
      end

      if (enum_ring_req_q) begin
        if (ring_tx_done_i) begin
          enum_ring_req_q <= 1'b0;
        end
      end else if (own_claim) begin
        enum_ring_req_q <= 1'b1;
        enum_ring_id_q <= enum_nonce_q[KVR_FID_W-1:0];
        enum_ring_payload_q <= {
          4'd1,
          {{(KVR_NPHASE_W - COUNT_W) {1'b0}}, live_now_count},
          enum_nonce_q[KVR_FID_W+:PL_TOKEN_NONCE_W]
        };
      end else if (token_take) begin
        enum_ring_req_q <= 1'b1;
        enum_ring_id_q <= enum_token_id_q;
        enum_ring_payload_q <= {
          forward_dies, forward_phases, enum_token_payload_q[0+:PL_TOKEN_NONCE_W]
        };
      end else if (token_pass) begin
        enum_ring_req_q <= 1'b1;
        enum_ring_id_q <= enum_token_id_q;
        enum_ring_payload_q <= enum_token_payload_q;
      end
    end
  end

  // OUTPUTS
  wire index_held = st_ring || st_ready || st_run;

  assign tx_req_o = enum_tx_req_q;
  assign tx_type_o = enum_tx_type_q;
  assign tx_id_o = enum_tx_id_q;
  assign tx_payload_o = enum_tx_payload_q;
  assign ring_toggle_o = st_early;
  assign ring_tx_req_o = enum_ring_req_q;
  assign ring_tx_id_o = enum_ring_id_q;
  assign ring_tx_payload_o = enum_ring_payload_q;
  assign enum_frame_align_o = enum_align_q;
  assign seq_charge_start_o = enum_charge_start_q;
  assign seq_charge_abort_o = enum_was_ready_q && !st_ready && !st_run;
  assign enum_state_o = enum_state_q;
  assign enum_index_o = index_held ? enum_index_q : {KVR_DIE_W{1'b0}};
  assign enum_index_valid_o = index_held;
  assign enum_leader_o = enum_leader_q && index_held;
  assign enum_dies_o = enum_dies_q;
  assign enum_phases_o = enum_phases_q;
  assign enum_first_phase_o = enum_first_q;
  assign enum_live_mask_o = enum_live_q;
  assign enum_softstart_o = enum_softstart_q;
  assign entropy_o = enum_entropy[20:0];
  assign announce_o = rx_valid_i && rx_announce && rx_same && (st_follow || st_ring || st_ready);
  assign announce_clear_o = st_early || act_follow || act_join;

endmodule
