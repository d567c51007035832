// Bound checker of the lock unit.
module kvr_lock_checker #(
    parameter PHASES_PER_DIE = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0] sync_width_i,
    input logic [7:0] max_slew_i,
    input logic enum_leader_i,
    input logic enum_sync_en_i,
    input logic [5:0] enum_phases_i,
    input logic enum_cfg_switch_i,
    input logic enum_acquire_i,
    input logic [2:0] enum_leader_index_i,
    input logic [PHASES_PER_DIE-1:0] seq_slot_valid_i,
    input logic seq_move_i,
    input logic [5:0] seq_full_phases_i,
    input logic seq_full_held_i,
    input logic share_full_i,
    input logic enum_shed_held_i,
    input logic mark_taken,
    input logic mark_blind_start,
    input logic enum_exchange_i,
    input logic [7:0] lock_mark_width,
    input logic lock_full_switch_o,
    input logic lock_due_end_o,
    input logic lock_hold_o,
    input logic [2:0] lock_mark_wait,
    input logic dpwm_frame_start_i,
    input logic sync_pull_o,
    input logic [17:0] lock_period_o,
    input logic signed [9:0] lock_adjust_o,
    input logic lock_adjust_valid_o,
    input logic [PHASES_PER_DIE*18-1:0] lock_offset_o,
    input logic [PHASES_PER_DIE-1:0] lock_slot_valid_o,
    input logic lock_load_o,
    input logic lock_locked_o,
    input logic lock_fallback_o,
    input logic signed [17:0] lock_trim_o,
    input logic lock_timed_o,
    input logic [9:0] dpwm_frame_count_i,
    input logic data_dead  // SYNC line counted dead in fallback
);
  localparam TIME_W = 18;

  wire leader = enum_leader_i && enum_sync_en_i;
  wire drive = leader || lock_fallback_o;

  // SYNC PULSE LENGTH
  logic [8:0] pull_run_q;
  logic pull_last_q;
  logic [7:0] pull_width_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_run_q   <= '0;
      pull_last_q  <= 1'b0;
      pull_width_q <= '0;
    end else begin
      pull_last_q <= sync_pull_o;
      if (dpwm_frame_start_i && !sync_pull_o) pull_width_q <= lock_mark_width;
      if (sync_pull_o) begin
        pull_run_q <= pull_last_q ? pull_run_q + 9'd1 : 9'd1;
      end
    end
  end

  sync_pull_width :
  assert property (@(posedge clk) disable iff (!rst_n) ($fell(
      sync_pull_o
  ) && drive && $past(
      drive
  )) |-> (pull_run_q == {1'b0, pull_width_q}))
  else $error("SYNC pulled for %0d cycles, width %0d", pull_run_q, pull_width_q);

  // MARKED PULSE AND FULL SWITCH
  wire marked = lock_mark_width != sync_width_i;
  logic mark_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_sent_q <= 1'b0;
    else if (dpwm_frame_start_i) mark_sent_q <= marked && leader;
  end

  mark_width_doubled :
  assert property (@(posedge clk) disable iff (!rst_n)
      marked |-> lock_mark_width == {sync_width_i[6:0], 1'b0} && sync_width_i >= 8'd4 &&
      sync_width_i <= 8'd127)
  else $error("marked width %0d for a width of %0d", lock_mark_width, sync_width_i);

  mark_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && marked |-> leader && share_full_i && !enum_exchange_i &&
      seq_full_held_i && !lock_full_switch_o)
  else $error("mark sent without the full set due, or with a GO outstanding");

  // The die needs the full switch while its set in force is not the full
  // set, it holds no full set, or it holds a pending shed commit of the
  // members in force that no full switch has overridden.
  wire need = !seq_full_held_i || enum_phases_i != seq_full_phases_i || enum_shed_held_i;

  // A full switch from a mark, sent or taken, since the wait started.
  logic marked_in_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marked_in_wait_q <= 1'b0;
    else if (!enum_sync_en_i || (dpwm_frame_start_i && lock_mark_wait == 3'd6)) marked_in_wait_q <= 1'b0;
    else if (dpwm_frame_start_i && lock_full_switch_o && ((leader && mark_sent_q) || mark_taken))
      marked_in_wait_q <= 1'b1;
  end

  mark_only_with_need :
  assert property (@(posedge clk) disable iff (!rst_n) dpwm_frame_start_i && marked |-> need)
  else $error("mark sent without need, N %0d against %0d of the full set", enum_phases_i,
              seq_full_phases_i);

  cover_mark_for_held_shed :
  cover property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && marked && enum_phases_i == seq_full_phases_i);

  full_switch_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) lock_full_switch_o |-> dpwm_frame_start_i &&
      seq_full_held_i)
  else $error("full switch away from a frame start or without a held full set");

  // DUE FRAMES
  // A mark is taken, and a hold or a wait started, only in a frame in which
  // the full set was due.
  logic due_seen_q;  // due seen since the last frame start

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) due_seen_q <= 1'b0;
    else if (dpwm_frame_start_i) due_seen_q <= share_full_i;
    else if (share_full_i) due_seen_q <= 1'b1;
  end

  taken_in_due_frame :
  assert property (@(posedge clk) disable iff (!rst_n) dpwm_frame_start_i && mark_taken |->
      due_seen_q && sync_width_i >= 8'd4 && sync_width_i <= 8'd127)
  else $error("mark taken in a frame without the full set due, or at a width of %0d", sync_width_i);

  hold_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_blind_start && lock_mark_wait != 3'd5 |-> due_seen_q)
  else $error("hold started in a frame without the full set due");

  hold_only_with_need :
  assert property (@(posedge clk) disable iff (!rst_n) mark_blind_start |-> need)
  else $error("hold started without need, N %0d against %0d of the full set", enum_phases_i,
              seq_full_phases_i);

  wait_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && lock_mark_wait == 3'd0 && !due_seen_q |=> lock_mark_wait == 3'd0)
  else $error("wait for the mark started in a frame without the full set due");

  cover_hold_after_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) mark_blind_start && lock_mark_wait != 3'd5);
  cover_taken_while_holding :
  cover property (@(posedge clk) disable iff (!rst_n) dpwm_frame_start_i && mark_taken && lock_hold_o);

  // The wait for the mark ends at its sixth frame start, also after a mark.
  // A die that needs the full set holds at the fifth and switches with its
  // phases on at the sixth, as does a die that switched at a mark in the
  // wait, and a die that did neither and holds nothing makes no switch.
  leader_switch_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) lock_full_switch_o && leader |->
      mark_sent_q || lock_mark_wait == 3'd5 || lock_mark_wait == 3'd6)
  else $error("full switch on the leader without a mark at the last frame start or a wait ending");

  wait_switch_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && enum_sync_en_i && seq_full_held_i && lock_mark_wait == 3'd6 &&
      (need || lock_hold_o || marked_in_wait_q) |-> lock_full_switch_o)
  else $error("no full switch at the end of the wait for the mark");

  wait_switch_only_with_need :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && lock_mark_wait == 3'd6 && lock_full_switch_o &&
      !(leader && mark_sent_q) && !mark_taken |-> need || lock_hold_o || marked_in_wait_q)
  else $error("full switch at the end of the wait without need, a hold or a mark");

  // The share unit's due flag ends only at the end of the wait, so a held
  // switch or a mark leaves it up.
  due_end_at_wait_end :
  assert property (@(posedge clk) disable iff (!rst_n) lock_due_end_o |->
      dpwm_frame_start_i && lock_mark_wait == 3'd6)
  else $error("due ended away from the end of the wait");

  cover_wait_switch_after_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && lock_mark_wait == 3'd6 && lock_full_switch_o && marked_in_wait_q && !need);

  cover_wait_end_without_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && enum_sync_en_i && lock_mark_wait == 3'd6 && !lock_full_switch_o);
  cover_wait_switch_after_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && lock_mark_wait == 3'd6 && lock_full_switch_o && lock_hold_o);

  wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) lock_mark_wait <= 3'd6)
  else $error("wait for the mark at %0d frame starts", lock_mark_wait);

  cover property (@(posedge clk) disable iff (!rst_n) dpwm_frame_start_i && lock_mark_wait == 3'd6);

  cover property (@(posedge clk) disable iff (!rst_n) lock_full_switch_o && !leader);

  sync_released_by_follower :
  assert property (@(posedge clk) disable iff (!rst_n) !drive |=> !sync_pull_o)
  else $error("SYNC pulled while neither the leader nor in fallback");

  sync_starts_at_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sync_pull_o
  ) |-> $past(
      dpwm_frame_start_i
  ) && $past(
      drive
  ))
  else $error("SYNC pull began away from the die's own frame start");

  // ADJUSTMENT LIMITS
  wire [9:0] adjust_size = lock_adjust_o[9] ? -lock_adjust_o : lock_adjust_o;

  adjust_within_slew :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_adjust_valid_o && !lock_fallback_o |-> adjust_size <= {2'b00, max_slew_i})
  else $error("adjust %0d beyond the slew limit %0d", lock_adjust_o, max_slew_i);

  // The interval counter steps one count. A heartbeat step needs a dead
  // line, which also stops the counter, and stays within the slew limit.
  adjust_one_in_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_adjust_valid_o && lock_fallback_o && !$past(
      data_dead, 3
  ) |-> adjust_size == 10'd1)
  else $error("fallback adjust %0d is not one count", lock_adjust_o);

  heartbeat_step_within_slew :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_adjust_valid_o && lock_fallback_o && $past(
      data_dead, 3
  ) |-> adjust_size <= {2'b00, max_slew_i})
  else $error("heartbeat step %0d beyond the slew limit %0d", lock_adjust_o, max_slew_i);

  adjust_only_follower :
  assert property (@(posedge clk) disable iff (!rst_n) lock_adjust_valid_o |-> !leader)
  else $error("adjust on the leader");

  // HELD TRIM
  // The trim may change in the cycle fallback starts, and after that only
  // with a heartbeat step on a dead line, one cycle ahead of the step.
  trim_held_in_fallback :
  assert property (@(posedge clk) disable iff (!rst_n) lock_fallback_o && $past(
      lock_fallback_o
  ) && !$stable(
      lock_trim_o
  ) |-> $past(
      data_dead, 2
  ) ##1 lock_adjust_valid_o)
  else $error("trim moved from %0d to %0d in fallback", $past(lock_trim_o), lock_trim_o);

  // TIMED POINT
  timed_point_on_leader :
  assert property (@(posedge clk) disable iff (!rst_n) lock_timed_o |-> $past(
      leader && dpwm_frame_count_i == 10'd128
  ))
  else $error("timed point away from count 128 of a leader");
  // LEAVING FALLBACK
  // Fallback ends at a switch, at the first frame start after the leader in
  // force changed, or when the die stops being a follower. After a new
  // leader the lock is reported low until a compensator window completes.
  wire follower = !enum_leader_i && (enum_sync_en_i || enum_acquire_i);
  logic [2:0] leader_index_q;
  logic leader_moved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leader_index_q <= '0;
      leader_moved_q <= 1'b0;
    end else begin
      leader_index_q <= enum_leader_index_i;
      if (leader_index_q != enum_leader_index_i) leader_moved_q <= 1'b1;
      else if (dpwm_frame_start_i) leader_moved_q <= 1'b0;
    end
  end

  fallback_left_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lock_fallback_o
  ) |-> $past(
      !follower || (dpwm_frame_start_i && (enum_cfg_switch_i || leader_moved_q))
  ))
  else $error("fallback left with no switch, new leader or mode change");

  unlocked_after_new_leader :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lock_fallback_o
  ) && $past(
      follower && !enum_cfg_switch_i
  ) |-> !lock_locked_o)
  else $error("lock reported in the first cycle after fallback was left for a new leader");

  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      lock_fallback_o
  ) && $past(
      follower && !enum_cfg_switch_i
  ));

  // ACQUISITION
  // One load for each rise of the acquire input, on a follower only.
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (!enum_acquire_i) loaded_q <= 1'b0;
    else if (lock_load_o) loaded_q <= 1'b1;
  end

  load_while_acquiring :
  assert property (@(posedge clk) disable iff (!rst_n) lock_load_o |-> $past(
      enum_acquire_i && !enum_leader_i
  ))
  else $error("count load without acquisition");

  load_once :
  assert property (@(posedge clk) disable iff (!rst_n) lock_load_o |-> !loaded_q)
  else $error("second count load in one acquisition");

  // PHASES WITH AN OFFSET
  // Outside the frame start of a switch or a late slot move a phase is
  // enabled only with its slot.
  slot_valid_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dpwm_frame_start_i && (enum_cfg_switch_i || seq_move_i || lock_full_switch_o)) |->
      (lock_slot_valid_o & ~seq_slot_valid_i) == '0)
  else $error("phase enabled without a slot, %b against %b", lock_slot_valid_o, seq_slot_valid_i);

  cover property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && enum_cfg_switch_i && (lock_slot_valid_o & ~seq_slot_valid_i) != '0);

  cover property (@(posedge clk) disable iff (!rst_n)
      dpwm_frame_start_i && seq_move_i && !enum_cfg_switch_i && lock_slot_valid_o != '0);

  // OFFSETS BELOW THE PERIOD IN FORCE
  // The period in force is what the timebase takes at a frame start, which is
  // also the only cycle in which the offsets change.
  logic [TIME_W-1:0] frame_period_q;
  logic frame_seen_q;
  wire [TIME_W-1:0] frame_period = dpwm_frame_start_i ? lock_period_o - lock_trim_o : frame_period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_period_q <= '0;
      frame_seen_q   <= 1'b0;
    end else if (dpwm_frame_start_i) begin
      frame_period_q <= lock_period_o - lock_trim_o;
      frame_seen_q   <= 1'b1;
    end
  end

  for (genvar phase = 0; phase < PHASES_PER_DIE; phase++) begin : g_phase
    offset_below_period :
    assert property (@(posedge clk) disable iff (!rst_n)
        (frame_seen_q && frame_period != '0) |-> (lock_offset_o[phase*TIME_W+:TIME_W] < frame_period))
    else
      $error(
          "phase %0d offset %h not below the period in force %h",
          phase,
          lock_offset_o[phase*TIME_W+:TIME_W],
          frame_period
      );
  end

endmodule

bind kvr_lock kvr_lock_checker #(
    .PHASES_PER_DIE(PHASES_PER_DIE)
) u_lock_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .sync_width_i       (sync_width_i),
    .max_slew_i         (max_slew_i),
    .enum_leader_i      (enum_leader_i),
    .enum_sync_en_i     (enum_sync_en_i),
    .enum_phases_i      (enum_phases_i),
    .enum_cfg_switch_i  (enum_cfg_switch_i),
    .enum_acquire_i     (enum_acquire_i),
    .enum_leader_index_i(enum_leader_index_i),
    .seq_slot_valid_i   (seq_slot_valid_i),
    .seq_move_i         (seq_move_i),
    .seq_full_phases_i  (seq_full_phases_i),
    .seq_full_held_i    (seq_full_held_i),
    .share_full_i       (share_full_i),
    .enum_shed_held_i   (enum_shed_held_i),
    .mark_taken         (u_mark.mark_taken),
    .mark_blind_start   (u_mark.mark_blind_start),
    .enum_exchange_i    (enum_exchange_i),
    .lock_mark_width    (lock_mark_width),
    .lock_full_switch_o (lock_full_switch_o),
    .lock_due_end_o     (lock_due_end_o),
    .lock_hold_o        (lock_hold_o),
    .lock_mark_wait     (lock_mark_wait),
    .dpwm_frame_start_i (dpwm_frame_start_i),
    .sync_pull_o        (sync_pull_o),
    .lock_period_o      (lock_period_o),
    .lock_adjust_o      (lock_adjust_o),
    .lock_adjust_valid_o(lock_adjust_valid_o),
    .lock_offset_o      (lock_offset_o),
    .lock_slot_valid_o  (lock_slot_valid_o),
    .lock_load_o        (lock_load_o),
    .lock_locked_o      (lock_locked_o),
    .lock_fallback_o    (lock_fallback_o),
    .lock_trim_o        (lock_trim_o),
    .lock_timed_o       (lock_timed_o),
    .dpwm_frame_count_i (dpwm_frame_count_i),
    .data_dead          (lock_data_dead)
);
