// Unit testbench of the leader's shedding decision and the member table.
module tb_share_shed;
  parameter PHASES_PER_DIE = 4;
  parameter MAX_DIES = 8;

  localparam P = PHASES_PER_DIE;
  localparam FT_SHARE = 4'd12;
  localparam FT_CONFIG = 4'd1;
  localparam QUIET_FRAMES = 8;  // frame starts after an all-on without a shed request
  localparam REQ_LAG = 3;  // frame start cycle to request cycle
  localparam QUIET_BEFORE = 14;  // cycles kept free of table changes before a frame start
  localparam QUIET_AFTER = 4;  // and after one
  // Frames here last 30 to 70 cycles, so the lock stand-ins keep the flag of
  // a frame with a short capture window and a line delay that covers the
  // skew of the follower's end of the all-on.
  localparam CAPTURE_WINDOW = 8;
  localparam LINE_DELAY = 24;
  localparam FLAG_COUNTS = CAPTURE_WINDOW + LINE_DELAY + 16;
  localparam WAIT_HOLD = 6;  // D + 5, with D counted as 1
  localparam WAIT_END = 7;  // D + 6

  logic clk;
  logic rst_n;
  logic [11:0] shed_drop;
  logic [11:0] shed_add;
  logic [15:0] shed_dwell;
  logic frame_start;
  logic run;
  logic [2:0] index;
  logic [MAX_DIES-1:0] members;
  logic leader;
  logic busy;
  logic [5:0] active_count;
  logic all_on;
  logic rx_valid;
  logic [3:0] rx_type;
  logic [7:0] rx_id;
  logic [23:0] rx_payload;
  wire tx_req;
  wire [3:0] tx_type;
  wire [7:0] tx_id;
  wire [23:0] tx_payload;
  wire [P-1:0] absent;
  wire [P*10-1:0] phase_avg;
  wire signed [15:0] share_err;
  wire [P*12-1:0] trim;
  wire heartbeat;
  wire shed_req;
  wire [5:0] shed_count;
  logic mark_ready;
  logic full_switch;
  logic due_end;
  wire share_full;

  // second die, a follower, for the agreement of the full-set-due flag
  logic all_on_follower;
  logic busy_follower;
  logic follower_misses;  // frames of missed_die do not reach the follower
  logic [2:0] missed_die;
  wire tx_req_follower;
  wire [3:0] tx_type_follower;
  wire [7:0] tx_id_follower;
  wire [23:0] tx_payload_follower;
  wire [P-1:0] absent_follower;
  wire [P*10-1:0] phase_avg_follower;
  wire signed [15:0] share_err_follower;
  wire [P*12-1:0] trim_follower;
  wire heartbeat_follower;
  wire shed_req_follower;
  wire [5:0] shed_count_follower;
  logic full_switch_follower;
  logic shed_held_leader;  // enumeration's pending shed commit, not overridden
  logic shed_held_follower;
  logic due_end_follower;
  wire share_full_follower;

  kvr_share #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .share_gain_i       (8'd4),
      .ki_i               (16'h40),
      .trim_gain_i        (8'd4),
      .trim_limit_i       (12'd256),
      .share_interval_i   (16'd0),
      .shed_drop_i        (shed_drop),
      .shed_add_i         (shed_add),
      .shed_dwell_i       (shed_dwell),
      .isense_i           ('0),
      .isense_valid_i     ('0),
      .dpwm_frame_start_i (frame_start),
      .enum_run_i         (run),
      .enum_index_i       (index),
      .enum_epoch_i       (5'd3),
      .active_mask_i      ('1),
      .live_mask_i        ('1),
      .enum_leader_i      (leader),
      .enum_members_i     (members),
      .enum_commit_busy_i (busy),
      .enum_active_count_i(active_count),
      .vloop_all_on_i     (all_on),
      .lock_timed_i       (1'b1),
      .link_bus_clear_i   (1'b1),
      .rx_valid_i         (rx_valid),
      .rx_type_i          (rx_type),
      .rx_id_i            (rx_id),
      .rx_payload_i       (rx_payload),
      .tx_req_o           (tx_req),
      .tx_type_o          (tx_type),
      .tx_id_o            (tx_id),
      .tx_payload_o       (tx_payload),
      .tx_done_i          (1'b0),
      .share_absent_o     (absent),
      .share_phase_avg_o  (phase_avg),
      .share_err_o        (share_err),
      .share_trim_o       (trim),
      .share_heartbeat_o  (heartbeat),
      .share_shed_req_o   (shed_req),
      .share_shed_count_o (shed_count),
      .lock_mark_ready_i  (mark_ready),
      .lock_full_switch_i (full_switch),
      .lock_due_end_i     (due_end),
      .enum_shed_held_i   (shed_held_leader),
      .share_shed_full_o  (share_full)
  );

  kvr_share #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) follower (
      .clk                (clk),
      .rst_n              (rst_n),
      .share_gain_i       (8'd4),
      .ki_i               (16'h40),
      .trim_gain_i        (8'd4),
      .trim_limit_i       (12'd256),
      .share_interval_i   (16'd0),
      .shed_drop_i        (shed_drop),
      .shed_add_i         (shed_add),
      .shed_dwell_i       (shed_dwell),
      .isense_i           ('0),
      .isense_valid_i     ('0),
      .dpwm_frame_start_i (frame_start),
      .enum_run_i         (run),
      .enum_index_i       (index + 3'd1),
      .enum_epoch_i       (5'd3),
      .active_mask_i      ('1),
      .live_mask_i        ('1),
      .enum_leader_i      (1'b0),
      .enum_members_i     (members),
      .enum_commit_busy_i (busy_follower),
      .enum_active_count_i(active_count),
      .vloop_all_on_i     (all_on_follower),
      .lock_timed_i       (1'b1),
      .link_bus_clear_i   (1'b1),
      .rx_valid_i         (rx_valid && !(follower_misses && rx_id[7:5] == missed_die)),
      .rx_type_i          (rx_type),
      .rx_id_i            (rx_id),
      .rx_payload_i       (rx_payload),
      .tx_req_o           (tx_req_follower),
      .tx_type_o          (tx_type_follower),
      .tx_id_o            (tx_id_follower),
      .tx_payload_o       (tx_payload_follower),
      .tx_done_i          (1'b0),
      .share_absent_o     (absent_follower),
      .share_phase_avg_o  (phase_avg_follower),
      .share_err_o        (share_err_follower),
      .share_trim_o       (trim_follower),
      .share_heartbeat_o  (heartbeat_follower),
      .share_shed_req_o   (shed_req_follower),
      .share_shed_count_o (shed_count_follower),
      .lock_mark_ready_i  (mark_ready),
      .lock_full_switch_i (full_switch_follower),
      .lock_due_end_i     (due_end_follower),
      .enum_shed_held_i   (shed_held_follower),
      .share_shed_full_o  (share_full_follower)
  );

  always begin
    clk = 1'b0;
    #1;
    clk = 1'b1;
    #1;
  end

  int errors;
  int checks;
  longint cycle;

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
  endtask

  // FRAME SOURCE
  int frame_left;
  int frame_age;
  int frame_min;
  int frame_max;
  longint frames_seen;

  // LOCK STAND-INS
  // One for each die, with the mark, the flag of each frame and the wait for
  // the mark of the lock specification. The follower reads every pulse of
  // the leader and so takes every mark in a flagged frame. A full switch
  // takes A to 0 from the next cycle. At a full switch a die overrides a
  // pending shed commit whose CONFIG it holds, and the leader cancels its
  // own instead when the CONFIG was not in at its last frame start.
  bit mark_sent;  // the leader's pulse of the frame in progress is marked
  bit switch_last;
  bit commit_pending;  // the commit stand-in below holds a request
  bit commit_cancel;  // the leader cancelled the pending commit
  bit follower_holds;  // the follower holds the stand-in's commit
  bit config_delivered;
  bit f_next;  // the next frame start is the F of the pending commit
  int commit_pending_count;
  int full_switches;
  int cancels;
  int overrides;
  int marks_sent;
  int marks_taken;
  bit check_marks;  // every mark must find a flagged frame on the follower

  bit lock_flag[2];  // the frame in progress is flagged
  bit lock_enabled_frame[2];  // it began with a full switch with phases enabled
  int lock_wait[2];  // frame starts of the wait, 1 at D, 0 with no wait
  bit lock_hold[2];
  bit lock_mark_seen[2];  // a full switch from a mark since D
  bit lock_take;  // the leader makes the next frame start a full switch
  bit lock_override[2];  // the die overrode the pending shed commit
  bit lock_acks_in;  // the leader held its CONFIG at its last frame start
  int lock_switches[2];  // full switches with phases enabled
  int lock_held[2];  // full switches with phases off
  int lock_need_holds[2];  // holds that started at D + 5
  int lock_ends[2];  // frame starts that ended a wait
  longint lock_first_switch[2];  // cycle of the first full switch since lock_clear
  longint lock_end_cycle[2];  // cycle of the last end of a wait

  task automatic lock_clear();
    for (int die = 0; die < 2; die++) lock_first_switch[die] = -1;
  endtask

  function automatic bit shed_held(input int die);
    return commit_pending && commit_pending_count != 0 && config_delivered &&
        !lock_override[die] && (die == 0 || follower_holds);
  endfunction

  task automatic lock_frame_start();
    bit marked_before;
    marked_before = mark_sent;
    mark_sent = 1'b0;
    for (int die = 0; die < 2; die++) begin
      bit due;
      bit need;
      bit mark_switch;
      bit hold_start;
      bit wait_end;
      bit enabled;
      bit switching;
      bit cfg_switch;
      int count;
      due = (die == 0) ? share_full : share_full_follower;
      need = run && (count_in_force() < live_total() || shed_held(die));
      if (die == 0) begin
        mark_switch = lock_take;
      end else begin
        mark_switch = marked_before && lock_flag[1];
        if (marked_before && lock_flag[1]) marks_taken++;
        if (marked_before && !lock_flag[1] && check_marks)
          fail("the leader marked in a frame with no flag on the follower");
      end
      if (!run) begin
        lock_wait[die] = 0;
        lock_hold[die] = 1'b0;
        lock_mark_seen[die] = 1'b0;
        lock_flag[die] = 1'b0;
        lock_enabled_frame[die] = 1'b0;
        if (die == 0) lock_take = 1'b0;
        continue;
      end
      count = (lock_wait[die] != 0) ? lock_wait[die] + 1 : (lock_flag[die] ? 1 : 0);
      wait_end = count == WAIT_END;
      enabled = mark_switch || (wait_end && (need || lock_hold[die] || lock_mark_seen[die]));
      hold_start = count == WAIT_HOLD && need && !enabled;
      switching = enabled || hold_start || lock_hold[die];

      // override or cancel a pending shed commit
      if (switching && commit_pending && commit_pending_count != 0 && !commit_cancel) begin
        if (die == 0 && !lock_acks_in) begin
          commit_cancel = 1'b1;
          follower_holds = 1'b0;
          cancels++;
        end else if ((die == 0 || follower_holds) && config_delivered && !lock_override[die]) begin
          lock_override[die] = 1'b1;
          if (die == 0) overrides++;
        end
      end
      cfg_switch = f_next && commit_pending && !commit_cancel && !lock_override[die] &&
          (die == 0 || follower_holds);

      if (die == 0) begin
        full_switch = switching;
        if (switching) begin
          full_switches++;
          switch_last = 1'b1;
        end
      end else begin
        full_switch_follower = switching;
      end
      if (switching && lock_first_switch[die] < 0) lock_first_switch[die] = cycle;
      if (enabled) lock_switches[die]++;
      else if (switching) lock_held[die]++;
      if (hold_start) lock_need_holds[die]++;
      lock_hold[die] = (lock_hold[die] || hold_start) && !(enabled || cfg_switch);
      lock_mark_seen[die] = (count == 1) ? mark_switch : (lock_mark_seen[die] || mark_switch);
      if (wait_end) begin
        if (die == 0) due_end = 1'b1;
        else due_end_follower = 1'b1;
        lock_ends[die]++;
        lock_end_cycle[die] = cycle;
        lock_mark_seen[die] = 1'b0;
        count = 0;
      end
      lock_wait[die] = count;
      // the due output is still high at the frame start that ends the wait
      lock_enabled_frame[die] = enabled;
      lock_flag[die] = due && !enabled && !wait_end;

      // the leader's mark, for the next frame start
      if (die == 0) begin
        bit exchange;
        exchange = commit_pending && !commit_cancel && !config_delivered;
        mark_sent = leader && due && need && mark_ready && !exchange && !switching;
        lock_take = mark_sent;
        if (mark_sent) marks_sent++;
        lock_acks_in = commit_pending && config_delivered;
      end
    end
  endtask

  // Enumeration drops its held flag in the cycle after the override, so the
  // flag is taken before the stand-in switches.
  always @(negedge clk) begin
    shed_held_leader = rst_n && shed_held(0);
    shed_held_follower = rst_n && shed_held(1);
    frame_start = 1'b0;
    full_switch = 1'b0;
    full_switch_follower = 1'b0;
    due_end = 1'b0;
    due_end_follower = 1'b0;
    if (switch_last && run) active_count = '0;
    switch_last = 1'b0;
    if (rst_n) begin
      frame_age++;
      if (frame_left == 0) begin
        frame_start = 1'b1;
        frame_age   = 0;
        frame_left  = $urandom_range(frame_min, frame_max) - 1;
        lock_frame_start();
      end else begin
        frame_left--;
        if (frame_age <= FLAG_COUNTS) begin
          if (share_full && !lock_enabled_frame[0]) lock_flag[0] = 1'b1;
          if (share_full_follower && !lock_enabled_frame[1]) lock_flag[1] = 1'b1;
        end
      end
    end else begin
      mark_sent = 1'b0;
      lock_take = 1'b0;
      lock_acks_in = 1'b0;
      for (int die = 0; die < 2; die++) begin
        lock_flag[die] = 1'b0;
        lock_enabled_frame[die] = 1'b0;
        lock_wait[die] = 0;
        lock_hold[die] = 1'b0;
        lock_mark_seen[die] = 1'b0;
        lock_override[die] = 1'b0;
      end
    end
  end

  // Table changes are made between frame starts, away from the snapshot.
  // Frame state is read at the rising edge, where the source does not move.
  task automatic wait_quiet();
    @(posedge clk);
    while (frame_left < QUIET_BEFORE || frame_age < QUIET_AFTER) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic wait_frames(input int count);
    repeat (count) begin
      @(posedge clk);
      while (!frame_start) @(posedge clk);
    end
    @(negedge clk);
  endtask

  // STACK STAND-IN
  int die_live[8];  // live phases a die reports
  int die_sum [8];  // die current sum it reports

  // One frame is delivered a cycle. A frame source takes the line without a
  // wait between the test and the set, so no other source can slip in.
  bit rx_taken;
  longint table_changed;  // cycle of the last SHARE frame or member change

  task automatic take_rx();
    while (rx_taken) @(negedge clk);
    rx_taken = 1'b1;
  endtask

  task automatic send_share(input int die);
    take_rx();
    wait_quiet();
    table_changed = cycle;
    rx_valid = 1'b1;
    rx_type = FT_SHARE;
    rx_id = {3'(die), 5'($urandom)};
    rx_payload = {12'(die_sum[die]), 3'($urandom_range(0, P)), 3'(die_live[die]), 6'($urandom)};
    @(negedge clk);
    rx_valid = 1'b0;
    rx_taken = 1'b0;
  endtask

  task automatic send_other(input int die);
    take_rx();
    wait_quiet();
    rx_valid = 1'b1;
    rx_type = 4'($urandom_range(0, 11));
    rx_id = {3'(die), 5'($urandom)};
    rx_payload = 24'($urandom);
    @(negedge clk);
    rx_valid = 1'b0;
    rx_taken = 1'b0;
  endtask

  // The leader's CONFIG read back, and the follower's, which holds the
  // commit from the next cycle.
  task automatic send_config();
    take_rx();
    rx_valid = 1'b1;
    rx_type = FT_CONFIG;
    rx_id = {index, 5'd4};
    rx_payload = 24'($urandom);
    @(negedge clk);
    rx_valid = 1'b0;
    rx_taken = 1'b0;
  endtask

  // An all-on ends only once the table has been quiet for a while, so that
  // the totals that the count is compared with have settled.
  task automatic end_all_on();
    while (cycle < table_changed + 24) @(negedge clk);
    all_on = 1'b0;
  endtask

  // Spreads a stack current over the member dies by live count, and reports it.
  task automatic set_current(input int total);
    int live;
    int left;
    live = 0;
    left = total;
    for (int die = 0; die < MAX_DIES; die++) if (members[die]) live += die_live[die];
    for (int die = 0; die < MAX_DIES; die++) begin
      if (members[die] && live != 0) begin
        die_sum[die] = total * die_live[die] / live;
        if (die_sum[die] > 4095) die_sum[die] = 4095;
      end else begin
        die_sum[die] = 0;
      end
      left -= die_sum[die];
    end
    // the rounding remainder goes to the first die with room
    for (int die = 0; die < MAX_DIES; die++) begin
      if (members[die] && left > 0 && die_sum[die] < 4095) begin
        int room;
        room = (4095 - die_sum[die] < left) ? 4095 - die_sum[die] : left;
        die_sum[die] += room;
        left -= room;
      end
    end
    for (int die = 0; die < MAX_DIES; die++) if (members[die]) send_share(die);
  endtask

  task automatic set_members(input logic [MAX_DIES-1:0] map);
    wait_quiet();
    table_changed = cycle;
    members = map;
  endtask

  // COMMIT STAND-IN
  // A request raises the busy flag a few cycles later, delivers the CONFIG
  // and switches the active count at a frame start. In ignore mode requests
  // are dropped. The follower holds the commit from the CONFIG on. At the F
  // of a commit that the leader's full switch overrode, A stays 0.
  bit commit_auto;
  bit commit_ignore;
  bit config_hold;  // the CONFIG waits until this falls
  bit switch_hold;  // after the CONFIG, F is the first frame start after this falls
  longint switch_cycle;  // cycle of the frame start of the last F
  int config_lag_max;
  int commit_frames_min;  // frame starts from the CONFIG to F
  int commits;
  int ignored;
  int drops_in_force;  // shed commits whose F switched the count
  int f_left;  // frame starts to F while waiting for it, else 0

  assign busy_follower = follower_holds;
  assign f_next = f_left == 1;

  always @(posedge clk) begin
    if (rst_n && shed_req && commit_auto && !commit_pending) begin
      if (commit_ignore) begin
        ignored++;
      end else begin
        commit_pending = 1'b1;
        commit_pending_count = shed_count;
        commit_cancel = 1'b0;
      end
    end
  end

  task automatic wait_frames_or_cancel(input int count);
    f_left = count;
    while (f_left > 0 && !commit_cancel) begin
      @(posedge clk);
      if (frame_start) begin
        f_left--;
        if (f_left == 0) switch_cycle = cycle;
      end
    end
    f_left = 0;
    @(negedge clk);
  endtask

  initial begin
    commit_pending = 1'b0;
    follower_holds = 1'b0;
    config_delivered = 1'b0;
    f_left = 0;
    forever begin
      @(negedge clk);
      if (commit_pending) begin
        int lag;
        lag = $urandom_range(0, 3);
        while (lag > 0 && !commit_cancel) begin
          @(negedge clk);
          lag--;
        end
        if (!commit_cancel) busy = 1'b1;
        config_delivered = 1'b0;
        lag = $urandom_range(0, config_lag_max);
        while ((lag > 0 || config_hold) && !commit_cancel) begin
          @(negedge clk);
          if (lag > 0) lag--;
        end
        if (!commit_cancel) begin
          send_config();
          follower_holds = !commit_cancel;
          config_delivered = !commit_cancel;
        end
        if (switch_hold) begin
          while (switch_hold && !commit_cancel) @(negedge clk);
          wait_frames_or_cancel(1);
        end else if (!commit_cancel) begin
          wait_frames_or_cancel($urandom_range(commit_frames_min, 4));
        end
        if (!commit_cancel) begin
          active_count = lock_override[0] ? '0 : 6'(commit_pending_count);
          if (!lock_override[0] && commit_pending_count != 0) drops_in_force++;
        end
        follower_holds = 1'b0;
        if (!commit_cancel) repeat ($urandom_range(1, 20)) @(negedge clk);
        busy = 1'b0;
        if (!commit_cancel) commits++;
        commit_cancel = 1'b0;
        config_delivered = 1'b0;
        lock_override[0] = 1'b0;
        lock_override[1] = 1'b0;
        commit_pending = 1'b0;
      end
    end
  end

  // FOLLOWER ALL-ON
  // The follower's all-on ends follow_lag cycles after the leader's, or
  // where the scenario ends it.
  int follow_lag;
  logic [7:0] all_on_history;
  bit follower_own_all_on;
  logic all_on_follower_own;

  always @(posedge clk) all_on_history <= {all_on_history[6:0], all_on};
  assign all_on_follower = follower_own_all_on ? all_on_follower_own :
      (follow_lag == 0) ? all_on : all_on_history[follow_lag-1];

  // REFERENCE MODEL
  int m_sum[8];
  int m_live[8];
  bit m_reported[8];
  int m_frames;
  bit m_add_due;
  bit m_due;  // the full set is due
  int m_since;  // frame starts since the last all-on, up to QUIET_FRAMES
  bit m_frame_last;
  bit m_due_follower;
  bit m_all_on_last_follower;
  bit check_agree;  // the two dies must agree on share_full
  bit end_seen;  // a wait ended since the later of the two ends of the all-on
  bit m_confirm;
  bit m_all_on_last;
  bit m_pending;
  longint m_pending_cycle;
  bit m_want;
  bit m_want_full;
  bit m_want_rule2;
  int m_target;
  bit m_open2;
  int m_stack_sum;
  int m_live_total;
  int m_live_dies;
  bit m_table_ready;
  int last_count;  // count in force at the last snapshot
  int last_min;

  // outcome counts
  int n_add;
  int n_drop;
  int n_full;
  int n_min;
  int n_full_after_all_on;
  int n_confirm;
  int n_rule2;
  int n_full_due;
  int n_due_both;
  int n_at_min;
  int n_band_hold;

  task automatic model_reset();
    for (int die = 0; die < 8; die++) begin
      m_sum[die] = 0;
      m_live[die] = 0;
      m_reported[die] = 1'b0;
    end
    m_frames = 0;
    m_add_due = 1'b0;
    m_due = 1'b0;
    m_since = QUIET_FRAMES;
    m_frame_last = 1'b0;
    m_due_follower = 1'b0;
    m_all_on_last_follower = 1'b0;
    m_confirm = 1'b0;
    m_all_on_last = 1'b0;
    m_pending = 1'b0;
  endtask

  task automatic model_totals();
    m_stack_sum   = 0;
    m_live_total  = 0;
    m_live_dies   = 0;
    m_table_ready = members != '0;
    for (int die = 0; die < MAX_DIES; die++) begin
      if (members[die]) begin
        m_stack_sum += m_sum[die];
        m_live_total += m_live[die];
        if (m_live[die] != 0) m_live_dies++;
        if (!m_reported[die]) m_table_ready = 1'b0;
      end
    end
  endtask

  function automatic bit gates_open();
    return run && leader && !busy && !all_on;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_reset();
    end else begin
      bit expect_req;
      bit full;
      int count;
      bit full_due;
      bit full_due_follower;
      bit full_changed;  // a full switch that found phases shed or a drop held

      full_changed = full_switch && (active_count != 0 || shed_held_leader);

      // request check
      expect_req = 1'b0;
      if (m_pending && cycle == m_pending_cycle + 2)
        m_open2 = gates_open() && (m_want_full || m_since == QUIET_FRAMES);
      if (m_pending && cycle == m_pending_cycle + REQ_LAG) begin
        expect_req = m_want && m_open2 && gates_open();
        m_pending  = 1'b0;
      end
      checks++;
      if (shed_req !== expect_req)
        fail($sformatf("shed request %b, expected %b", shed_req, expect_req));
      else if (expect_req && shed_count !== 6'(m_target))
        fail($sformatf("shed count %0d, expected %0d", shed_count, m_target));
      if (expect_req) begin
        if (m_target == 0) n_full++;
        if (m_target == 0 && m_add_due) n_full_after_all_on++;
        if (m_target == 0 && m_confirm) n_confirm++;
        else if (m_target == 0 && m_want_rule2) n_rule2++;
      end

      // members and table
      for (int die = 0; die < MAX_DIES; die++) begin
        if (!members[die]) begin
          m_sum[die] = 0;
          m_live[die] = 0;
          m_reported[die] = 1'b0;
        end
      end
      model_totals();
      full  = (active_count == 0) || (active_count >= m_live_total);
      count = full ? m_live_total : int'(active_count);

      // due flags, every cycle
      full_due = run && m_due;
      full_due_follower = run && m_due_follower;
      checks += 2;
      if (share_full !== full_due)
        fail($sformatf("full set due %b, expected %b (A %0d)", share_full, full_due, active_count));
      if (share_full_follower !== full_due_follower)
        fail($sformatf("follower's full set due %b, expected %b (A %0d)", share_full_follower,
                       full_due_follower, active_count));
      if (frame_start) begin
        if (shed_req_follower !== 1'b0) fail("shed request of the follower");
        if (full_due) n_full_due++;
        if (full_due && full_due_follower) n_due_both++;
        if (check_agree && !all_on && !all_on_follower && !m_all_on_last &&
            !m_all_on_last_follower && !end_seen) begin
          checks++;
          if (share_full_follower !== share_full)
            fail($sformatf("full set due %b on the leader and %b on the follower", share_full,
                           share_full_follower));
        end
      end

      // frame snapshot and decision
      if (frame_start) begin
        bit enabled;
        bit settled;
        bit dwell_ok;
        bit short;
        bit want_full;
        bit want_min;
        bit want_add;
        bit want_drop;
        bit flag_held;
        int min_count;
        int target;
        frames_seen++;
        enabled = (shed_drop != 0) && (shed_add > shed_drop);
        settled = m_frames != 0;
        dwell_ok = settled && (m_frames >= shed_dwell);
        min_count = (m_live_dies >= 2) ? 2 : 1;
        short = count < m_live_total;
        // rule 2 waits while the leader is due
        flag_held = m_due;
        m_want_rule2 = short && m_add_due && (!mark_ready || !flag_held);
        want_full = m_confirm || m_want_rule2 || (short && !enabled);
        want_min = enabled && m_since == QUIET_FRAMES && (count < min_count);
        want_add = enabled && m_since == QUIET_FRAMES && dwell_ok && short &&
            (m_stack_sum > int'(shed_add) * count);
        want_drop = enabled && m_since == QUIET_FRAMES && dwell_ok && (count > min_count) &&
            (m_stack_sum < int'(shed_drop) * (count - 1));
        if (want_full) target = m_live_total;
        else if (want_min) target = min_count;
        else if (want_add) target = count + 1;
        else target = count - 1;
        m_pending = 1'b1;
        m_pending_cycle = cycle;
        m_want = m_table_ready && (m_live_total != 0) && settled &&
            (want_full || want_min || want_add || want_drop);
        m_want_full = want_full;
        m_target = (target >= m_live_total) ? 0 : target;
        if (m_want && !want_full && !want_min) begin
          if (want_add) n_add++;
          else n_drop++;
        end
        if (m_want && want_min) n_min++;
        if (m_table_ready && enabled && dwell_ok && !want_add && !want_drop && count > min_count &&
            count < m_live_total)
          n_band_hold++;
        if (m_table_ready && count == min_count && m_live_total > min_count) n_at_min++;
        last_count = count;
        last_min   = min_count;
      end

      // dwell counter and add after all-on
      if (!run || busy || expect_req || full_changed) m_frames = 0;
      else if (frame_start && m_frames != 65535) m_frames++;
      if (!run) m_add_due = 1'b0;
      else if (m_all_on_last && !all_on) m_add_due = 1'b1;
      else if (full_switch) m_add_due = 1'b0;
      else if (frame_start && m_table_ready && full && !busy) m_add_due = 1'b0;

      // full set due from every end of an all-on to the end of the die's wait
      if (!run) m_due = 1'b0;
      else if (m_all_on_last && !all_on) m_due = 1'b1;
      else if (due_end) m_due = 1'b0;
      if (!run) m_due_follower = 1'b0;
      else if (m_all_on_last_follower && !all_on_follower) m_due_follower = 1'b1;
      else if (due_end_follower) m_due_follower = 1'b0;
      if (all_on || all_on_follower) end_seen = 1'b0;
      else if (due_end || due_end_follower) end_seen = 1'b1;

      if (all_on || m_all_on_last) m_since = 0;
      else if (frame_start && m_since != QUIET_FRAMES) m_since++;
      m_frame_last = frame_start;
      m_all_on_last_follower = all_on_follower;
      m_all_on_last = all_on;
      if (!run || expect_req) m_confirm = 1'b0;
      else if (full_changed) m_confirm = 1'b1;

      // SHARE frames of members
      if (rx_valid && rx_type == FT_SHARE && rx_id[7:5] < MAX_DIES && members[rx_id[7:5]]) begin
        m_sum[rx_id[7:5]] = rx_payload[23:12];
        m_live[rx_id[7:5]] = rx_payload[8:6];
        m_reported[rx_id[7:5]] = 1'b1;
      end
    end
  end

  // DUE FLAGS SEEN
  bit due_seen;  // share_full in any cycle since the scenario cleared it
  bit due_seen_follower;

  always @(posedge clk) begin
    if (share_full) due_seen = 1'b1;
    if (share_full_follower) due_seen_follower = 1'b1;
  end

  // STACK SET-UP
  int dies;

  task automatic build_stack(input int die_count, input bit random_live);
    logic [MAX_DIES-1:0] map;
    map  = '0;
    dies = die_count;
    for (int die = 0; die < MAX_DIES; die++) die_live[die] = 0;
    while ($countones(map) < die_count) map[$urandom_range(0, MAX_DIES-1)] = 1'b1;
    for (int die = 0; die < MAX_DIES; die++)
      if (map[die]) die_live[die] = random_live ? $urandom_range(1, P) : P;
    index = 3'($urandom_range(0, MAX_DIES - 1));
    while (!map[index]) index = 3'($urandom_range(0, MAX_DIES - 1));
    set_members(map);
  endtask

  function automatic int live_total();
    int live;
    live = 0;
    for (int die = 0; die < MAX_DIES; die++) if (members[die]) live += die_live[die];
    return live;
  endfunction

  function automatic int count_in_force();
    return (active_count == 0 || active_count >= live_total()) ? live_total() : int'(active_count);
  endfunction

  task automatic settings(input int drop, input int band, input int dwell);
    wait_quiet();
    shed_drop  = 12'(drop);
    shed_add   = 12'(drop + band);
    shed_dwell = 16'(dwell);
  endtask

  // Lets the commit stand-in finish and waits out the dwell.
  task automatic settle(input int frames);
    wait_frames(frames);
    while (busy || commit_pending) @(negedge clk);
    wait_frames(int'(shed_dwell) + 2);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    leader = 1'b0;
    busy = 1'b0;
    all_on = 1'b0;
    all_on_history = '0;
    follow_lag = 0;
    follower_own_all_on = 1'b0;
    all_on_follower_own = 1'b0;
    check_agree = 1'b0;
    check_marks = 1'b0;
    end_seen = 1'b0;
    config_hold = 1'b0;
    switch_hold = 1'b0;
    config_lag_max = 60;
    commit_frames_min = 1;
    rx_taken = 1'b0;
    table_changed = 0;
    active_count = '0;
    members = '0;
    commit_auto = 1'b1;
    commit_ignore = 1'b0;
    mark_ready = 1'b0;
    rx_valid = 1'b0;
    follower_misses = 1'b0;
    missed_die = '0;
    rx_type = '0;
    rx_id = '0;
    rx_payload = '0;
    shed_drop = '0;
    shed_add = '0;
    shed_dwell = 16'd4;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    frame_left = 5;
  endtask

  task automatic start_run();
    @(negedge clk);
    run = 1'b1;
    leader = 1'b1;
  endtask

  // SCENARIOS
  // Current falls phase by phase to the minimum, holds in the band, then rises to the full set.
  task automatic scenario_steps(input int die_count);
    int drop;
    int band;
    int total;
    int live;
    build_stack(die_count, 1'b1);
    start_run();
    drop = $urandom_range(100, 300);
    band = $urandom_range(40, 150);
    settings(drop, band, $urandom_range(2, 8));
    live = live_total();
    set_current((drop + band / 2) * live);
    settle(2);
    if (active_count != 0) fail("shed with the current inside the band at the full set");

    // falling current, one step per commit down to the minimum
    for (int step = 0; step < live + 2; step++) begin
      total = drop * (count_in_force() - 1) - $urandom_range(1, drop / 2);
      if (total < 0) total = 0;
      set_current(total);
      settle(3);
    end
    if (count_in_force() != ((dies >= 2) ? 2 : 1))
      fail($sformatf("count %0d after the fall", count_in_force()));

    // inside the band nothing moves
    total = drop * count_in_force() + band / 2;
    set_current(total);
    settle(10);
    if (count_in_force() != ((dies >= 2) ? 2 : 1)) fail("count moved inside the band");

    // exactly at a threshold nothing moves, one code beyond it does
    set_current((drop + band) * count_in_force());
    settle(4);
    if (count_in_force() != ((dies >= 2) ? 2 : 1)) fail("add at exactly ADD per phase");
    set_current((drop + band) * count_in_force() + 1);
    settle(4);
    if (live > ((dies >= 2) ? 2 : 1)) begin
      total = count_in_force();
      set_current(drop * (total - 1));
      settle(4);
      if (count_in_force() != total) fail("drop at exactly DROP per remaining phase");
      set_current(drop * (total - 1) - 1);
      settle(4);
      if (count_in_force() != total - 1) fail("no drop one code below DROP per remaining phase");
    end

    // rising current, one step per commit up to the full set
    for (int step = 0; step < live + 2; step++) begin
      total = (drop + band) * count_in_force() + $urandom_range(1, band);
      set_current(total);
      settle(3);
    end
    if (count_in_force() != live) fail($sformatf("count %0d after the rise", count_in_force()));
  endtask

  // All-on, other commits, leadership and run, with a shed stack.
  task automatic scenario_gating();
    int drop;
    int band;
    build_stack($urandom_range((P == 1) ? 3 : 2, MAX_DIES), 1'b0);
    start_run();
    drop = $urandom_range(100, 300);
    band = $urandom_range(40, 150);
    settings(drop, band, $urandom_range(3, 10));
    for (int round = 0; round < 6; round++) begin
      // shed to the minimum
      set_current(drop);
      while (count_in_force() > ((dies >= 2) ? 2 : 1)) settle(1);

      // all-on with the current high; no decision until it ends, then the full set
      set_current((drop + band) * live_total() + 10);
      @(negedge clk);
      all_on = 1'b1;
      wait_frames($urandom_range(1, 12));
      repeat ($urandom_range(0, 30)) @(negedge clk);
      end_all_on();
      // a load release during the add commit waits for it
      wait_frames(1);
      set_current(0);
      settle(6);
    end

    // a commit of another kind holds decisions off until it ends
    set_current((drop + band) * live_total() + 10);
    @(negedge clk);
    busy = 1'b1;
    wait_frames(20);
    busy = 1'b0;
    settle(2);

    // a follower and a stopped die make no request
    set_current(0);
    @(negedge clk);
    leader = 1'b0;
    wait_frames(int'(shed_dwell) + 10);
    leader = 1'b1;
    settle(2);
    @(negedge clk);
    run = 1'b0;
    wait_frames(10);
    run = 1'b1;
    settle(4);

    // requests dropped by enumeration are asked again
    commit_ignore = 1'b1;
    set_current((drop + band) * live_total() + 10);
    wait_frames(3 * int'(shed_dwell) + 10);
    commit_ignore = 1'b0;
    settle(4);
    if (ignored < 2) fail($sformatf("%0d ignored requests, expected a repeat", ignored));
  endtask

  // Waits for the end of the leader's wait and then for the follower's.
  task automatic wait_lock_ends(input int leader_ends, input int follower_ends);
    for (int frame = 0; frame < 16 && (lock_ends[0] == leader_ends ||
                                      lock_ends[1] == follower_ends); frame++)
      wait_frames(1);
  endtask

  // All-on with the lock able to mark. Every all-on makes both dies due.
  // With phases shed or a shed commit pending the leader marks, both dies
  // switch the full set at the next frame start and again at D + 6, a
  // pending drop is overridden, and the leader confirms the full set by
  // commit (rule 1). On odd rounds a drop from the full count is pending
  // when a short all-on ends, with its CONFIG delivered and its F four
  // frames on. On rounds 2 and 6 a drop to the minimum is pending while
  // phases are shed. In round 4 the lock cannot mark, so rule 2 asks for
  // the full set and the wait holds at D + 5 only while phases are still
  // shed there.
  task automatic scenario_mark();
    int drop;
    int band;
    int min_count;
    build_stack($urandom_range(2, MAX_DIES), 1'b0);
    start_run();
    drop = $urandom_range(100, 300);
    band = $urandom_range(40, 150);
    settings(drop, band, $urandom_range(3, 10));
    min_count = 2;
    @(negedge clk);
    mark_ready = 1'b1;
    for (int round = 0; round < 8; round++) begin
      bit pending_shed;
      bit pending;
      int marks;
      int switches[2];
      int held[2];
      int ends[2];
      int overridden;
      int in_force;
      int rule2s;
      set_current(drop);
      while (count_in_force() > min_count) settle(1);
      pending_shed = round % 4 == 2 && live_total() > min_count + 1;
      pending = round % 2 == 1 || pending_shed;

      if (round % 2 == 1) begin
        settings(drop, band, 0);
        set_current((drop + band) * live_total() + 10);
        settle(2);
        while (count_in_force() < live_total()) settle(1);
        settings(drop, band, $urandom_range(3, 10));
        commit_frames_min = 4;
        set_current(0);
        while (!config_delivered) @(negedge clk);
      end else if (pending_shed) begin
        // one phase back, then a drop to the minimum pending at the end
        set_current((drop + band) * min_count + 10);
        while (count_in_force() < min_count + 1) settle(1);
        commit_frames_min = 4;
        set_current(drop * min_count - 10);
        while (!config_delivered) @(negedge clk);
      end else begin
        set_current((drop + band) * live_total() + 10);
      end
      marks = marks_sent;
      overridden = overrides;
      in_force = drops_in_force;
      rule2s = n_rule2;
      for (int die = 0; die < 2; die++) begin
        switches[die] = lock_switches[die];
        held[die] = lock_held[die];
        ends[die] = lock_ends[die];
      end
      due_seen = 1'b0;
      due_seen_follower = 1'b0;
      @(negedge clk);
      all_on = 1'b1;
      wait_frames(pending ? $urandom_range(0, 1) : $urandom_range(1, 6));
      repeat ($urandom_range(0, 30)) @(negedge clk);
      end_all_on();
      wait_lock_ends(ends[0], ends[1]);
      settle(3);
      checks += 4;
      if (!due_seen || !due_seen_follower || lock_ends[0] == ends[0] || lock_ends[1] == ends[1])
        fail($sformatf("round %0d: due %b and %b, %0d and %0d ends of the wait, expected both due and a wait on each",
                       round, due_seen, due_seen_follower, lock_ends[0] - ends[0],
                       lock_ends[1] - ends[1]));
      if (mark_ready) begin
        if (marks_sent == marks || lock_switches[0] - switches[0] < 1 ||
            lock_switches[0] - switches[0] > 2 || lock_held[0] != held[0] ||
            lock_switches[1] - switches[1] != lock_switches[0] - switches[0] ||
            lock_held[1] != held[1])
          fail($sformatf("round %0d: %0d marks, full switches %0d and %0d, held %0d and %0d, expected a mark and one or two full switches on each die, none held",
                         round, marks_sent - marks, lock_switches[0] - switches[0],
                         lock_switches[1] - switches[1], lock_held[0] - held[0],
                         lock_held[1] - held[1]));
      end else begin
        // The commit of rule 2 may switch at D + 5 and end the hold there,
        // and then no switch follows at D + 6.
        if (marks_sent != marks || n_rule2 == rule2s ||
            lock_switches[0] - switches[0] > lock_held[0] - held[0] ||
            lock_held[0] - held[0] > 1)
          fail($sformatf("round %0d: %0d marks, %0d commits by rule 2, %0d full switches and %0d held, expected no mark, rule 2, at most a hold at D + 5, and a switch at D + 6 only after it",
                         round, marks_sent - marks, n_rule2 - rule2s,
                         lock_switches[0] - switches[0], lock_held[0] - held[0]));
      end
      if (pending && (overrides != overridden + 1 || drops_in_force != in_force))
        fail($sformatf("round %0d: %0d overridden and %0d switched drops, expected the pending drop overridden",
                       round, overrides - overridden, drops_in_force - in_force));
      if (count_in_force() != live_total())
        fail($sformatf("round %0d: count %0d of %0d after the all-on", round, count_in_force(),
                       live_total()));
      commit_frames_min = 1;

      // the confirming commit, then shedding again after the dwell
      set_current(0);
      settle(4);
      if (round == 3) begin
        @(negedge clk);
        mark_ready = 1'b0;
      end
      if (round == 4) begin
        @(negedge clk);
        mark_ready = 1'b1;
      end
    end
    settle(4);
    if (n_confirm < 3 || overrides < 4 || n_full_due == 0 || n_full_after_all_on == 0)
      fail($sformatf("%0d confirming commits, %0d overridden drops, %0d frames with the full set due",
                     n_confirm, overrides, n_full_due));
  endtask

  // Members leave and join, non-members' frames are dropped, thresholds at 0.
  task automatic scenario_members();
    int drop;
    int band;
    logic [MAX_DIES-1:0] map;
    build_stack(MAX_DIES >= 3 ? 3 : MAX_DIES, 1'b1);
    start_run();
    drop = $urandom_range(100, 300);
    band = $urandom_range(40, 150);
    settings(drop, band, $urandom_range(2, 6));
    set_current(drop * 2);
    settle(4);
    for (int round = 0; round < 8; round++) begin
      // a member leaves, its entry no longer counts
      map = members;
      if ($countones(map) > 1) begin
        int gone;
        gone = $urandom_range(0, MAX_DIES - 1);
        while (!map[gone] || gone == index) gone = $urandom_range(0, MAX_DIES - 1);
        map[gone] = 1'b0;
        set_members(map);
        send_share(gone);
        settle(3);
      end

      // a die joins and holds decisions off until it has reported
      map = members;
      if ($countones(map) < MAX_DIES) begin
        int joined;
        joined = $urandom_range(0, MAX_DIES - 1);
        while (map[joined]) joined = $urandom_range(0, MAX_DIES - 1);
        die_live[joined] = $urandom_range(0, P);
        die_sum[joined] = $urandom_range(0, 1000);
        map[joined] = 1'b1;
        set_members(map);
        wait_frames(int'(shed_dwell) + 4);
        send_share(joined);
      end
      send_other($urandom_range(0, 7));
      set_current($urandom_range(0, (drop + band) * live_total()));
      settle(3);
    end

    // thresholds at 0 bring back the full set
    set_current(0);
    settle(4);
    settings(0, 0, 2);
    settle(4);
    if (count_in_force() != live_total()) fail("thresholds at 0 left phases shed");
    settings(300, 0, 2);
    set_current(0);
    settle(4);
    if (count_in_force() != live_total()) fail("ADD not above DROP shed a phase");
  endtask

  // One die alone keeps one phase at the least.
  task automatic scenario_single();
    build_stack(1, 1'b0);
    start_run();
    settings(200, 100, 2);
    set_current(0);
    for (int step = 0; step < P + 1; step++) settle(3);
    if (count_in_force() != 1) fail($sformatf("single die at %0d phases", count_in_force()));
    set_current(4000);
    for (int step = 0; step < P + 1; step++) settle(3);
    if (count_in_force() != live_total()) fail("single die not back to the full set");
  endtask

  // Everything at random.
  task automatic scenario_random();
    build_stack($urandom_range(1, MAX_DIES), 1'b1);
    start_run();
    settings($urandom_range(50, 300), $urandom_range(20, 200), $urandom_range(0, 6));
    for (int round = 0; round < 600; round++) begin
      case ($urandom_range(
          0, 15
      ))
        0: settings($urandom_range(0, 300), $urandom_range(0, 200), $urandom_range(0, 6));
        1, 2: begin
          @(negedge clk);
          all_on = 1'b1;
          wait_frames($urandom_range(0, 3));
          repeat ($urandom_range(0, 40)) @(negedge clk);
          end_all_on();
        end
        3: begin
          // a commit of another kind
          while (commit_pending) @(negedge clk);
          busy = 1'b1;
          wait_frames($urandom_range(0, 4));
          busy = 1'b0;
        end
        4: begin
          @(negedge clk);
          leader = $urandom_range(0, 3) != 0;
        end
        5: set_members(members ^ (MAX_DIES'(1) << $urandom_range(0, MAX_DIES - 1)));
        6, 7: send_share($urandom_range(0, MAX_DIES - 1));
        8: send_other($urandom_range(0, 7));
        10: begin
          @(negedge clk);
          mark_ready = $urandom_range(0, 1);
        end
        9: begin
          @(negedge clk);
          run = 1'b0;
          wait_frames($urandom_range(0, 3));
          run = 1'b1;
        end
        default: set_current($urandom_range(0, 300 * live_total()));
      endcase
      wait_frames($urandom_range(0, 6));
    end
    @(negedge clk);
    leader = 1'b1;
  endtask

  // Two dies at the full count, the leader and a follower whose all-on ends
  // up to five cycles later. Both dies are due at every end of the all-on
  // whatever A. A drop is pending at the end with its CONFIG not yet
  // delivered, or is asked for in the frame of the end, or was delivered
  // before the end, or is asked for after the end while the follower lacks
  // the first SHARE of a third member. A pending drop makes both dies need
  // the switch, so the leader marks once its CONFIG is in, both dies switch
  // the full set, the drop is overridden and the leader confirms by commit.
  // With nothing pending no die switches and the drop comes after the ninth
  // frame start. The dies must agree on the full set being due at every
  // frame start after both ends up to the end of the first wait.
  task automatic scenario_w4();
    int drop;
    int band;
    int live;
    int overridden;
    int in_force;
    int switches[2];
    int held[2];
    int ends[2];
    int confirms;
    logic [MAX_DIES-1:0] map;
    if (P < 2 || MAX_DIES < 3) begin
      fail("w4 needs two phases a die and three dies, for a drop on two dies");
      return;
    end
    map = '0;
    index = 3'($urandom_range(0, MAX_DIES - 3));
    map[index] = 1'b1;
    map[3'(index+3'd1)] = 1'b1;
    dies = 2;
    for (int die = 0; die < MAX_DIES; die++) die_live[die] = map[die] ? P : 0;
    set_members(map);
    start_run();
    drop = 200;
    band = 100;
    settings(drop, band, 1);
    live = 2 * P;
    @(negedge clk);
    mark_ready  = 1'b1;
    check_agree = 1'b1;
    check_marks = 1'b1;
    for (int round = 0; round < 16; round++) begin
      follow_lag = $urandom_range(0, 5);
      set_current((drop + band) * live + 10);
      while (count_in_force() < live) settle(1);
      set_current(drop * (live - 1) + 10);
      settle(2);
      wait_frames(QUIET_FRAMES + 1);
      overridden = overrides;
      in_force = drops_in_force;
      confirms = n_confirm;
      for (int die = 0; die < 2; die++) begin
        switches[die] = lock_switches[die];
        held[die] = lock_held[die];
        ends[die] = lock_ends[die];
      end
      due_seen = 1'b0;
      due_seen_follower = 1'b0;
      $display("%0t: w4 round %0d, follower %0d cycles late", $time, round, follow_lag);
      case (round % 4)
        0: begin
          // The CONFIG reaches the dies after their first frame start. F
          // comes two frame starts after it at the earliest, so the leader's
          // mark at the first frame start after the CONFIG overrides it.
          config_hold = 1'b1;
          commit_frames_min = 2;
          set_current(drop * (live - 1) - 10);
          while (!busy) @(negedge clk);
          all_on = 1'b1;
          repeat ($urandom_range(2, 40)) @(negedge clk);
          end_all_on();
          while (all_on_follower) @(negedge clk);
          wait_frames(1);
          repeat ($urandom_range(0, 20)) @(negedge clk);
          config_hold = 1'b0;
          wait_lock_ends(ends[0], ends[1]);
          for (int frame = 0; frame < 30 && (busy || commit_pending || n_confirm == confirms); frame++)
            wait_frames(1);
          commit_frames_min = 1;
          if (overrides != overridden + 1 || drops_in_force != in_force ||
              count_in_force() != live || n_confirm == confirms)
            fail($sformatf("round %0d: %0d overridden and %0d switched drops, count %0d, %0d confirming commits, expected the drop overridden and the full set confirmed",
                           round, overrides - overridden, drops_in_force - in_force,
                           count_in_force(), n_confirm - confirms));
          set_current(drop * (live - 1) + 10);
          settle(2);
        end
        1: begin
          // the drop is asked for in the frame of the end of the all-on
          all_on = 1'b1;
          set_current(drop * (live - 1) - 10);
          wait_frames(2);
          end_all_on();
          wait_frames(QUIET_FRAMES + 4);
          while (busy || commit_pending) @(negedge clk);
          if (count_in_force() != live - 1)
            fail($sformatf("round %0d: count %0d, expected a drop after the quiet frames", round,
                           count_in_force()));
        end
        3: begin
          // a third member whose first SHARE the follower missed, so the
          // follower's table is short through the all-on and the drop
          missed_die = 3'(index + 3'd2);
          die_live[missed_die] = P;
          die_sum[missed_die] = drop * P;
          set_members(map | (MAX_DIES'(1) << missed_die));
          @(negedge clk);
          follower_misses = 1'b1;
          live = 3 * P;
          set_current(drop * (live - 1) + 10);
          wait_frames(QUIET_FRAMES + 1);
          for (int die = 0; die < 2; die++) begin
            switches[die] = lock_switches[die];
            held[die] = lock_held[die];
            ends[die] = lock_ends[die];
          end
          all_on = 1'b1;
          repeat ($urandom_range(2, 40)) @(negedge clk);
          end_all_on();
          set_current(drop * (live - 1) - 10);
          wait_frames(QUIET_FRAMES + 2);
          while (busy || commit_pending) @(negedge clk);
          if (count_in_force() != live - 1)
            fail($sformatf("round %0d: count %0d, expected a drop on three dies", round,
                           count_in_force()));
          set_current((drop + band) * live + 10);
          while (count_in_force() < live) settle(1);
          follower_misses = 1'b0;
          die_live[missed_die] = 0;
          set_members(map);
          live = 2 * P;
          wait_frames(2);
        end
        default: begin
          // the CONFIG is on every die before the all-on, which ends with the
          // full set in force: the leader marks and the drop is overridden
          commit_frames_min = 4;
          set_current(drop * (live - 1) - 10);
          while (!config_delivered) @(negedge clk);
          all_on = 1'b1;
          repeat ($urandom_range(2, 20)) @(negedge clk);
          end_all_on();
          wait_lock_ends(ends[0], ends[1]);
          for (int frame = 0; frame < 30 && (busy || commit_pending || n_confirm == confirms); frame++)
            wait_frames(1);
          commit_frames_min = 1;
          if (overrides != overridden + 1 || drops_in_force != in_force ||
              count_in_force() != live || n_confirm == confirms)
            fail($sformatf("round %0d: %0d overridden and %0d switched drops, count %0d, %0d confirming commits, expected the drop overridden and the full set confirmed",
                           round, overrides - overridden, drops_in_force - in_force,
                           count_in_force(), n_confirm - confirms));
        end
      endcase
      checks += 2;
      if (!due_seen || !due_seen_follower)
        fail($sformatf("round %0d: due %b on the leader and %b on the follower, expected both",
                       round, due_seen, due_seen_follower));
      if (round % 2 == 1) begin
        // nothing pending at the end of the all-on, so no die switches
        if (lock_switches[0] != switches[0] || lock_switches[1] != switches[1] ||
            lock_held[0] != held[0] || lock_held[1] != held[1])
          fail($sformatf("round %0d: full switches %0d and %0d, held %0d and %0d, expected none",
                         round, lock_switches[0] - switches[0], lock_switches[1] - switches[1],
                         lock_held[0] - held[0], lock_held[1] - held[1]));
      end else begin
        if (lock_switches[0] == switches[0] || lock_switches[1] == switches[1] ||
            lock_held[0] != held[0] || lock_held[1] != held[1])
          fail($sformatf("round %0d: full switches %0d and %0d, held %0d and %0d, expected a mark on both and none held",
                         round, lock_switches[0] - switches[0], lock_switches[1] - switches[1],
                         lock_held[0] - held[0], lock_held[1] - held[1]));
      end

      if (round % 4 == 2) begin
        int switched;
        // an all-on with the drop in force: both dies due, and the full set
        set_current(drop * (live - 1) - 10);
        while (count_in_force() != live - 1) settle(1);
        switched = lock_switches[0];
        ends[0] = lock_ends[0];
        ends[1] = lock_ends[1];
        all_on = 1'b1;
        repeat ($urandom_range(2, 20)) @(negedge clk);
        end_all_on();
        wait_frames(3);
        if (count_in_force() != live)
          fail($sformatf("round %0d: count %0d three frame starts after an all-on with phases shed",
                         round, count_in_force()));
        wait_lock_ends(ends[0], ends[1]);
        if (lock_switches[0] != switched + 2 || count_in_force() != live)
          fail($sformatf("round %0d: %0d full switches, count %0d after an all-on with phases shed, expected the mark and D + 6",
                         round, lock_switches[0] - switched, count_in_force()));
      end
    end
    check_agree = 1'b0;
    check_marks = 1'b0;
    set_current(drop * (live - 1) + 10);
    settle(4);
    if (n_due_both == 0) fail("the full set was never due on both dies");
  endtask

  // Two dies at the full count with a drop pending across the end of an
  // all-on. The drop's F lies x cycles after the leader's end of the
  // all-on, x from -5 to 300 across the rounds, and the follower's end s
  // cycles after the leader's, either side. The CONFIG reaches both dies c
  // cycles after the leader's end, before F. Frames are T cycles long within
  // a round. Both dies are due at their ends whatever A. The drop, held or
  // in force, makes both need the switch, so the leader marks once the
  // CONFIG is in and both take the full set at the next frame start. The
  // drop is overridden when that switch comes at or before F, and otherwise
  // switches at F and leaves the set at the switch. Both dies switch again
  // at their own D + 6, and the leader confirms the full set by commit
  // (rule 1), never by rule 2. Some rounds change the leader input or start
  // a second all-on just after F, which must change nothing.
  task automatic scenario_w5();
    int drop;
    int band;
    int live;
    int n_overridden;
    int n_switched_first;
    int n_leader_change;
    int n_second;
    logic [MAX_DIES-1:0] map;
    if (P < 2 || MAX_DIES < 2) begin
      fail("w5 needs two phases a die and two dies, for a drop on two dies");
      return;
    end
    map = '0;
    index = 3'($urandom_range(0, MAX_DIES - 2));
    map[index] = 1'b1;
    map[3'(index+3'd1)] = 1'b1;
    dies = 2;
    for (int die = 0; die < MAX_DIES; die++) die_live[die] = map[die] ? P : 0;
    set_members(map);
    start_run();
    drop = 200;
    band = 100;
    settings(drop, band, 1);
    live = 2 * P;
    @(negedge clk);
    mark_ready = 1'b1;
    check_marks = 1'b1;
    config_lag_max = 0;
    n_overridden = 0;
    n_switched_first = 0;
    n_leader_change = 0;
    n_second = 0;
    for (int round = 0; round < 306; round++) begin
      int x;
      int skew;
      int c;
      int c_max;
      int earliest;  // first event from the leader's end, cycles
      int frame;
      int variant;  // 1 leader input changes, 2 second all-on
      longint fs_next;
      longint f;
      longint end_leader;
      longint end_follower;
      longint config_at;
      longint release_at;
      longint last;
      bit override_wanted;
      int marks;
      int switches[2];
      int held[2];
      int ends[2];
      int cancelled;
      int overridden;
      int in_force;
      int confirms;
      int rule2s;

      x = round - 5;
      skew = (round % 3 == 0) ? $urandom_range(0, 48) - 24 : $urandom_range(0, 16) - 8;
      if (x >= 248 && x <= 264 && round % 2 == 0) skew = x - 255 - $urandom_range(0, 2);
      frame = $urandom_range(40, 64);
      variant = 0;
      if (x >= 0 && x <= 100 && round % 9 == 4) variant = 1;
      if (x >= 0 && x <= 100 && round % 9 == 7) variant = 2;

      // back at the full count with frames of T cycles, then the drop
      frame_min = frame;
      frame_max = frame;
      set_current((drop + band) * live + 10);
      for (int tries = 0; tries < 10 && count_in_force() < live; tries++) settle(1);
      set_current(drop * (live - 1) + 10);
      settle(2);
      wait_frames(QUIET_FRAMES + 1);
      if (count_in_force() != live || busy || commit_pending || share_full ||
          share_full_follower) begin
        fail($sformatf("round %0d: scenario not reached, count %0d and due %b %b before the drop",
                       round, count_in_force(), share_full, share_full_follower));
        return;
      end
      config_hold = 1'b1;
      switch_hold = 1'b1;
      set_current(drop * (live - 1) - 10);
      for (int cycles = 0; cycles < 8 * frame && !busy; cycles++) @(negedge clk);
      if (!busy) begin
        config_hold = 1'b0;
        switch_hold = 1'b0;
        fail($sformatf("round %0d: scenario not reached, no drop was asked for", round));
        return;
      end
      all_on = 1'b1;
      all_on_follower_own = 1'b1;
      follower_own_all_on = 1'b1;
      repeat (2) @(negedge clk);
      while (cycle < table_changed + 24) @(negedge clk);
      due_seen = 1'b0;
      due_seen_follower = 1'b0;
      lock_clear();
      marks = marks_sent;
      for (int die = 0; die < 2; die++) begin
        switches[die] = lock_switches[die];
        held[die] = lock_held[die];
        ends[die] = lock_ends[die];
      end
      cancelled = cancels;
      overridden = overrides;
      in_force = drops_in_force;
      confirms = n_confirm;
      rule2s = n_rule2;

      // Plan from the frame grid: with frame_left L at a rising edge the
      // next frame start is sampled L + 1 edges later.
      @(posedge clk);
      fs_next = cycle + frame_left + 1;
      c_max = x - frame / 2 - 4;
      if (c_max > 60) c_max = 60;
      if ($urandom_range(0, 1) == 0 && c_max >= -4)
        c = $urandom_range(0, ((c_max < 4) ? c_max : 4) + 4) - 4;
      else c = $urandom_range(0, c_max + 60) - 60;
      earliest = 0;
      if (c < earliest) earliest = c;
      if (skew < earliest) earliest = skew;
      f = fs_next;
      while (f - x + earliest < cycle + 6) f += frame;
      end_leader = f - x;
      end_follower = end_leader + skew;
      config_at = end_leader + c;
      release_at = f - frame / 2;
      last = end_leader;
      if (end_follower > last) last = end_follower;
      if (release_at > last) last = release_at;
      $display("%0t: w5 round %0d, F %0d cycles after the leader's end, follower's end %0d from the leader's, CONFIG at %0d, frames of %0d, variant %0d",
               $time, round, x, skew, c, frame, variant);

      // a change at the falling edge before edge q is sampled at q
      for (longint q = cycle + 1; q <= last; q++) begin
        @(negedge clk);
        if (q == end_leader) all_on = 1'b0;
        if (q == end_follower) all_on_follower_own = 1'b0;
        if (q == config_at) config_hold = 1'b0;
        if (q == release_at) switch_hold = 1'b0;
      end
      config_hold = 1'b0;
      switch_hold = 1'b0;

      // F, and a variant three cycles after it
      while (cycle < f + 3) @(negedge clk);
      override_wanted = lock_first_switch[0] >= 0 && lock_first_switch[0] <= f;
      checks++;
      if (switch_cycle != f ||
          count_in_force() != (override_wanted ? live : live - 1))
        fail($sformatf("round %0d: F at cycle %0d with count %0d, planned at %0d with count %0d (first full switch at %0d)",
                       round, switch_cycle, count_in_force(), f,
                       override_wanted ? live : live - 1, lock_first_switch[0]));
      if (variant == 1) begin
        leader = 1'b0;
        repeat (2) @(negedge clk);
        leader = 1'b1;
        n_leader_change++;
      end else if (variant == 2) begin
        all_on = 1'b1;
        all_on_follower_own = 1'b1;
        repeat (10) @(negedge clk);
        all_on = 1'b0;
        repeat ($urandom_range(0, 4)) @(negedge clk);
        all_on_follower_own = 1'b0;
        n_second++;
      end

      // the outcome, once both waits have ended and the full set is confirmed
      for (int frames = 0; frames < 24 && (busy || commit_pending ||
                                          count_in_force() != live ||
                                          n_confirm == confirms ||
                                          lock_ends[0] == ends[0] ||
                                          lock_ends[1] == ends[1]); frames++)
        wait_frames(1);
      checks += 6;
      if (!due_seen || !due_seen_follower)
        fail($sformatf("round %0d: due %b on the leader and %b on the follower, expected both",
                       round, due_seen, due_seen_follower));
      if (marks_sent != marks + 1 || lock_first_switch[1] != lock_first_switch[0])
        fail($sformatf("round %0d: %0d marks, first full switches at cycles %0d and %0d, expected one mark taken by both",
                       round, marks_sent - marks, lock_first_switch[0], lock_first_switch[1]));
      for (int die = 0; die < 2; die++)
        if (lock_ends[die] != ends[die] + 1 || lock_held[die] != held[die] ||
            lock_switches[die] - switches[die] < 1 || lock_switches[die] - switches[die] > 2 ||
            lock_end_cycle[die] < lock_first_switch[die])
          fail($sformatf("round %0d: die %0d made %0d full switches and %0d held ones in %0d waits, expected the mark and D + 6 in one wait",
                         round, die, lock_switches[die] - switches[die], lock_held[die] - held[die],
                         lock_ends[die] - ends[die]));
      if (cancels != cancelled || overrides != overridden + int'(override_wanted) ||
          drops_in_force != in_force + int'(!override_wanted))
        fail($sformatf("round %0d: %0d cancelled, %0d overridden and %0d switched drops, expected the drop %s",
                       round, cancels - cancelled, overrides - overridden, drops_in_force - in_force,
                       override_wanted ? "overridden" : "switched at F"));
      if (n_confirm == confirms || n_rule2 != rule2s)
        fail($sformatf("round %0d: %0d full-set commits by rule 1 and %0d by rule 2, expected at least one by rule 1 and none by rule 2",
                       round, n_confirm - confirms, n_rule2 - rule2s));
      if (count_in_force() != live || busy || commit_pending)
        fail($sformatf("round %0d: count %0d after the round, expected the full set", round,
                       count_in_force()));
      if (override_wanted) n_overridden++;
      else n_switched_first++;
      follower_own_all_on = 1'b0;
    end
    check_marks = 1'b0;
    config_lag_max = 60;
    frame_min = 30;
    frame_max = 70;
    checks++;
    if (n_overridden == 0 || n_switched_first == 0 || n_leader_change == 0 || n_second == 0)
      fail("w5: an outcome or a variant was not reached");
    $display("w5: %0d rounds with the drop overridden, %0d with the drop switched before the full set; %0d leader changes, %0d second all-ons, %0d marks taken",
             n_overridden, n_switched_first, n_leader_change, n_second, marks_taken);
  endtask

  // MAIN
  int seed;
  string scenario;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    void'($urandom(seed));
    frame_min = 30;
    frame_max = 70;
    frame_left = 5;
    rst_n = 1'b0;
    reset_dut();
    $display("tb_share_shed scenario %s seed %0d", scenario, seed);
    case (scenario)
      "steps": begin
        scenario_steps($urandom_range(2, MAX_DIES));
        reset_dut();
        scenario_steps(2);
        if (n_add == 0 || n_drop == 0 || n_band_hold == 0 || n_at_min == 0)
          fail($sformatf(
               "steps seen: %0d add, %0d drop, %0d band, %0d at minimum",
               n_add,
               n_drop,
               n_band_hold,
               n_at_min
               ));
      end
      "gating": begin
        scenario_gating();
        if (n_full_after_all_on == 0) fail("no full-set request after an all-on");
      end
      "members": scenario_members();
      "mark": scenario_mark();
      "w4": scenario_w4();
      "w5": scenario_w5();
      "single":  scenario_single();
      "random": begin
        scenario_random();
        reset_dut();
        scenario_random();
      end
      default:   fail($sformatf("no scenario named '%s'", scenario));
    endcase
    repeat (10) @(negedge clk);
    $display("%0d checks, %0d frames, %0d commits; %0d add, %0d drop, %0d full, %0d minimum",
             checks, frames_seen, commits, n_add, n_drop, n_full, n_min);
    $display("%0d full switches, %0d overridden and %0d cancelled commits, %0d confirming commits",
             full_switches, overrides, cancels, n_confirm);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog at 3,000,000 cycles");
    $finish;
  end

endmodule
