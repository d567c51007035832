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
  localparam TAKE_CYCLES_LEADER = 128;  // take window from the end of the all-on
  localparam TAKE_CYCLES_FOLLOWER = 256;
  localparam TAKE_FRAMES_LEADER = 6;  // frame starts after that end that clear the take flag
  localparam TAKE_FRAMES_FOLLOWER = 8;  // at the latest by the ninth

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
  wire share_full;
  wire share_take;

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
  wire share_full_follower;
  wire share_take_follower;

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
      .lock_due_end_i     (full_switch),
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
      .lock_full_switch_i (full_switch),
      .lock_due_end_i     (full_switch),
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

  // LOCK STAND-IN
  // It marks SYNC at a frame start while the unit reports the full set due
  // or raises the take flag and mark_ready is high, and makes the next frame
  // start a full switch. Enumeration's stand-in then takes A to 0 and
  // cancels a pending shed commit.
  bit mark_sent;
  bit switch_last;
  bit commit_pending;  // the commit stand-in below holds a request
  bit commit_cancel;  // a full switch dropped the pending commit
  bit follower_holds;  // the follower holds the stand-in's commit
  int full_switches;
  int cancels;
  int marks_sent;

  always @(negedge clk) begin
    frame_start = 1'b0;
    full_switch = 1'b0;
    if (switch_last && run) active_count = '0;
    switch_last = 1'b0;
    if (rst_n) begin
      frame_age++;
      if (frame_left == 0) begin
        frame_start = 1'b1;
        frame_age   = 0;
        frame_left  = $urandom_range(frame_min, frame_max) - 1;
        full_switch = mark_sent && run;
        mark_sent   = (share_full || share_take) && mark_ready && leader && !full_switch;
        if (mark_sent) marks_sent++;
        if (full_switch) begin
          full_switches++;
          switch_last = 1'b1;
          if (commit_pending && busy && commit_pending_count != 0) begin
            commit_cancel = 1'b1;
            follower_holds = 1'b0;
            cancels++;
          end
        end
      end else begin
        frame_left--;
      end
    end else begin
      mark_sent = 1'b0;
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
  // are dropped. The follower holds the commit from the CONFIG on.
  bit commit_auto;
  bit commit_ignore;
  bit config_hold;  // the CONFIG waits until this falls
  bit switch_hold;  // after the CONFIG, F is the first frame start after this falls
  longint switch_cycle;  // cycle of the frame start of the last F
  bit config_delivered;
  int config_lag_max;
  int commit_frames_min;  // frame starts from the CONFIG to F
  int commit_pending_count;
  int commits;
  int ignored;

  assign busy_follower = follower_holds;

  always @(posedge clk) begin
    if (rst_n && shed_req && commit_auto && !commit_pending) begin
      if (commit_ignore) begin
        ignored++;
      end else begin
        commit_pending = 1'b1;
        commit_pending_count = shed_count;
      end
    end
  end

  task automatic wait_frames_or_cancel(input int count);
    while (count > 0 && !commit_cancel) begin
      @(posedge clk);
      if (frame_start) begin
        count--;
        if (count == 0) switch_cycle = cycle;
      end
    end
    @(negedge clk);
  endtask

  initial begin
    commit_pending = 1'b0;
    follower_holds = 1'b0;
    config_delivered = 1'b0;
    forever begin
      @(negedge clk);
      if (commit_pending) begin
        int lag;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        busy = 1'b1;
        commit_cancel = 1'b0;
        config_delivered = 1'b0;
        lag = $urandom_range(0, config_lag_max);
        while ((lag > 0 || config_hold) && !commit_cancel) begin
          @(negedge clk);
          if (lag > 0) lag--;
        end
        if (!commit_cancel) begin
          send_config();
          follower_holds = !commit_cancel;
          config_delivered = 1'b1;
        end
        if (switch_hold) begin
          while (switch_hold && !commit_cancel) @(negedge clk);
          wait_frames_or_cancel(1);
        end else begin
          wait_frames_or_cancel($urandom_range(commit_frames_min, 4));
        end
        if (!commit_cancel) active_count = 6'(commit_pending_count);
        follower_holds = 1'b0;
        if (!commit_cancel) repeat ($urandom_range(1, 20)) @(negedge clk);
        busy = 1'b0;
        if (!commit_cancel) commits++;
        commit_cancel = 1'b0;
        config_delivered = 1'b0;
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
  bit check_marks;  // every mark must find a flag latched on the follower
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

  // The take flag of each die. The clear at the sixth (leader) or eighth
  // to ninth (follower) frame start after the end of the all-on is not
  // pinned to a cycle, so the flag is left unchecked from the cycle after
  // that frame start until it must be low.
  typedef enum int {
    TAKE_LOW,
    TAKE_HIGH,
    TAKE_EITHER,  // from the first frame start that may clear it
    TAKE_EITHER_LAST  // one cycle more, then low
  } take_e;
  take_e m_take;
  take_e m_take_follower;
  longint m_end_cycle;  // cycle of the last end of an all-on
  longint m_end_cycle_follower;
  int m_end_frames;  // frame starts since that end, up to 100
  int m_end_frames_follower;
  int m_a_frame;  // A in force at the last frame start
  longint m_frame_cycle;  // and its cycle
  bit m_leader_frame;  // enum_leader_i at that frame start
  bit m_leader_last;
  bit m_stopped;  // the die stopped since the end of its last all-on
  bit m_take_seen;  // the take flag was up in the last cycle
  bit m_take_seen_follower;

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
  int n_take;
  int n_take_follower;
  int n_take_clear_leader;  // take flags cleared by a change of enum_leader_i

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
    m_take = TAKE_LOW;
    m_take_follower = TAKE_LOW;
    m_end_cycle = -100000;
    m_end_cycle_follower = -100000;
    m_end_frames = 100;
    m_end_frames_follower = 100;
    m_a_frame = 0;
    m_frame_cycle = 0;
    m_leader_frame = 1'b0;
    m_leader_last = 1'b0;
    m_stopped = 1'b0;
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

  // Next state of a die's take flag at a clock edge. It rises in the cycle
  // after a frame start at which A in force turns from 0 to not 0, when
  // that frame start lies at most the die's window after the end of its
  // all-on. Whether the window still counts from an end before the die
  // stopped is not specified, so such a rise is left unchecked.
  function automatic take_e take_next(input take_e now, input bit die_all_on,
                                      input bit leader_now, input bit leader_before,
                                      input bit leader_frame, input longint end_cycle,
                                      input int end_frames, input int clear_frames,
                                      input int last_frames);
    int window;
    window = leader_frame ? TAKE_CYCLES_LEADER : TAKE_CYCLES_FOLLOWER;
    if (!run || full_switch || die_all_on || leader_now != leader_before) return TAKE_LOW;
    if (m_frame_last && m_a_frame == 0 && active_count != 0 &&
        m_frame_cycle - end_cycle >= 0 && m_frame_cycle - end_cycle <= window)
      return (end_frames >= clear_frames || m_stopped) ? TAKE_EITHER : TAKE_HIGH;
    if (now == TAKE_HIGH && frame_start && end_frames + 1 == clear_frames) now = TAKE_EITHER;
    if (now == TAKE_EITHER && frame_start && end_frames + 1 >= last_frames)
      return TAKE_EITHER_LAST;
    if (now == TAKE_EITHER_LAST) return TAKE_LOW;
    return now;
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
      bit take_on;
      bit take_on_follower;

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

      // due and take flags, every cycle
      full_due = run && !all_on && m_due && active_count != 0;
      full_due_follower = run && !all_on_follower && m_due_follower && active_count != 0;
      take_on = run && !all_on && m_take == TAKE_HIGH && active_count != 0;
      take_on_follower = run && !all_on_follower && m_take_follower == TAKE_HIGH &&
          active_count != 0;
      checks += 4;
      if (share_full !== full_due)
        fail($sformatf("full set due %b, expected %b (A %0d)", share_full, full_due, active_count));
      if (share_full_follower !== full_due_follower)
        fail($sformatf("follower's full set due %b, expected %b (A %0d)", share_full_follower,
                       full_due_follower, active_count));
      if (m_take inside {TAKE_LOW, TAKE_HIGH} && share_take !== take_on)
        fail($sformatf("take flag %b, expected %b (A %0d, %0d cycles and %0d frame starts from the end of the all-on)",
                       share_take, take_on, active_count, cycle - m_end_cycle, m_end_frames));
      if (m_take_follower inside {TAKE_LOW, TAKE_HIGH} && share_take_follower !== take_on_follower)
        fail($sformatf("follower's take flag %b, expected %b (A %0d, %0d cycles and %0d frame starts from the end of the all-on)",
                       share_take_follower, take_on_follower, active_count,
                       cycle - m_end_cycle_follower, m_end_frames_follower));
      if (active_count == 0 && (share_full || share_full_follower || share_take ||
                                share_take_follower))
        fail("full set due or take flag with A in force 0");
      if (take_on && !m_take_seen) n_take++;
      if (take_on_follower && !m_take_seen_follower) n_take_follower++;
      m_take_seen = take_on;
      m_take_seen_follower = take_on_follower;
      if (frame_start) begin
        if (shed_req_follower !== 1'b0) fail("shed request of the follower");
        if (full_due) n_full_due++;
        if (full_due && full_due_follower) n_due_both++;
        if (check_agree && !all_on && !all_on_follower && !m_all_on_last &&
            !m_all_on_last_follower) begin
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
        // rule 2 waits while the leader holds the due or the take flag
        flag_held = m_due || m_take != TAKE_LOW;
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
      if (!run || busy || expect_req || full_switch) m_frames = 0;
      else if (frame_start && m_frames != 65535) m_frames++;
      if (!run) m_add_due = 1'b0;
      else if (m_all_on_last && !all_on) m_add_due = 1'b1;
      else if (full_switch) m_add_due = 1'b0;
      else if (frame_start && m_table_ready && full && !busy) m_add_due = 1'b0;

      // full set due, set only when the end of the all-on finds A not 0, and
      // cleared a cycle after a frame start with A 0
      if (!run) m_due = 1'b0;
      else if (m_all_on_last && !all_on && active_count != 0) m_due = 1'b1;
      else if (full_switch) m_due = 1'b0;
      else if (m_frame_last && active_count == 0) m_due = 1'b0;
      if (!run) m_due_follower = 1'b0;
      else if (m_all_on_last_follower && !all_on_follower && active_count != 0)
        m_due_follower = 1'b1;
      else if (full_switch) m_due_follower = 1'b0;
      else if (m_frame_last && active_count == 0) m_due_follower = 1'b0;

      // take flags
      if (m_take == TAKE_HIGH && leader != m_leader_last) n_take_clear_leader++;
      m_take = take_next(m_take, all_on, leader, m_leader_last, m_leader_frame, m_end_cycle,
                         m_end_frames, TAKE_FRAMES_LEADER, TAKE_FRAMES_LEADER);
      m_take_follower = take_next(m_take_follower, all_on_follower, 1'b0, 1'b0, 1'b0,
                                  m_end_cycle_follower, m_end_frames_follower,
                                  TAKE_FRAMES_FOLLOWER, TAKE_FRAMES_FOLLOWER + 1);
      if (!run) m_stopped = 1'b1;
      else if ((m_all_on_last && !all_on) || (m_all_on_last_follower && !all_on_follower))
        m_stopped = 1'b0;
      if (m_all_on_last && !all_on) m_end_cycle = cycle;
      if (m_all_on_last_follower && !all_on_follower) m_end_cycle_follower = cycle;
      if (all_on || m_all_on_last) m_end_frames = 0;
      else if (frame_start && m_end_frames < 100) m_end_frames++;
      if (all_on_follower || m_all_on_last_follower) m_end_frames_follower = 0;
      else if (frame_start && m_end_frames_follower < 100) m_end_frames_follower++;
      if (frame_start) begin
        m_a_frame = int'(active_count);
        m_frame_cycle = cycle;
        m_leader_frame = leader;
      end
      m_leader_last = leader;

      if (all_on || m_all_on_last) m_since = 0;
      else if (frame_start && m_since != QUIET_FRAMES) m_since++;
      m_frame_last = frame_start;
      m_all_on_last_follower = all_on_follower;
      m_all_on_last = all_on;
      if (!run || expect_req) m_confirm = 1'b0;
      else if (full_switch) m_confirm = 1'b1;

      // SHARE frames of members
      if (rx_valid && rx_type == FT_SHARE && rx_id[7:5] < MAX_DIES && members[rx_id[7:5]]) begin
        m_sum[rx_id[7:5]] = rx_payload[23:12];
        m_live[rx_id[7:5]] = rx_payload[8:6];
        m_reported[rx_id[7:5]] = 1'b1;
      end
    end
  end

  // MARK TAKEN BY THE FOLLOWER
  // The follower's lock unit takes the leader's mark only in a frame whose
  // due or take flag is set, that is with share_full or share_take high at
  // the frame start or up to count CAPTURE + 16 of that frame (CAPTURE 32 at
  // reset), so every mark the leader sends must find one of them.
  localparam FLAG_COUNTS = 48;
  bit mark_frame;  // the frame in progress carries the leader's mark
  bit mark_frame_flag;  // and the follower latched a flag in it
  int marks_taken;
  int marks_missed;
  bit due_seen;  // share_full in any cycle since the scenario cleared it
  bit due_seen_follower;
  bit take_seen;
  bit take_seen_follower;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_frame = 1'b0;
      mark_frame_flag = 1'b0;
    end else if (frame_start) begin
      if (mark_frame && mark_frame_flag) marks_taken++;
      if (mark_frame && !mark_frame_flag) begin
        marks_missed++;
        if (check_marks) fail("the leader marked in a frame with no flag latched on the follower");
      end
      mark_frame = mark_sent;
      mark_frame_flag = share_full_follower || share_take_follower;
    end else if (mark_frame && frame_age <= FLAG_COUNTS) begin
      if (share_full_follower || share_take_follower) mark_frame_flag = 1'b1;
    end
    if (share_full) due_seen = 1'b1;
    if (share_full_follower) due_seen_follower = 1'b1;
    if (share_take) take_seen = 1'b1;
    if (share_take_follower) take_seen_follower = 1'b1;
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

  // All-on with the lock able to mark: with phases shed the full set comes
  // by a full switch, which also cancels a pending drop, and the leader
  // confirms it by commit. On odd rounds a drop from the full count is
  // pending when a short all-on ends, with its CONFIG delivered and its F
  // four frames on. No die is due then, the drop switches at F, and the
  // leader marks only if its take flag rose, else it asks for the full set.
  // On rounds 2 and 6 a drop from one above the minimum is pending at the
  // end, so the full switch cancels it.
  task automatic scenario_mark();
    int drop;
    int band;
    int switches;
    int cancelled;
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
      set_current(drop);
      while (count_in_force() > min_count) settle(1);
      pending_shed = round % 4 == 2 && live_total() > min_count + 1;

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
      switches = full_switches;
      cancelled = cancels;
      take_seen = 1'b0;
      @(negedge clk);
      all_on = 1'b1;
      wait_frames((round % 2 == 1 || pending_shed) ? $urandom_range(0, 1) : $urandom_range(1, 6));
      repeat ($urandom_range(0, 30)) @(negedge clk);
      end_all_on();
      if (round % 2 == 1) begin
        while (commit_pending) @(negedge clk);
        checks++;
        if (count_in_force() != live_total() - 1 || cancels != cancelled)
          fail($sformatf("round %0d: count %0d and %0d cancelled drops after F, expected %0d and none",
                         round, count_in_force(), cancels - cancelled, live_total() - 1));
        for (int frame = 0; frame < 12 && (busy || commit_pending ||
                                          count_in_force() != live_total()); frame++)
          wait_frames(1);
        checks++;
        if (full_switches != switches + int'(take_seen && mark_ready) ||
            count_in_force() != live_total())
          fail($sformatf("round %0d: %0d full switches with take flag %b, count %0d of %0d", round,
                         full_switches - switches, take_seen, count_in_force(), live_total()));
      end else begin
        wait_frames(3);
        if (!mark_ready) settle(3);
        checks++;
        if (full_switches != switches + int'(mark_ready) || count_in_force() != live_total() ||
            cancels != cancelled + int'(pending_shed && mark_ready))
          fail($sformatf("round %0d: %0d full switches, %0d cancelled drops, count %0d of %0d after the all-on",
                         round, full_switches - switches, cancels - cancelled, count_in_force(),
                         live_total()));
      end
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
    if (n_confirm < 3 || cancels == 0 || n_full_due == 0 || n_full_after_all_on == 0)
      fail($sformatf("%0d confirming commits, %0d cancelled drops, %0d frames with the full set due",
                     n_confirm, cancels, n_full_due));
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
  // up to five cycles later. A drop is pending at the end of the all-on with
  // its CONFIG not yet delivered, or is asked for in the frame of the end,
  // or was delivered before the end, or is asked for after the end while the
  // follower lacks the first SHARE of a third member. With the full set in
  // force at the end no die is due, and the drop switches at its F. The
  // dies must agree on the full set being due at every frame start outside
  // the all-on, which an all-on with the drop in force tests.
  task automatic scenario_w4();
    int drop;
    int band;
    int live;
    int cancelled;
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
      cancelled = cancels;
      $display("%0t: w4 round %0d, follower %0d cycles late", $time, round, follow_lag);
      case (round % 4)
        0: begin
          // the CONFIG reaches the dies after their first frame start
          config_hold = 1'b1;
          set_current(drop * (live - 1) - 10);
          while (!busy) @(negedge clk);
          all_on = 1'b1;
          repeat ($urandom_range(2, 40)) @(negedge clk);
          end_all_on();
          while (all_on_follower) @(negedge clk);
          wait_frames(1);
          repeat ($urandom_range(0, 20)) @(negedge clk);
          config_hold = 1'b0;
          while (commit_pending) @(negedge clk);
          if (count_in_force() != live - 1)
            fail($sformatf("round %0d: count %0d after the drop, expected %0d", round,
                           count_in_force(), live - 1));
          // the full set follows by commit
          set_current(drop * (live - 1) + 10);
          settle(2);
          while (busy || commit_pending) @(negedge clk);
          if (count_in_force() != live)
            fail($sformatf("round %0d: count %0d after the full-set commit", round,
                           count_in_force()));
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
          // full set in force: no die is due, and the drop switches at F
          int switches;
          commit_frames_min = 4;
          set_current(drop * (live - 1) - 10);
          while (!config_delivered) @(negedge clk);
          due_seen = 1'b0;
          due_seen_follower = 1'b0;
          all_on = 1'b1;
          repeat ($urandom_range(2, 20)) @(negedge clk);
          end_all_on();
          while (commit_pending) @(negedge clk);
          if (cancels != cancelled || count_in_force() != live - 1 || due_seen ||
              due_seen_follower)
            fail($sformatf("round %0d: %0d cancelled drops, count %0d, due %b and %b, expected the drop at F and no die due",
                           round, cancels - cancelled, count_in_force(), due_seen,
                           due_seen_follower));
          commit_frames_min = 1;

          // the full set by commit, after a mark on the take flag or by rule 2
          for (int frame = 0; frame < 12 && (busy || commit_pending ||
                                            count_in_force() != live); frame++)
            wait_frames(1);
          if (count_in_force() != live)
            fail($sformatf("round %0d: count %0d, expected the full set by commit", round,
                           count_in_force()));

          // an all-on with the drop in force: both dies due, and a full switch
          set_current(drop * (live - 1) - 10);
          while (count_in_force() != live - 1) settle(1);
          switches = full_switches;
          all_on = 1'b1;
          repeat ($urandom_range(2, 20)) @(negedge clk);
          end_all_on();
          wait_frames(3);
          if (full_switches != switches + 1 || count_in_force() != live)
            fail($sformatf("round %0d: %0d full switches, count %0d after an all-on with phases shed",
                           round, full_switches - switches, count_in_force()));
        end
      endcase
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
  // a round. A die is due only when F came before its end, and its take flag
  // rises only when F came at most 128 (leader) or 256 (follower) cycles
  // after its end. The leader marks on either flag, both dies then take the
  // full set at the next frame start and the leader confirms it by commit
  // (rule 1). Otherwise the drop stays and the leader asks for the full set
  // (rule 2). Some rounds change the leader input or start a second all-on
  // while the leader's take flag is up.
  task automatic scenario_w5();
    int drop;
    int band;
    int live;
    int n_by_due;
    int n_by_take;
    int n_by_rule2;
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
    n_by_due = 0;
    n_by_take = 0;
    n_by_rule2 = 0;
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
      bit leader_due;
      bit follower_due;
      bit leader_take;
      bit follower_take;
      bit marked;
      int switches;
      int cancelled;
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
      if (count_in_force() != live || busy || commit_pending) begin
        fail($sformatf("round %0d: scenario not reached, count %0d before the drop", round,
                       count_in_force()));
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
      take_seen = 1'b0;
      take_seen_follower = 1'b0;
      switches = full_switches;
      cancelled = cancels;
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

      // the drop switches at F, and a variant acts two cycles after the
      // leader's take flag rose
      while (cycle < f + 3) @(negedge clk);
      checks++;
      if (switch_cycle != f || count_in_force() != live - 1)
        fail($sformatf("round %0d: scenario not reached, F at cycle %0d with count %0d, planned at %0d",
                       round, switch_cycle, count_in_force(), f));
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

      // the outcome, once the full set is back by commit
      for (int frames = 0; frames < 20 && (busy || commit_pending ||
                                          count_in_force() != live ||
                                          n_confirm + n_rule2 == confirms + rule2s); frames++)
        wait_frames(1);
      leader_due = x <= -1;
      follower_due = x - skew <= -1;
      leader_take = x >= 0 && x <= TAKE_CYCLES_LEADER;
      follower_take = x - skew >= 0 && x - skew <= TAKE_CYCLES_FOLLOWER;
      marked = (variant == 2) || (variant == 0 && (leader_due || leader_take));
      checks += 6;
      if (due_seen != (leader_due || variant == 2) ||
          due_seen_follower != (follower_due || variant == 2))
        fail($sformatf("round %0d: due %b on the leader and %b on the follower, expected %b and %b",
                       round, due_seen, due_seen_follower, leader_due || variant == 2,
                       follower_due || variant == 2));
      if (take_seen != leader_take || take_seen_follower != follower_take)
        fail($sformatf("round %0d: take flag %b on the leader and %b on the follower, expected %b and %b",
                       round, take_seen, take_seen_follower, leader_take, follower_take));
      if (full_switches != switches + int'(marked))
        fail($sformatf("round %0d: %0d full switches, expected %0d", round,
                       full_switches - switches, int'(marked)));
      if (cancels != cancelled) fail($sformatf("round %0d: the drop was cancelled", round));
      if (n_confirm != confirms + int'(marked) || n_rule2 != rule2s + int'(!marked))
        fail($sformatf("round %0d: %0d full-set commits by rule 1 and %0d by rule 2, expected %0d and %0d",
                       round, n_confirm - confirms, n_rule2 - rule2s, int'(marked),
                       int'(!marked)));
      if (count_in_force() != live || busy || commit_pending)
        fail($sformatf("round %0d: count %0d after the round, expected the full set", round,
                       count_in_force()));
      if (marked && leader_due) n_by_due++;
      else if (marked) n_by_take++;
      else n_by_rule2++;
      follower_own_all_on = 1'b0;
    end
    check_marks = 1'b0;
    config_lag_max = 60;
    frame_min = 30;
    frame_max = 70;
    checks++;
    if (n_by_due == 0 || n_by_take == 0 || n_by_rule2 == 0 || n_leader_change == 0 ||
        n_second == 0 || n_take_clear_leader == 0)
      fail("w5: an outcome or a variant was not reached");
    $display("w5: %0d rounds marked on the due flag, %0d on the take flag, %0d by rule 2; %0d leader changes, %0d second all-ons, %0d marks taken",
             n_by_due, n_by_take, n_by_rule2, n_leader_change, n_second, marks_taken);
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
    $display("%0d full switches, %0d cancelled commits, %0d confirming commits", full_switches,
             cancels, n_confirm);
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
