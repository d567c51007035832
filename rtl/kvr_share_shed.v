// Leader's shedding decision, one active count step per commit.
module kvr_share_shed (
    clk,
    rst_n,
    shed_drop_i,
    shed_add_i,
    shed_dwell_i,
    dpwm_frame_start_i,
    enum_run_i,
    enum_leader_i,
    enum_commit_busy_i,
    enum_active_count_i,
    vloop_all_on_i,
    share_stack_sum_i,
    share_live_total_i,
    share_live_dies_i,
    share_table_ready_i,
    lock_mark_ready_i,
    lock_full_switch_i,
    lock_due_end_i,
    share_shed_req_o,
    share_shed_count_o,
    share_shed_full_o
);
  `include "kvr_widths.vh"

  localparam SUM_W = KVR_CURRENT_SUM_W + KVR_DIE_W;
  localparam THRESHOLD_W = 12;
  localparam DWELL_W = 16;
  localparam LIMIT_W = THRESHOLD_W + KVR_NPHASE_W;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [THRESHOLD_W-1:0] shed_drop_i;  // per remaining phase
  input wire [THRESHOLD_W-1:0] shed_add_i;  // per active phase
  input wire [DWELL_W-1:0] shed_dwell_i;  // frames

  // DIE STATE
  input wire dpwm_frame_start_i;
  input wire enum_run_i;
  input wire enum_leader_i;
  input wire enum_commit_busy_i;
  input wire [KVR_NPHASE_W-1:0] enum_active_count_i;  // 0 for every live phase
  input wire vloop_all_on_i;

  // STACK TABLE
  input wire [SUM_W-1:0] share_stack_sum_i;
  input wire [KVR_NPHASE_W-1:0] share_live_total_i;
  input wire [KVR_NDIE_W-1:0] share_live_dies_i;
  input wire share_table_ready_i;  // every member has reported

  // FULL SWITCH
  input wire lock_mark_ready_i;  // the lock unit can send the mark
  input wire lock_full_switch_i;
  input wire lock_due_end_i;  // the wait for the mark has ended

  // REQUEST
  output wire share_shed_req_o;
  output wire [KVR_NPHASE_W-1:0] share_shed_count_o;  // 0 for the full set
  output wire share_shed_full_o;  // the full set is due, for the mark and the wait

  localparam [KVR_NPHASE_W-1:0] COUNT_ONE = {{(KVR_NPHASE_W - 1) {1'b0}}, 1'b1};
  localparam [KVR_NPHASE_W-1:0] COUNT_TWO = {{(KVR_NPHASE_W - 2) {1'b0}}, 2'b10};
  localparam [KVR_NDIE_W-1:0] DIES_TWO = {{(KVR_NDIE_W - 2) {1'b0}}, 2'b10};
  localparam [LIMIT_W-1:0] LIMIT_ONE = {{(LIMIT_W - 1) {1'b0}}, 1'b1};
  localparam QUIET_W = 4;
  localparam [QUIET_W-1:0] QUIET_FRAMES = 4'd8;

  // REQUEST GATES
  reg share_shed_req_q;
  wire share_shed_open = enum_run_i && enum_leader_i && !enum_commit_busy_i && !vloop_all_on_i;
  wire share_shed_req = share_shed_req_q && share_shed_open;

  // FRAMES SINCE THE LAST COMMIT
  reg [DWELL_W-1:0] share_shed_frames_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_shed_frames_q <= {DWELL_W{1'b0}};
    end else if (!enum_run_i || enum_commit_busy_i || share_shed_req || lock_full_switch_i) begin
      share_shed_frames_q <= {DWELL_W{1'b0}};
    end else if (dpwm_frame_start_i && !(&share_shed_frames_q)) begin
      share_shed_frames_q <= share_shed_frames_q + 1'b1;
    end
  end

  // COUNT IN FORCE
  wire share_shed_full = (enum_active_count_i == {KVR_NPHASE_W{1'b0}}) ||
      (enum_active_count_i >= share_live_total_i);
  wire [KVR_NPHASE_W-1:0] share_shed_count = share_shed_full ? share_live_total_i :
                                                               enum_active_count_i;

  // ADD AFTER ALL-ON
  // A full switch is confirmed by a commit of the full set, which brings a
  // die that missed the mark to the full set one commit lead later.
  reg share_shed_all_on_q;
  reg share_shed_add_due_q;
  reg share_shed_confirm_q;

  wire share_shed_all_on_end = share_shed_all_on_q && !vloop_all_on_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_shed_all_on_q  <= 1'b0;
      share_shed_add_due_q <= 1'b0;
      share_shed_confirm_q <= 1'b0;
    end else begin
      share_shed_all_on_q <= vloop_all_on_i;
      if (!enum_run_i || share_shed_req) begin
        share_shed_confirm_q <= 1'b0;
      end else if (lock_full_switch_i) begin
        share_shed_confirm_q <= 1'b1;
      end

      if (!enum_run_i) begin
        share_shed_add_due_q <= 1'b0;
      end else if (share_shed_all_on_end) begin
        share_shed_add_due_q <= 1'b1;
      end else if (lock_full_switch_i) begin
        share_shed_add_due_q <= 1'b0;
      end else if (dpwm_frame_start_i && share_table_ready_i && share_shed_full && !enum_commit_busy_i) begin
        share_shed_add_due_q <= 1'b0;
      end
    end
  end

  // FULL SET DUE
  // Every die is due at the end of every all-on, whatever A is in force, so
  // the choice never depends on where the end fell against a drop's F. A
  // held switch leaves the die due, so a holding die still takes the mark.
  reg share_shed_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_shed_due_q <= 1'b0;
    end else if (!enum_run_i) begin
      share_shed_due_q <= 1'b0;
    end else if (share_shed_all_on_end) begin
      share_shed_due_q <= 1'b1;
    end else if (lock_due_end_i) begin
      share_shed_due_q <= 1'b0;
    end
  end

  // QUIET AFTER ALL-ON
  // A die's wait for the mark ends by the eighth frame start after the
  // all-on, which can be the leader's ninth. Shed requests wait until then,
  // so no die in the wait holds a shed commit that the others switch.
  reg [QUIET_W-1:0] share_shed_since_q;

  wire share_shed_quiet = share_shed_since_q == QUIET_FRAMES;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_shed_since_q <= QUIET_FRAMES;
    end else if (vloop_all_on_i || share_shed_all_on_q) begin
      share_shed_since_q <= {QUIET_W{1'b0}};
    end else if (dpwm_frame_start_i && !share_shed_quiet) begin
      share_shed_since_q <= share_shed_since_q + 1'b1;
    end
  end

  // FRAME SNAPSHOT
  // Every input of a decision is taken at one frame start, so a table write
  // during the two decision cycles cannot mix old and new values.
  reg share_shed_eval_s1;  // cycle after a frame start
  reg share_shed_eval_s2;
  reg share_shed_ready_s1;
  reg share_shed_enabled_s1;
  reg share_shed_add_due_s1;
  reg share_shed_due_s1;
  reg share_shed_quiet_s1;
  reg share_shed_confirm_s1;
  reg share_shed_mark_ready_s1;
  reg share_shed_dwell_s1;
  reg share_shed_settled_s1;
  reg [SUM_W-1:0] share_shed_sum_s1;
  reg [KVR_NPHASE_W-1:0] share_shed_live_s1;
  reg [KVR_NPHASE_W-1:0] share_shed_count_s1;
  reg [KVR_NPHASE_W-1:0] share_shed_min_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_shed_eval_s1 <= 1'b0;
      share_shed_eval_s2 <= 1'b0;
      share_shed_ready_s1 <= 1'b0;
      share_shed_enabled_s1 <= 1'b0;
      share_shed_add_due_s1 <= 1'b0;
      share_shed_due_s1 <= 1'b0;
      share_shed_quiet_s1 <= 1'b0;
      share_shed_confirm_s1 <= 1'b0;
      share_shed_mark_ready_s1 <= 1'b0;
      share_shed_dwell_s1 <= 1'b0;
      share_shed_settled_s1 <= 1'b0;
      share_shed_sum_s1 <= {SUM_W{1'b0}};
      share_shed_live_s1 <= {KVR_NPHASE_W{1'b0}};
      share_shed_count_s1 <= {KVR_NPHASE_W{1'b0}};
      share_shed_min_s1 <= {KVR_NPHASE_W{1'b0}};
    end else begin
      share_shed_eval_s1 <= dpwm_frame_start_i;
      share_shed_eval_s2 <= share_shed_eval_s1;
      if (dpwm_frame_start_i) begin
        share_shed_ready_s1 <= share_table_ready_i && (share_live_total_i != {KVR_NPHASE_W{1'b0}});
        share_shed_enabled_s1 <= (shed_drop_i != {THRESHOLD_W{1'b0}}) && (shed_add_i > shed_drop_i);
        share_shed_add_due_s1 <= share_shed_add_due_q;
        share_shed_due_s1 <= share_shed_due_q;
        share_shed_quiet_s1 <= share_shed_quiet;
        share_shed_confirm_s1 <= share_shed_confirm_q;
        share_shed_mark_ready_s1 <= lock_mark_ready_i;
        share_shed_settled_s1 <= (share_shed_frames_q != {DWELL_W{1'b0}});
        share_shed_dwell_s1 <= (share_shed_frames_q != {DWELL_W{1'b0}}) &&
            (share_shed_frames_q >= shed_dwell_i);
        share_shed_sum_s1 <= share_stack_sum_i;
        share_shed_live_s1 <= share_live_total_i;
        share_shed_count_s1 <= share_shed_count;
        share_shed_min_s1 <= (share_live_dies_i >= DIES_TWO) ? COUNT_TWO : COUNT_ONE;
      end
    end
  end

  // THRESHOLDS AT THE COUNT IN FORCE
  reg  [LIMIT_W-1:0] share_shed_add_limit_s2;
  reg  [LIMIT_W-1:0] share_shed_drop_limit_s2;

  wire [LIMIT_W-1:0] share_shed_add_wide = {{KVR_NPHASE_W{1'b0}}, shed_add_i};
  wire [LIMIT_W-1:0] share_shed_drop_wide = {{KVR_NPHASE_W{1'b0}}, shed_drop_i};
  wire [LIMIT_W-1:0] share_shed_count_wide = {{THRESHOLD_W{1'b0}}, share_shed_count_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_shed_add_limit_s2  <= {LIMIT_W{1'b0}};
      share_shed_drop_limit_s2 <= {LIMIT_W{1'b0}};
    end else if (share_shed_eval_s1) begin
      share_shed_add_limit_s2  <= share_shed_add_wide * share_shed_count_wide;
      share_shed_drop_limit_s2 <= share_shed_drop_wide * (share_shed_count_wide - LIMIT_ONE);
    end
  end

  // DECISION
  wire [LIMIT_W-1:0] share_shed_sum_wide = {{(LIMIT_W - SUM_W) {1'b0}}, share_shed_sum_s1};
  wire share_shed_short = share_shed_count_s1 < share_shed_live_s1;
  // While the leader is due and can mark, the mark brings the full set, so
  // the commit waits and the exchange stays idle for the mark.
  wire share_shed_want_full = share_shed_confirm_s1 || (share_shed_short &&
      ((share_shed_add_due_s1 && (!share_shed_mark_ready_s1 || !share_shed_due_s1)) ||
       !share_shed_enabled_s1));
  wire share_shed_step = share_shed_enabled_s1 && share_shed_quiet_s1;
  wire share_shed_want_min = share_shed_step && (share_shed_count_s1 < share_shed_min_s1);
  wire share_shed_want_add = share_shed_step && share_shed_dwell_s1 && share_shed_short &&
      (share_shed_sum_wide > share_shed_add_limit_s2);
  wire share_shed_want_drop = share_shed_step && share_shed_dwell_s1 &&
      (share_shed_count_s1 > share_shed_min_s1) &&
      (share_shed_sum_wide < share_shed_drop_limit_s2);
  wire share_shed_want = share_shed_eval_s2 && share_shed_ready_s1 && share_shed_settled_s1 &&
      (share_shed_want_full || share_shed_want_min || share_shed_want_add ||
       share_shed_want_drop);

  reg [KVR_NPHASE_W-1:0] share_shed_target;

  always @(*) begin
    if (share_shed_want_full) begin
      share_shed_target = share_shed_live_s1;
    end else if (share_shed_want_min) begin
      share_shed_target = share_shed_min_s1;
    end else if (share_shed_want_add) begin
      share_shed_target = share_shed_count_s1 + COUNT_ONE;
    end else begin
      share_shed_target = share_shed_count_s1 - COUNT_ONE;
    end
  end

  reg [KVR_NPHASE_W-1:0] share_shed_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_shed_req_q   <= 1'b0;
      share_shed_count_q <= {KVR_NPHASE_W{1'b0}};
    end else begin
      share_shed_req_q <= share_shed_want && share_shed_open &&
          (share_shed_want_full || share_shed_quiet);
      if (share_shed_want) begin
        share_shed_count_q <= (share_shed_target >= share_shed_live_s1) ?
            {KVR_NPHASE_W{1'b0}} : share_shed_target;
      end
    end
  end

  // OUTPUTS
  assign share_shed_req_o   = share_shed_req;
  assign share_shed_count_o = share_shed_count_q;
  assign share_shed_full_o  = enum_run_i && share_shed_due_q;

endmodule
