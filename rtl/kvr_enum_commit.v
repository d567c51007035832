// Leader's configuration commits: heartbeat counts, commit decisions and ACKs.
module kvr_enum_commit #(
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    running_i,
    leading_i,
    self_bit_i,
    leader_index_i,
    members_i,
    frame_num_i,
    frame_step_i,
    held_i,
    held_own_i,
    held_members_i,
    held_frame_i,
    held_active_i,
    held_epoch_i,
    go_i,
    join_member_i,
    rx_valid_i,
    rx_heard_i,
    rx_index_i,
    rx_ack_i,
    rx_pl_epoch_i,
    rx_pl_leader_i,
    own_index_i,
    older_member_i,
    readd_heard_i,
    tick_i,
    quiet_i,
    hear_back_i,
    hear_readd_i,
    config_queued_i,
    tx_busy_i,
    link_bus_idle_i,
    link_bus_active_i,
    share_shed_req_i,
    share_shed_count_i,
    entry_written_i,
    hold_load_i,
    full_i,
    cancel_i,
    switch_i,
    fall_off_i,
    yield_i,
    win_i,
    leave_i,
    commit_own_o,
    commit_begin_o,
    commit_frame_o,
    commit_members_o,
    commit_active_o,
    commit_go_ready_o,
    commit_repeat_o,
    commit_missed_o,
    commit_acked_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;

  // DIE STATE
  input wire running_i;
  input wire leading_i;
  input wire [MAX_DIES-1:0] self_bit_i;
  input wire [KVR_DIE_W-1:0] leader_index_i;  // leader in force, marked missed at a win
  input wire [MAX_DIES-1:0] members_i;
  input wire [KVR_FRAME_NUM_W-1:0] frame_num_i;
  input wire frame_step_i;

  // PENDING CONFIGURATION
  input wire held_i;
  input wire held_own_i;  // held configuration is a commit of ours
  input wire [MAX_DIES-1:0] held_members_i;
  input wire [KVR_FRAME_NUM_W-1:0] held_frame_i;
  input wire [KVR_NPHASE_W-1:0] held_active_i;
  input wire [KVR_EPOCH_W-1:0] held_epoch_i;
  input wire go_i;
  input wire [MAX_DIES-1:0] join_member_i;  // reported joiner

  // FRAMES HEARD
  input wire rx_valid_i;
  input wire rx_heard_i;  // indexed frame of another die
  input wire [KVR_DIE_W-1:0] rx_index_i;
  input wire rx_ack_i;  // ACK of another die, re-add bit clear
  input wire [KVR_EPOCH_W-1:0] rx_pl_epoch_i;
  input wire [KVR_DIE_W-1:0] rx_pl_leader_i;
  input wire [KVR_DIE_W-1:0] own_index_i;
  input wire older_member_i;  // SHARE of a member on an older epoch
  input wire readd_heard_i;
  input wire tick_i;
  input wire quiet_i;  // two intervals without an own read-back
  input wire hear_back_i;
  input wire hear_readd_i;

  // TRANSMIT
  input wire config_queued_i;
  input wire tx_busy_i;
  input wire link_bus_idle_i;
  input wire link_bus_active_i;

  // REQUESTS
  input wire share_shed_req_i;
  input wire [KVR_NPHASE_W-1:0] share_shed_count_i;
  input wire entry_written_i;

  // EVENTS OF THE RUN UNIT
  input wire hold_load_i;
  input wire full_i;  // full switch of the lock unit
  input wire cancel_i;  // our shed commit dropped at a full switch
  input wire switch_i;  // epoch taken at F
  input wire fall_off_i;  // F passed without a switch
  input wire yield_i;
  input wire win_i;  // claim window ends, the die leads
  input wire leave_i;

  output wire commit_own_o;
  output wire commit_begin_o;
  output wire [KVR_FRAME_NUM_W-1:0] commit_frame_o;
  output wire [MAX_DIES-1:0] commit_members_o;
  output wire [KVR_NPHASE_W-1:0] commit_active_o;
  output wire commit_go_ready_o;
  output wire commit_repeat_o;
  output wire commit_missed_o;  // a member went a whole interval without heartbeat
  output wire commit_acked_o;  // every ACK of our commit in at the last frame start

  localparam MISS_W = 3;
  localparam [MISS_W-1:0] MISS_LIMIT = 3'd4;  // four ticks, three whole intervals silent
  localparam REPEAT_W = 11;
  localparam [KVR_FRAME_NUM_W-1:0] LEAD_FRAMES = KVR_COMMIT_LEAD;
  localparam [KVR_FRAME_NUM_W-1:0] LATE_FRAMES = KVR_COMMIT_SEARCH + KVR_COMMIT_GO;
  localparam ENTRY_WAIT_W = 6;  // the checksum count takes up to 33 cycles

  // STATE
  reg commit_own_q;
  reg commit_recommit_q;
  reg [MAX_DIES-1:0] commit_acked_q;
  reg [MAX_DIES*MISS_W-1:0] commit_miss_q;
  reg [REPEAT_W-1:0] commit_repeat_q;
  reg commit_shed_q;
  reg [KVR_NPHASE_W-1:0] commit_shed_count_q;
  reg commit_entry_q;  // an entry write waits for its commit
  reg [ENTRY_WAIT_W-1:0] commit_entry_wait_q;
  reg [7:0] commit_settled_q;  // frames since our last switch, saturating
  reg commit_acked_start_q;

  // LEADER DECISIONS
  // The frames ahead of F are measured from the current frame number. A
  // commit that still lacks an ACK this close to F is replaced.
  wire [KVR_FRAME_NUM_W-1:0] held_ahead = held_frame_i - frame_num_i;
  wire commit_late = commit_own_q && !go_i && (held_ahead <= LATE_FRAMES);
  reg [MAX_DIES-1:0] missed;
  reg [MAX_DIES-1:0] overdue;  // two or more heartbeats missed
  integer die;
  always @* begin
    for (die = 0; die < MAX_DIES; die = die + 1) begin
      missed[die]  = commit_miss_q[die*MISS_W+:MISS_W] == MISS_LIMIT;
      overdue[die] = commit_miss_q[die*MISS_W+:MISS_W] >= 3'd2;
    end
  end
  wire [MAX_DIES-1:0] keep_members = (members_i & ~missed) | self_bit_i | join_member_i;
  wire drop_due = |(members_i & missed & ~self_bit_i) &&
      (!commit_own_q || |(held_members_i & missed & ~self_bit_i));

  // A reported joiner is added by the next commit of our own. A commit that
  // counts a joiner whose report was voided is replaced.
  wire join_due = |(join_member_i & ~members_i) && !commit_own_q;
  wire join_stale = commit_own_q && !go_i && |(held_members_i & ~members_i & ~join_member_i);
  wire shed_due = commit_shed_q && !commit_own_q;

  // A table entry write is committed once the checksum holds it, and after
  // our own commit in progress, which may have been formed without it.
  wire entry_due = commit_entry_q && (commit_entry_wait_q == {ENTRY_WAIT_W{1'b1}}) && !commit_own_q;
  wire free_to_commit = running_i && leading_i && !go_i && !rx_valid_i && !quiet_i &&
      (!held_i || held_own_i);
  wire commit_begin = free_to_commit && (drop_due || commit_late ||
      (commit_recommit_q && !commit_own_q) || join_due || join_stale || shed_due || entry_due);

  // Membership and table changes and recommits switch every live phase on
  // (A of 0). A replaced commit keeps its own A. A recommit is never a shed
  // commit, so no full switch overrides it on the dies that held the missed
  // commit while the die that missed its GO switches it.
  wire membership_change = drop_due || join_due || join_stale || entry_due;
  wire [KVR_NPHASE_W-1:0] commit_active = membership_change ? {KVR_NPHASE_W{1'b0}} :
      shed_due ? commit_shed_count_q : commit_own_q ? held_active_i : {KVR_NPHASE_W{1'b0}};
  wire commit_busy = held_i || commit_own_q;
  wire all_acked = &commit_acked_q;
  // The GO waits for a frame start with every ACK in, so a full switch that
  // finds an ACK missing at the frame start before it always finds the GO
  // still unsent and can cancel the commit on every die.
  wire go_ready = running_i && leading_i && commit_own_q && !go_i && !config_queued_i &&
      all_acked && commit_acked_start_q && !commit_late && !rx_valid_i && !commit_begin;
  wire repeat_due = running_i && commit_own_q && !go_i && !config_queued_i && !all_acked &&
      (commit_repeat_q == {REPEAT_W{1'b1}});
  wire act_ack = rx_ack_i && leading_i && commit_own_q && !go_i &&
      (rx_pl_epoch_i == held_epoch_i) && (rx_pl_leader_i == own_index_i);

  integer entry;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_own_q <= 1'b0;
      commit_recommit_q <= 1'b0;
      commit_acked_q <= {MAX_DIES{1'b0}};
      commit_miss_q <= {MAX_DIES * MISS_W{1'b0}};
      commit_repeat_q <= {REPEAT_W{1'b0}};
      commit_shed_q <= 1'b0;
      commit_shed_count_q <= {KVR_NPHASE_W{1'b0}};
      commit_entry_q <= 1'b0;
      commit_entry_wait_q <= {ENTRY_WAIT_W{1'b0}};
      commit_settled_q <= 8'hff;
      commit_acked_start_q <= 1'b0;
    end else begin
      // grant held by a joiner
      if (hold_load_i) begin
        commit_own_q <= 1'b0;
        commit_recommit_q <= 1'b0;
        commit_shed_q <= 1'b0;
        commit_entry_q <= 1'b0;
      end

      // CONFIG repeat timer
      if (!link_bus_idle_i || link_bus_active_i || tx_busy_i || config_queued_i) begin
        commit_repeat_q <= {REPEAT_W{1'b0}};
      end else if (commit_repeat_q != {REPEAT_W{1'b1}}) begin
        commit_repeat_q <= commit_repeat_q + 1'b1;
      end

      // missed heartbeats
      if (tick_i) begin
        for (entry = 0; entry < MAX_DIES; entry = entry + 1) begin
          if (commit_miss_q[entry*MISS_W+:MISS_W] != MISS_LIMIT) begin
            commit_miss_q[entry*MISS_W+:MISS_W] <= commit_miss_q[entry*MISS_W+:MISS_W] + 1'b1;
          end
        end
      end
      if (rx_heard_i) begin
        for (entry = 0; entry < MAX_DIES; entry = entry + 1) begin
          if (rx_index_i == entry[KVR_DIE_W-1:0]) begin
            commit_miss_q[entry*MISS_W+:MISS_W] <= {MISS_W{1'b0}};
          end
        end
      end

      // ACKs at each frame start, for a full switch at the next
      if (commit_begin) begin
        commit_acked_start_q <= 1'b0;
      end else if (frame_step_i) begin
        commit_acked_start_q <= commit_own_q && all_acked;
      end

      // switches, and a full switch that cancels a shed commit
      if (full_i) begin
        commit_shed_q <= 1'b0;
      end
      if (cancel_i && held_own_i) begin
        commit_own_q <= 1'b0;
      end
      if (switch_i) begin
        commit_settled_q <= 8'd0;
      end else if (frame_step_i && commit_settled_q != 8'hff) begin
        commit_settled_q <= commit_settled_q + 1'b1;
      end
      if (switch_i) begin
        for (entry = 0; entry < MAX_DIES; entry = entry + 1) begin
          if (held_members_i[entry] && !members_i[entry]) begin
            commit_miss_q[entry*MISS_W+:MISS_W] <= {MISS_W{1'b0}};
          end
        end
      end
      if ((switch_i || fall_off_i) && held_own_i) begin
        commit_own_q <= 1'b0;
      end

      // A SHARE queued before our switch can arrive after it with the old
      // epoch, so older epochs are acted on only 128 frames after a switch.
      if (older_member_i && !commit_own_q && commit_settled_q[7]) begin
        commit_recommit_q <= 1'b1;
      end

      // A re-add ACK heard, or our phases still off after an earlier
      // deafness, asks for a commit. A leader back from deafness leaves RUN.
      if ((hear_readd_i && leading_i && !hear_back_i) || (readd_heard_i && commit_settled_q[7])) begin
        if (!commit_own_q) begin
          commit_recommit_q <= 1'b1;
        end
      end

      // shed request of the leader's share unit
      if (share_shed_req_i && running_i && leading_i && !commit_busy) begin
        commit_shed_q <= 1'b1;
        commit_shed_count_q <= share_shed_count_i;
      end

      // table entry writes heard by the leader
      if (entry_written_i && running_i && leading_i) begin
        commit_entry_q <= 1'b1;
        commit_entry_wait_q <= {ENTRY_WAIT_W{1'b0}};
      end else if (commit_entry_q && commit_entry_wait_q != {ENTRY_WAIT_W{1'b1}}) begin
        commit_entry_wait_q <= commit_entry_wait_q + 1'b1;
      end

      // leadership
      if (yield_i) begin
        commit_own_q <= 1'b0;
        commit_recommit_q <= 1'b0;
        commit_shed_q <= 1'b0;
        commit_entry_q <= 1'b0;
      end

      // The new leader marks the old one as missed, so its first commit
      // drops it.
      if (win_i) begin
        for (entry = 0; entry < MAX_DIES; entry = entry + 1) begin
          commit_miss_q[entry*MISS_W+:MISS_W] <=
              (leader_index_i == entry[KVR_DIE_W-1:0]) ? MISS_LIMIT : {MISS_W{1'b0}};
        end
        commit_own_q <= 1'b0;
        commit_recommit_q <= 1'b0;
      end

      // ACKs of our commit
      if (act_ack) begin
        for (entry = 0; entry < MAX_DIES; entry = entry + 1) begin
          if (rx_index_i == entry[KVR_DIE_W-1:0]) begin
            commit_acked_q[entry] <= 1'b1;
          end
        end
      end

      // commits of the leader
      if (commit_begin) begin
        commit_own_q <= 1'b1;
        commit_recommit_q <= 1'b0;
        commit_acked_q <= ~keep_members | self_bit_i;
        commit_shed_q <= 1'b0;
        commit_entry_q <= 1'b0;
      end

      // dropped, a table that differs, our index in use, or unable to send
      if (leave_i) begin
        commit_own_q   <= 1'b0;
        commit_shed_q  <= 1'b0;
        commit_entry_q <= 1'b0;
      end
    end
  end

  assign commit_own_o = commit_own_q;
  assign commit_begin_o = commit_begin;
  assign commit_frame_o = (frame_num_i + LEAD_FRAMES + 16'd7) & ~16'd7;
  assign commit_members_o = keep_members;
  assign commit_active_o = commit_active;
  assign commit_go_ready_o = go_ready;
  assign commit_repeat_o = repeat_due;
  assign commit_missed_o = |(members_i & overdue & ~self_bit_i);
  assign commit_acked_o = commit_acked_start_q;

endmodule
