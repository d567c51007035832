// Marked SYNC pulse, full switch and the offsets of the full set.
module kvr_lock_mark #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    sync_width_i,
    line_delay_i,
    capture_window_i,
    mark_leader_i,
    mark_tracking_i,
    mark_running_i,
    mark_commit_i,
    share_full_i,
    enum_exchange_i,
    enum_phases_i,
    enum_shed_held_i,
    dpwm_frame_start_i,
    dpwm_frame_count_i,
    follow_fall_i,
    follow_accept_i,
    follow_rise_i,
    follow_rise_time_i,
    period_force_i,
    seq_full_phases_i,
    seq_full_slot_i,
    seq_full_slot_valid_i,
    seq_full_held_i,
    mark_width_o,
    mark_ready_o,
    mark_switch_o,
    mark_offset_o,
    mark_used_o,
    mark_offsets_ready_o,
    mark_hold_o,
    mark_blind_o,
    mark_wait_o,
    mark_due_end_o
);
  `include "kvr_widths.vh"

  localparam SLOT_STEPS = KVR_PHASE_W;
  localparam STEP_W = 3;
  localparam SETTINGS_W = KVR_TIME_W + KVR_NPHASE_W + PHASES_PER_DIE * (KVR_PHASE_W + 1);
  localparam WAIT_W = 3;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [7:0] sync_width_i;
  input wire [7:0] line_delay_i;
  input wire [7:0] capture_window_i;

  // MODES
  input wire mark_leader_i;
  input wire mark_tracking_i;  // follower outside fallback and acquisition
  input wire mark_running_i;  // frames are running
  input wire mark_commit_i;  // frame start of a commit switch

  // STACK
  input wire share_full_i;  // the full set is due on this die
  input wire enum_exchange_i;  // a commit of ours waits for its GO
  input wire [KVR_NPHASE_W-1:0] enum_phases_i;  // N in force
  input wire enum_shed_held_i;  // a shed commit of the members in force is pending

  // TIMEBASE AND SYNC EDGES
  input wire dpwm_frame_start_i;
  input wire [KVR_COUNT_W-1:0] dpwm_frame_count_i;
  input wire follow_fall_i;
  input wire follow_accept_i;
  input wire follow_rise_i;
  input wire [KVR_COUNT_W-1:0] follow_rise_time_i;  // cycles from the fall to the rise

  // FULL SET
  input wire [KVR_TIME_W-1:0] period_force_i;
  input wire [KVR_NPHASE_W-1:0] seq_full_phases_i;
  input wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_full_slot_i;
  input wire [PHASES_PER_DIE-1:0] seq_full_slot_valid_i;
  input wire seq_full_held_i;

  // OUTPUTS
  output wire [7:0] mark_width_o;  // width of a pulse that starts at this frame start
  output wire mark_ready_o;
  output wire mark_switch_o;  // frame start of a full switch
  output wire [PHASES_PER_DIE*KVR_TIME_W-1:0] mark_offset_o;
  output wire [PHASES_PER_DIE-1:0] mark_used_o;
  output wire mark_offsets_ready_o;
  output wire mark_hold_o;  // phases held off, in force from this cycle
  output wire mark_blind_o;  // phases held off since an earlier frame start
  output wire [WAIT_W-1:0] mark_wait_o;  // frame starts since the full set became due
  output wire mark_due_end_o;  // full switch with phases enabled, or the end of the wait

  // FULL-SET OFFSETS
  wire [SETTINGS_W-1:0] mark_settings = {
    period_force_i, seq_full_phases_i, seq_full_slot_i, seq_full_slot_valid_i
  };

  reg [SETTINGS_W-1:0] mark_snapshot_q;
  reg mark_snapshot_valid_q;
  reg mark_calc_busy_q;
  reg mark_mul_busy_q;
  reg [STEP_W-1:0] mark_mul_step_q;
  reg [KVR_TIME_W-1:0] mark_slot_len_q;

  wire mark_div_busy;
  wire mark_div_done;
  wire [KVR_TIME_W-1:0] mark_div_quotient;
  wire mark_mul_done = mark_mul_busy_q && (mark_mul_step_q == SLOT_STEPS - 1);
  wire mark_settings_match = mark_snapshot_valid_q && (mark_settings == mark_snapshot_q);
  wire mark_calc_start = !mark_calc_busy_q && !mark_div_busy && !mark_settings_match;
  wire mark_offsets_ready = mark_settings_match && !mark_calc_busy_q;

  kvr_div #(
      .DIVIDEND_W(KVR_TIME_W),
      .DIVISOR_W (KVR_NPHASE_W)
  ) u_full_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .div_start_i   (mark_calc_start),
      .div_dividend_i(period_force_i),
      .div_divisor_i (seq_full_phases_i),
      .div_busy_o    (mark_div_busy),
      .div_done_o    (mark_div_done),
      .div_quotient_o(mark_div_quotient)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_snapshot_q <= {SETTINGS_W{1'b0}};
      mark_snapshot_valid_q <= 1'b0;
      mark_calc_busy_q <= 1'b0;
      mark_mul_busy_q <= 1'b0;
      mark_mul_step_q <= {STEP_W{1'b0}};
      mark_slot_len_q <= {KVR_TIME_W{1'b0}};
    end else if (mark_calc_start) begin
      mark_snapshot_q <= mark_settings;
      mark_snapshot_valid_q <= 1'b1;
      mark_calc_busy_q <= 1'b1;
    end else if (mark_div_done) begin
      mark_slot_len_q <= mark_div_quotient;
      mark_mul_busy_q <= 1'b1;
      mark_mul_step_q <= {STEP_W{1'b0}};
    end else if (mark_mul_busy_q) begin
      mark_mul_step_q <= mark_mul_step_q + 1'b1;
      if (mark_mul_done) begin
        mark_mul_busy_q  <= 1'b0;
        mark_calc_busy_q <= 1'b0;
      end
    end
  end

  genvar phase;
  generate
    for (phase = 0; phase < PHASES_PER_DIE; phase = phase + 1) begin : g_phase
      wire [KVR_PHASE_W-1:0] slot = mark_snapshot_q[PHASES_PER_DIE+phase*KVR_PHASE_W+:KVR_PHASE_W];
      wire slot_valid = mark_snapshot_q[phase];
      wire [KVR_NPHASE_W-1:0] phases = mark_snapshot_q[PHASES_PER_DIE*(KVR_PHASE_W+1)+:KVR_NPHASE_W];
      wire slot_used = slot_valid && ({1'b0, slot} < phases);
      wire [KVR_PHASE_W-1:0] slot_bits = slot << mark_mul_step_q;
      wire multiplier_bit = slot_used && slot_bits[KVR_PHASE_W-1];

      reg [KVR_TIME_W-1:0] product_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (mark_div_done) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (mark_mul_busy_q) begin
          product_q <= {product_q[KVR_TIME_W-2:0], 1'b0} + (multiplier_bit ? mark_slot_len_q : {KVR_TIME_W{1'b0}});
        end
      end

      assign mark_offset_o[phase*KVR_TIME_W+:KVR_TIME_W] = product_q;
      assign mark_used_o[phase] = slot_used;
    end
  endgenerate

  // LEADER MARK
  wire mark_width_ok = (sync_width_i >= 8'd4) && (sync_width_i <= 8'd127);
  wire mark_ready = mark_leader_i && seq_full_held_i && mark_offsets_ready && mark_width_ok;

  reg mark_sent_q;
  reg mark_seen_q;
  reg mark_plain_q;  // the accepted pulse of this frame measured plain
  reg mark_due_q;  // the leader may have been due at this frame's start
  reg mark_blind_q;

  // NEED FOR THE FULL SET
  // Only the frame start cycle reads it. N and the held commit change at
  // frame-numbered switches, so every die sees the same need at a given
  // frame start, and across a drop's F it stays up.
  wire mark_need = !seq_full_held_i || (enum_phases_i != seq_full_phases_i) || enum_shed_held_i;

  // FOLLOWER MARK
  // The low time counts from the accepted fall, so a fall outside the
  // capture window never marks a pulse. A low time off both bands can be a
  // merged pulse of a die in fallback, so it reads as unknown.
  reg mark_open_q;  // the last counted fall was accepted and has not risen
  wire [KVR_COUNT_W-1:0] mark_plain_low = {2'b00, sync_width_i} - 1'b1;
  wire [KVR_COUNT_W-1:0] mark_plain_high = {2'b00, sync_width_i} + 1'b1;
  wire [KVR_COUNT_W-1:0] mark_wide_low = {1'b0, sync_width_i, 1'b0} - 1'b1;
  wire [KVR_COUNT_W-1:0] mark_wide_high = {1'b0, sync_width_i, 1'b0} + 1'b1;
  wire mark_wide = follow_rise_i && mark_open_q && (follow_rise_time_i >= mark_wide_low) &&
      (follow_rise_time_i <= mark_wide_high);
  wire mark_narrow = follow_rise_i && mark_open_q && (follow_rise_time_i >= mark_plain_low) &&
      (follow_rise_time_i <= mark_plain_high);

  // SECOND FALL
  // Falls are counted from one due limit to the next, which spans the early
  // and the late part of a capture window. Two falls there mean another
  // die's pulse, so the reading of that frame is unknown.
  reg [1:0] mark_falls_q;
  reg mark_double_q;  // two falls in the window of this frame's pulse

  // UNKNOWN SWITCH
  // The all-on ends on two dies up to a line delay and a synchronizer cycle
  // apart, and a die's frames lie within the capture window of the leader's,
  // so the leader cannot have been due at its frame start unless this die
  // was due by count W + LINE_DELAY + DUE_SKEW. A follower that needs the
  // full set and has no plain or marked reading of that frame's pulse takes
  // the next frame start as a full switch with its phases held off, and
  // repeats it at every frame start, which overrides any shed commit it
  // holds, until the wait below, a commit switch or a mark ends it.
  localparam [KVR_COUNT_W-1:0] DUE_SKEW = 10'd16;
  wire [KVR_COUNT_W-1:0] mark_window_limit = {2'b00, capture_window_i} + DUE_SKEW;
  wire [KVR_COUNT_W-1:0] mark_due_limit = mark_window_limit + {2'b00, line_delay_i};
  wire mark_window_end = !dpwm_frame_start_i && (dpwm_frame_count_i == mark_window_limit);
  wire mark_taken = mark_tracking_i && mark_width_ok && mark_due_q && mark_seen_q && !mark_double_q;
  wire mark_known = mark_tracking_i && (mark_seen_q || mark_plain_q) && !mark_double_q;

  // WAIT FOR THE MARK
  // Every die, the leader too, counts frame starts from the first one that
  // closes a due frame. The due frames of two dies differ by at most one, so
  // a die that needs the full set by WAIT_HOLD holds its phases off for one
  // frame and takes the full set at WAIT_SWITCH, and no die then meets a
  // phase of another set in its slot. A mark does not end the wait: a die
  // that switched at one switches again at WAIT_SWITCH, so the last switch
  // of every die lies within a frame of the others' and overrides a shed
  // commit taken after the mark.
  localparam [WAIT_W-1:0] WAIT_HOLD = 3'd5;
  localparam [WAIT_W-1:0] WAIT_SWITCH = 3'd6;
  reg [WAIT_W-1:0] mark_wait_q;  // 0 while not waiting
  reg mark_marked_q;  // a full switch from a mark in this wait
  wire mark_own = mark_sent_q && mark_leader_i;
  wire mark_marked = dpwm_frame_start_i && (mark_own || mark_taken);
  wire mark_wait_hold = dpwm_frame_start_i && mark_running_i && (mark_wait_q == WAIT_HOLD) &&
      mark_need;
  wire mark_wait_end = dpwm_frame_start_i && mark_running_i && (mark_wait_q == WAIT_SWITCH);

  wire mark_blind_start = dpwm_frame_start_i &&
      ((!mark_leader_i && mark_due_q && !mark_known && mark_need) || mark_wait_hold);
  wire mark_blind_end = !mark_running_i || mark_commit_i || mark_marked ||
      (mark_wait_end && seq_full_held_i);
  wire mark_blind = mark_blind_start || (dpwm_frame_start_i && mark_blind_q);

  wire mark_switch = dpwm_frame_start_i && seq_full_held_i && (mark_own || mark_taken ||
      mark_blind || (mark_wait_end && (mark_need || mark_marked_q)));

  // Only the end of the wait ends the share unit's due flag, and the due
  // input falls a cycle later, so the frame that it begins is not due.
  reg mark_ended_q;
  wire mark_due_end = mark_wait_end;
  wire mark_send = dpwm_frame_start_i && mark_ready && share_full_i && mark_need &&
      !enum_exchange_i && !mark_switch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_sent_q <= 1'b0;
      mark_seen_q <= 1'b0;
      mark_plain_q <= 1'b0;
      mark_open_q <= 1'b0;
      mark_due_q <= 1'b0;
      mark_blind_q <= 1'b0;
      mark_falls_q <= 2'd0;
      mark_double_q <= 1'b0;
      mark_ended_q <= 1'b0;
      mark_wait_q <= {WAIT_W{1'b0}};
      mark_marked_q <= 1'b0;
    end else begin
      if (dpwm_frame_start_i) begin
        mark_sent_q <= mark_send;
      end else if (!mark_leader_i) begin
        mark_sent_q <= 1'b0;
      end

      if (dpwm_frame_start_i || !mark_tracking_i) begin
        mark_seen_q  <= 1'b0;
        mark_plain_q <= 1'b0;
      end else begin
        if (mark_wide) begin
          mark_seen_q <= 1'b1;
        end
        if (mark_narrow) begin
          mark_plain_q <= 1'b1;
        end
      end

      if (follow_fall_i || follow_rise_i || !mark_tracking_i) begin
        mark_open_q <= 1'b0;
      end else if (follow_accept_i) begin
        mark_open_q <= 1'b1;
      end

      if (dpwm_frame_start_i) begin
        mark_due_q   <= share_full_i && !mark_due_end;
        mark_ended_q <= mark_due_end;
      end else if (!mark_ended_q && share_full_i && (dpwm_frame_count_i <= mark_due_limit)) begin
        mark_due_q <= 1'b1;
      end

      if (!mark_tracking_i) begin
        mark_falls_q  <= 2'd0;
        mark_double_q <= 1'b0;
      end else if (mark_window_end) begin
        mark_falls_q  <= {1'b0, follow_fall_i};
        mark_double_q <= (mark_falls_q == 2'd2) || ((mark_falls_q == 2'd1) && follow_fall_i);
      end else if (follow_fall_i && (mark_falls_q != 2'd2)) begin
        mark_falls_q <= mark_falls_q + 1'b1;
      end

      if (!mark_running_i || mark_wait_end) begin
        mark_wait_q <= {WAIT_W{1'b0}};
      end else if (dpwm_frame_start_i && (mark_wait_q != {WAIT_W{1'b0}} || mark_due_q)) begin
        mark_wait_q <= mark_wait_q + 1'b1;
      end

      if (!mark_running_i || mark_wait_end) begin
        mark_marked_q <= 1'b0;
      end else if (mark_marked && seq_full_held_i) begin
        mark_marked_q <= 1'b1;
      end

      if (mark_blind_end) begin
        mark_blind_q <= 1'b0;
      end else if (mark_blind_start) begin
        mark_blind_q <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign mark_width_o = mark_send ? {sync_width_i[6:0], 1'b0} : sync_width_i;
  assign mark_ready_o = mark_ready;
  assign mark_switch_o = mark_switch;
  assign mark_offsets_ready_o = mark_offsets_ready;
  assign mark_hold_o = (mark_blind_start || mark_blind_q) && !mark_blind_end;
  assign mark_blind_o = mark_blind_q;
  assign mark_wait_o = mark_wait_q;
  assign mark_due_end_o = mark_due_end;

endmodule
