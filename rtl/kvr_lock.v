// Frame timing: SYNC, frequency compensation, slot offsets and fallback.
module kvr_lock #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    period_i,
    sync_width_i,
    line_delay_i,
    capture_window_i,
    max_slew_i,
    log2_m_i,
    loss_count_i,
    zero_bin_i,
    fallback_bin_i,
    blackout_i,
    enum_leader_i,
    enum_sync_en_i,
    enum_phases_i,
    enum_cfg_switch_i,
    enum_acquire_i,
    enum_leader_index_i,
    seq_slot_i,
    seq_slot_valid_i,
    seq_next_phases_i,
    seq_next_slot_i,
    seq_next_slot_valid_i,
    seq_next_ready_i,
    seq_move_i,
    seq_full_phases_i,
    seq_full_slot_i,
    seq_full_slot_valid_i,
    seq_full_held_i,
    share_full_i,
    enum_exchange_i,
    enum_shed_held_i,
    dpwm_frame_start_i,
    dpwm_frame_count_i,
    sync_sync_i,
    sync_pull_o,
    link_rx_sync_i,
    link_rx_quiet_i,
    rx_valid_i,
    rx_type_i,
    rx_timed_i,
    rx_own_i,
    lock_period_o,
    lock_adjust_o,
    lock_adjust_valid_o,
    lock_offset_o,
    lock_slot_valid_o,
    lock_load_o,
    lock_load_count_o,
    lock_locked_o,
    lock_fallback_o,
    lock_trim_o,
    lock_timed_o,
    lock_mark_ready_o,
    lock_full_switch_o,
    lock_due_end_o,
    lock_hold_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [KVR_TIME_W-1:0] period_i;
  input wire [7:0] sync_width_i;
  input wire [7:0] line_delay_i;
  input wire [7:0] capture_window_i;  // half width, counts
  input wire [7:0] max_slew_i;
  input wire [3:0] log2_m_i;
  input wire [3:0] loss_count_i;  // K
  input wire [7:0] zero_bin_i;
  input wire [7:0] fallback_bin_i;
  input wire [7:0] blackout_i;

  // STACK
  input wire enum_leader_i;
  input wire enum_sync_en_i;  // frames are running
  input wire [KVR_NPHASE_W-1:0] enum_phases_i;  // N
  input wire enum_cfg_switch_i;  // read at frame starts only
  input wire enum_acquire_i;  // align the frame timer on the next SYNC fall
  input wire [KVR_DIE_W-1:0] enum_leader_index_i;  // leader in force
  input wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_slot_i;
  input wire [PHASES_PER_DIE-1:0] seq_slot_valid_i;
  input wire [KVR_NPHASE_W-1:0] seq_next_phases_i;
  input wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_next_slot_i;
  input wire [PHASES_PER_DIE-1:0] seq_next_slot_valid_i;
  input wire seq_next_ready_i;
  input wire seq_move_i;  // pending slots move into force at this frame start
  input wire [KVR_NPHASE_W-1:0] seq_full_phases_i;
  input wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_full_slot_i;
  input wire [PHASES_PER_DIE-1:0] seq_full_slot_valid_i;
  input wire seq_full_held_i;
  input wire share_full_i;  // the full set is due
  input wire enum_exchange_i;  // a commit of ours waits for its GO
  input wire enum_shed_held_i;  // a shed commit of the members in force is pending

  // TIMEBASE
  input wire dpwm_frame_start_i;
  input wire [KVR_COUNT_W-1:0] dpwm_frame_count_i;

  // SYNC LINE
  input wire sync_sync_i;
  output wire sync_pull_o;

  // DATA LINE
  input wire link_rx_sync_i;  // start fall stamp
  input wire link_rx_quiet_i;
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  input wire rx_timed_i;  // SHARE timed start bit
  input wire rx_own_i;

  // OUTPUTS
  output wire [KVR_TIME_W-1:0] lock_period_o;
  output signed [KVR_COUNT_W-1:0] lock_adjust_o;
  output wire lock_adjust_valid_o;
  output wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_offset_o;
  output wire [PHASES_PER_DIE-1:0] lock_slot_valid_o;  // phase has an offset in force
  output wire lock_load_o;
  output wire [KVR_COUNT_W-1:0] lock_load_count_o;
  output wire lock_locked_o;
  output wire lock_fallback_o;
  output signed [KVR_TIME_W-1:0] lock_trim_o;
  output wire lock_timed_o;  // leader's timed SHARE point
  output wire lock_mark_ready_o;
  output wire lock_full_switch_o;  // frame start of a full switch
  output wire lock_due_end_o;  // full switch with phases enabled, or the end of the wait
  output wire lock_hold_o;  // phases held off after a full switch this die could not see

  localparam SLOT_STEPS = KVR_PHASE_W;
  localparam STEP_W = 3;
  localparam SETTINGS_W = KVR_TIME_W + KVR_NPHASE_W + PHASES_PER_DIE * (KVR_PHASE_W + 1);
  localparam ERROR_W = KVR_COUNT_W + 1;
  localparam STAMP_W = 26;
  localparam TRIM_W = 12;

  // MODES
  wire lock_leader = enum_leader_i && enum_sync_en_i;
  wire lock_follower = !enum_leader_i && (enum_sync_en_i || enum_acquire_i);

  reg lock_fallback_q;
  reg [3:0] lock_misses_q;
  reg lock_aligned_q;  // count loaded since enum_acquire_i rose
  reg lock_settled_q;  // a frame has started since the load

  wire lock_acquiring = lock_follower && enum_acquire_i && !lock_settled_q;

  wire lock_fall;
  wire lock_accept;
  wire signed [ERROR_W-1:0] lock_error;
  wire [STAMP_W-1:0] lock_stamp;
  wire lock_miss;
  wire lock_rise;
  wire [KVR_COUNT_W-1:0] lock_rise_time;
  wire lock_merged_rise;
  wire [KVR_COUNT_W-1:0] lock_merged_time;

  wire lock_tracking = lock_follower && !lock_fallback_q && !lock_acquiring;
  wire lock_lost = lock_tracking && lock_miss && (loss_count_i != 4'd0) &&
      (lock_misses_q + 4'd1 >= loss_count_i);
  wire lock_switch = dpwm_frame_start_i && enum_cfg_switch_i;

  // A switch that came before the pending slots were ready moves them at the
  // first frame start after ready, which the commit set must follow.
  wire lock_move = lock_switch || (dpwm_frame_start_i && seq_move_i);

  // NEW LEADER
  // A change of the leader in force means that one other die pulls SYNC
  // from now on. A die in fallback stops its own pulses at its next frame
  // start and follows that pulse through its capture window.
  reg [KVR_DIE_W-1:0] lock_leader_index_q;
  reg lock_relock_q;  // leader changed since the last frame start

  wire lock_relock = dpwm_frame_start_i && lock_relock_q && lock_follower && lock_fallback_q &&
      !enum_cfg_switch_i;
  wire lock_leave = lock_switch || lock_relock;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_leader_index_q <= {KVR_DIE_W{1'b0}};
      lock_relock_q <= 1'b0;
    end else begin
      lock_leader_index_q <= enum_leader_index_i;
      if (lock_leader_index_q != enum_leader_index_i) begin
        lock_relock_q <= 1'b1;
      end else if (dpwm_frame_start_i) begin
        lock_relock_q <= 1'b0;
      end
    end
  end
  wire [7:0] lock_mark_width;
  wire lock_mark_switch;
  wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_full_offset;
  wire [PHASES_PER_DIE-1:0] lock_full_used;
  wire lock_full_ready;
  wire lock_mark_hold;
  wire lock_mark_blind;
  wire [2:0] lock_mark_wait;  // frame starts since the full set became due
  wire lock_mark_due_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_fallback_q <= 1'b0;
      lock_misses_q   <= 4'd0;
    end else begin
      if (!lock_follower || lock_leave) begin
        lock_fallback_q <= 1'b0;
      end else if (lock_lost) begin
        lock_fallback_q <= 1'b1;
      end

      if (!lock_tracking || lock_accept || lock_lost) begin
        lock_misses_q <= 4'd0;
      end else if (lock_miss && lock_misses_q != 4'hf) begin
        lock_misses_q <= lock_misses_q + 4'd1;
      end
    end
  end

  // SYNC PULSE
  // The leader pulses every frame, and in fallback every die does. A die that
  // leaves fallback sends no pulse at that frame start. An align just after a
  // frame start gives a second frame start while the pulse runs, and that
  // one sends no pulse, so the pulse keeps its width.
  wire lock_drive_sync = lock_leader || lock_fallback_q;

  reg [7:0] lock_sync_left_q;
  reg lock_sync_pull_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_sync_left_q <= 8'd0;
      lock_sync_pull_q <= 1'b0;
    end else if (!lock_drive_sync || (lock_leave && !lock_leader)) begin
      lock_sync_left_q <= 8'd0;
      lock_sync_pull_q <= 1'b0;
    end else if (dpwm_frame_start_i && !lock_sync_pull_q) begin
      lock_sync_left_q <= lock_mark_width;
      lock_sync_pull_q <= |lock_mark_width;
    end else if (|lock_sync_left_q) begin
      lock_sync_left_q <= lock_sync_left_q - 8'd1;
      lock_sync_pull_q <= lock_sync_left_q != 8'd1;
    end
  end

  // FOLLOWER
  kvr_lock_follow u_follow (
      .clk                 (clk),
      .rst_n               (rst_n),
      .line_delay_i        (line_delay_i),
      .capture_window_i    (capture_window_i),
      .blackout_i          (blackout_i),
      .follow_run_i        (lock_follower && !lock_acquiring),
      .dpwm_frame_start_i  (dpwm_frame_start_i),
      .dpwm_frame_count_i  (dpwm_frame_count_i),
      .sync_sync_i         (sync_sync_i),
      .follow_fall_o       (lock_fall),
      .follow_accept_o     (lock_accept),
      .follow_error_o      (lock_error),
      .follow_stamp_o      (lock_stamp),
      .follow_miss_o       (lock_miss),
      .follow_rise_o       (lock_rise),
      .follow_rise_time_o  (lock_rise_time),
      .follow_merged_rise_o(lock_merged_rise),
      .follow_merged_time_o(lock_merged_time)
  );

  // ACQUISITION
  // The first fall sets the count to where the leader's frame puts it, which
  // is E when the fall is seen. The load reaches the count two cycles later.
  // Tracking waits for the next frame start, so the phase loop does not
  // correct the same fall a second time.
  reg lock_load_q;
  reg [KVR_COUNT_W-1:0] lock_load_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_aligned_q <= 1'b0;
      lock_settled_q <= 1'b0;
      lock_load_q <= 1'b0;
      lock_load_count_q <= {KVR_COUNT_W{1'b0}};
    end else begin
      if (!lock_follower || !enum_acquire_i) begin
        lock_aligned_q <= 1'b0;
        lock_settled_q <= 1'b0;
      end else begin
        if (lock_fall) begin
          lock_aligned_q <= 1'b1;
        end
        if (lock_aligned_q && !lock_load_q && dpwm_frame_start_i) begin
          lock_settled_q <= 1'b1;
        end
      end
      lock_load_q <= lock_follower && enum_acquire_i && !lock_aligned_q && lock_fall;
      lock_load_count_q <= {{(KVR_COUNT_W - 8) {1'b0}}, line_delay_i} + 10'd6;
    end
  end

  // PERIOD IN FORCE
  reg [KVR_TIME_W-1:0] lock_period_force_q;
  reg [KVR_TIME_W-1:0] lock_period_prev_q;
  reg [KVR_TIME_W-1:0] lock_period_q;

  wire signed [TRIM_W-1:0] lock_trim;
  wire lock_trimmed;
  wire lock_period_moved = lock_period_force_q != lock_period_prev_q;

  kvr_lock_comp u_comp (
      .clk            (clk),
      .rst_n          (rst_n),
      .log2_m_i       (log2_m_i),
      .zero_bin_i     (zero_bin_i),
      .comp_clear_i   (!lock_follower || lock_acquiring),
      .comp_run_i     (lock_tracking),
      .comp_restart_i (lock_period_moved),
      .comp_hold_i    (lock_lost),
      .comp_relock_i  (lock_relock),
      .comp_period_i  (lock_period_force_q),
      .follow_accept_i(lock_accept),
      .follow_stamp_i (lock_stamp),
      .follow_miss_i  (lock_miss),
      .comp_trim_o    (lock_trim),
      .comp_trimmed_o (lock_trimmed)
  );

  // MARK AND FULL SET
  kvr_lock_mark #(
      .PHASES_PER_DIE(PHASES_PER_DIE)
  ) u_mark (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sync_width_i         (sync_width_i),
      .line_delay_i         (line_delay_i),
      .capture_window_i     (capture_window_i),
      .mark_leader_i        (lock_leader),
      .mark_tracking_i      (lock_tracking),
      .mark_running_i       (enum_sync_en_i),
      .mark_commit_i        (lock_switch),
      .share_full_i         (share_full_i),
      .enum_exchange_i      (enum_exchange_i),
      .enum_phases_i        (enum_phases_i),
      .enum_shed_held_i     (enum_shed_held_i),
      .dpwm_frame_start_i   (dpwm_frame_start_i),
      .dpwm_frame_count_i   (dpwm_frame_count_i),
      .follow_fall_i        (lock_fall),
      .follow_accept_i      (lock_accept),
      .follow_rise_i        (lock_rise),
      .follow_rise_time_i   (lock_rise_time),
      .period_force_i       (lock_period_force_q),
      .seq_full_phases_i    (seq_full_phases_i),
      .seq_full_slot_i      (seq_full_slot_i),
      .seq_full_slot_valid_i(seq_full_slot_valid_i),
      .seq_full_held_i      (seq_full_held_i),
      .mark_width_o         (lock_mark_width),
      .mark_ready_o         (lock_mark_ready_o),
      .mark_switch_o        (lock_mark_switch),
      .mark_offset_o        (lock_full_offset),
      .mark_used_o          (lock_full_used),
      .mark_offsets_ready_o (lock_full_ready),
      .mark_hold_o          (lock_mark_hold),
      .mark_blind_o         (lock_mark_blind),
      .mark_wait_o          (lock_mark_wait),
      .mark_due_end_o       (lock_mark_due_end)
  );

  // FALLBACK
  // The interval counter runs while the line shows falls.
  wire lock_data_dead;
  wire lock_step_valid;
  wire lock_step_late;

  kvr_lock_fallback u_fallback (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sync_width_i         (sync_width_i),
      .fallback_bin_i       (fallback_bin_i),
      .fallback_run_i       (lock_follower && lock_fallback_q && !lock_data_dead),
      .dpwm_frame_start_i   (dpwm_frame_start_i),
      .follow_accept_i      (lock_accept),
      .follow_error_i       (lock_error),
      .follow_rise_i        (lock_merged_rise),
      .follow_rise_time_i   (lock_merged_time),
      .fallback_step_valid_o(lock_step_valid),
      .fallback_step_late_o (lock_step_late)
  );

  // DATA TIMING
  wire lock_data_step_valid;
  wire signed [KVR_COUNT_W-1:0] lock_data_step;
  wire signed [TRIM_W-1:0] lock_data_trim;

  kvr_lock_data u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_delay_i      (line_delay_i),
      .max_slew_i        (max_slew_i),
      .loss_count_i      (loss_count_i),
      .data_leader_i     (lock_leader),
      .data_run_i        (lock_follower && lock_fallback_q),
      .dpwm_frame_start_i(dpwm_frame_start_i),
      .dpwm_frame_count_i(dpwm_frame_count_i),
      .follow_fall_i     (lock_fall),
      .link_rx_sync_i    (link_rx_sync_i),
      .link_rx_quiet_i   (link_rx_quiet_i),
      .rx_valid_i        (rx_valid_i),
      .rx_type_i         (rx_type_i),
      .rx_timed_i        (rx_timed_i),
      .rx_own_i          (rx_own_i),
      .data_timed_o      (lock_timed_o),
      .data_dead_o       (lock_data_dead),
      .data_step_valid_o (lock_data_step_valid),
      .data_step_o       (lock_data_step),
      .data_trim_o       (lock_data_trim)
  );

  // ADJUSTMENT
  // The phase error is clamped to the slew limit. In fallback the interval
  // counter moves the frame by one count instead, or with a dead SYNC line
  // the leader's timed heartbeat moves it.
  wire signed [ERROR_W-1:0] lock_slew = $signed({{(ERROR_W - 8) {1'b0}}, max_slew_i});

  reg signed [KVR_COUNT_W-1:0] lock_adjust_q;
  reg lock_adjust_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_adjust_q <= {KVR_COUNT_W{1'b0}};
      lock_adjust_valid_q <= 1'b0;
    end else if (lock_tracking && lock_accept) begin
      lock_adjust_valid_q <= 1'b1;
      if (lock_error > lock_slew) begin
        lock_adjust_q <= lock_slew[KVR_COUNT_W-1:0];
      end else if (lock_error < -lock_slew) begin
        lock_adjust_q <= -lock_slew[KVR_COUNT_W-1:0];
      end else begin
        lock_adjust_q <= lock_error[KVR_COUNT_W-1:0];
      end
    end else if (lock_follower && lock_fallback_q && lock_data_step_valid) begin
      lock_adjust_valid_q <= 1'b1;
      lock_adjust_q <= lock_data_step;
    end else if (lock_follower && lock_fallback_q && lock_step_valid) begin
      lock_adjust_valid_q <= 1'b1;
      lock_adjust_q <= lock_step_late ? -10'sd1 : 10'sd1;
    end else begin
      lock_adjust_valid_q <= 1'b0;
      lock_adjust_q <= {KVR_COUNT_W{1'b0}};
    end
  end

  // SET ENGINE
  // One divider and one multiplier serve two kinds of set: the set of the
  // current settings, which is armed and applied at a frame start, and the
  // set of a pending configuration, which is held until its switch. The
  // snapshot covers everything an offset depends on.
  wire [SETTINGS_W-1:0] lock_settings = {period_i, enum_phases_i, seq_slot_i, seq_slot_valid_i};
  wire [SETTINGS_W-1:0] lock_next_settings = {
    lock_period_force_q, seq_next_phases_i, seq_next_slot_i, seq_next_slot_valid_i
  };

  reg [SETTINGS_W-1:0] lock_snapshot_q;
  reg lock_snapshot_valid_q;
  reg lock_calc_busy_q;
  reg lock_calc_commit_q;  // set in progress is a commit set
  reg lock_mul_busy_q;
  reg [STEP_W-1:0] lock_mul_step_q;
  reg lock_armed_q;
  reg lock_armed_shown_q;  // lock_period_o already carries the armed period
  reg lock_commit_held_q;
  reg lock_applied_q;  // a set has been applied since reset

  wire lock_div_done;
  wire lock_div_busy;
  wire lock_mul_done = lock_mul_busy_q && (lock_mul_step_q == SLOT_STEPS - 1);
  wire lock_settings_match = lock_snapshot_valid_q && (lock_settings == lock_snapshot_q);
  wire lock_next_match = lock_snapshot_valid_q && (lock_next_settings == lock_snapshot_q);
  wire lock_engine_free = !lock_calc_busy_q && !lock_div_busy && !lock_armed_q;

  wire lock_start_commit = lock_engine_free && seq_next_ready_i &&
      !(lock_commit_held_q && lock_next_match);
  wire lock_start_current = lock_engine_free && !seq_next_ready_i && !lock_settings_match;
  wire lock_calc_start = lock_start_commit || lock_start_current;

  wire lock_apply_commit = lock_move && lock_commit_held_q && lock_next_match;
  wire lock_apply_armed = dpwm_frame_start_i && lock_armed_shown_q && !lock_apply_commit;
  wire lock_apply = lock_apply_commit || lock_apply_armed;

  // SLOT LENGTH
  wire [KVR_TIME_W-1:0] lock_div_quotient;
  wire [KVR_TIME_W-1:0] lock_div_period = lock_start_commit ? lock_period_force_q : period_i;
  wire [KVR_NPHASE_W-1:0] lock_div_phases = lock_start_commit ? seq_next_phases_i : enum_phases_i;

  kvr_div #(
      .DIVIDEND_W(KVR_TIME_W),
      .DIVISOR_W (KVR_NPHASE_W)
  ) u_slot_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .div_start_i   (lock_calc_start),
      .div_dividend_i(lock_div_period),
      .div_divisor_i (lock_div_phases),
      .div_busy_o    (lock_div_busy),
      .div_done_o    (lock_div_done),
      .div_quotient_o(lock_div_quotient)
  );

  reg [KVR_TIME_W-1:0] lock_slot_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_snapshot_q <= {SETTINGS_W{1'b0}};
      lock_snapshot_valid_q <= 1'b0;
      lock_calc_busy_q <= 1'b0;
      lock_calc_commit_q <= 1'b0;
      lock_mul_busy_q <= 1'b0;
      lock_mul_step_q <= {STEP_W{1'b0}};
      lock_slot_len_q <= {KVR_TIME_W{1'b0}};
      lock_armed_q <= 1'b0;
      lock_armed_shown_q <= 1'b0;
      lock_commit_held_q <= 1'b0;
      lock_applied_q <= 1'b0;
      lock_period_force_q <= {KVR_TIME_W{1'b0}};
    end else begin
      if (lock_calc_start) begin
        lock_snapshot_q <= lock_start_commit ? lock_next_settings : lock_settings;
        lock_snapshot_valid_q <= 1'b1;
        lock_calc_busy_q <= 1'b1;
        lock_calc_commit_q <= lock_start_commit;
        lock_commit_held_q <= 1'b0;
      end else if (lock_div_done) begin
        lock_slot_len_q <= lock_div_quotient;
        lock_mul_busy_q <= 1'b1;
        lock_mul_step_q <= {STEP_W{1'b0}};
      end else if (lock_mul_busy_q) begin
        lock_mul_step_q <= lock_mul_step_q + 1'b1;
        if (lock_mul_done) begin
          lock_mul_busy_q  <= 1'b0;
          lock_calc_busy_q <= 1'b0;
        end
      end

      // ready set: hold a commit set, arm a current one, or drop it
      if (lock_mul_done && lock_calc_commit_q) begin
        lock_commit_held_q <= seq_next_ready_i && lock_next_match;
      end else if (lock_apply_commit || !seq_next_ready_i) begin
        lock_commit_held_q <= 1'b0;
      end

      // A commit set that finishes after its switch matches the current
      // settings by then, so it is armed like a current set.
      if (lock_mul_done && !seq_next_ready_i && lock_settings_match) begin
        lock_armed_q <= 1'b1;
        lock_period_force_q <= lock_snapshot_q[SETTINGS_W-1-:KVR_TIME_W];
      end else if (lock_apply_armed) begin
        lock_armed_q <= 1'b0;
      end else if (!lock_applied_q && !lock_armed_q) begin
        lock_period_force_q <= period_i;
      end
      lock_armed_shown_q <= lock_armed_q && !lock_apply_armed;

      if (lock_apply) begin
        lock_applied_q <= 1'b1;
      end
    end
  end

  // OFFSETS
  // Each phase multiplies its slot by the slot length with one shift-add
  // per cycle, most significant slot bit first.
  wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_product;
  wire [PHASES_PER_DIE-1:0] lock_product_used;

  reg [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_offset_q;
  reg [PHASES_PER_DIE-1:0] lock_used_q;
  reg lock_stale_q;  // slots moved at a switch ahead of their offsets

  genvar phase;
  generate
    for (phase = 0; phase < PHASES_PER_DIE; phase = phase + 1) begin : g_phase
      wire [KVR_PHASE_W-1:0] slot = lock_snapshot_q[PHASES_PER_DIE+phase*KVR_PHASE_W+:KVR_PHASE_W];
      wire slot_valid = lock_snapshot_q[phase];
      wire [KVR_NPHASE_W-1:0] phases = lock_snapshot_q[PHASES_PER_DIE*(KVR_PHASE_W+1)+:KVR_NPHASE_W];

      // a slot outside 0 to N-1 gets offset 0
      wire slot_used = slot_valid && ({1'b0, slot} < phases);
      wire [KVR_PHASE_W-1:0] slot_bits = slot << lock_mul_step_q;
      wire multiplier_bit = slot_used && slot_bits[KVR_PHASE_W-1];

      reg [KVR_TIME_W-1:0] product_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (lock_div_done) begin
          product_q <= {KVR_TIME_W{1'b0}};
        end else if (lock_mul_busy_q) begin
          product_q <= {product_q[KVR_TIME_W-2:0], 1'b0} + (multiplier_bit ? lock_slot_len_q : {KVR_TIME_W{1'b0}});
        end
      end

      assign lock_product[phase*KVR_TIME_W+:KVR_TIME_W] = product_q;
      assign lock_product_used[phase] = slot_used;
    end
  endgenerate

  // A commit switch or move in the same frame start wins over a full switch.
  wire lock_full_switch = lock_mark_switch && !lock_move;
  wire lock_apply_full = lock_full_switch && lock_full_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_offset_q <= {PHASES_PER_DIE * KVR_TIME_W{1'b0}};
      lock_used_q   <= {PHASES_PER_DIE{1'b0}};
      lock_stale_q  <= 1'b0;
    end else begin
      if (lock_apply_full) begin
        lock_offset_q <= lock_full_offset;
        lock_used_q   <= lock_full_used;
      end else if (lock_apply) begin
        lock_offset_q <= lock_product;
        lock_used_q   <= lock_product_used;
      end

      if (lock_move) begin
        lock_stale_q <= !lock_apply_commit && seq_next_ready_i;
      end else if (lock_full_switch) begin
        lock_stale_q <= !lock_full_ready;
      end else if (lock_apply) begin
        lock_stale_q <= 1'b0;
      end
    end
  end

  // The channels compare the offset in the frame start cycle too, so a set
  // being applied is shown from that cycle. A switch that applies no commit
  // set fires no phase in its frame start cycle, and none until the next set
  // when the sequencer's slots moved there.
  wire [PHASES_PER_DIE*KVR_TIME_W-1:0] lock_offset_shown = lock_apply_full ? lock_full_offset :
      lock_apply ? lock_product : lock_offset_q;
  wire [PHASES_PER_DIE-1:0] lock_used_shown = lock_apply_full ? lock_full_used :
      lock_apply ? lock_product_used : lock_used_q;
  wire [PHASES_PER_DIE-1:0] lock_slot_used = lock_move ?
      (lock_used_shown & {PHASES_PER_DIE{lock_apply_commit}}) :
      lock_full_switch ? (lock_used_shown & {PHASES_PER_DIE{lock_full_ready}}) :
      (lock_used_shown & seq_slot_valid_i & {PHASES_PER_DIE{lock_apply || !lock_stale_q}});
  wire [PHASES_PER_DIE-1:0] lock_slot_valid = lock_slot_used & {PHASES_PER_DIE{!lock_mark_hold}};

  // PERIOD OUT
  // The trim is 0 outside the follower mode, so the leader sends the period
  // in force untrimmed. Until the first set is armed the setting passes
  // straight through, so the first frame after reset has its full length.
  // The heartbeat trim is 0 outside fallback.
  wire signed [KVR_TIME_W-1:0] lock_trim_long = {
    {(KVR_TIME_W - TRIM_W) {lock_trim[TRIM_W-1]}}, lock_trim
  } + {{(KVR_TIME_W - TRIM_W) {lock_data_trim[TRIM_W-1]}}, lock_data_trim};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_period_prev_q <= {KVR_TIME_W{1'b0}};
      lock_period_q <= {KVR_TIME_W{1'b0}};
    end else begin
      lock_period_prev_q <= lock_period_force_q;
      lock_period_q <= lock_period_force_q + lock_trim_long;
    end
  end

  // OUTPUTS
  assign sync_pull_o = lock_sync_pull_q;
  assign lock_period_o = (lock_applied_q || lock_armed_shown_q) ? lock_period_q : period_i;
  assign lock_adjust_o = lock_adjust_q;
  assign lock_adjust_valid_o = lock_adjust_valid_q;
  assign lock_offset_o = lock_offset_shown;
  assign lock_slot_valid_o = lock_slot_valid;
  assign lock_load_o = lock_load_q;
  assign lock_load_count_o = lock_load_count_q;
  assign lock_locked_o = lock_leader || (lock_tracking && lock_trimmed && lock_misses_q == 4'd0);
  assign lock_fallback_o = lock_fallback_q;
  assign lock_trim_o = lock_trim_long;
  assign lock_full_switch_o = lock_mark_switch;
  assign lock_due_end_o = lock_mark_due_end;
  assign lock_hold_o = lock_mark_blind;

endmodule
