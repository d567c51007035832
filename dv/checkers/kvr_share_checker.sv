// Bound checker of the current-share unit.
module kvr_share_checker #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enum_run_i,
    input logic [PHASES_PER_DIE-1:0] active_mask_i,
    input logic [PHASES_PER_DIE-1:0] share_frame_mask_q,
    input logic [2:0] share_report_count_q,
    input logic [11:0] trim_limit_i,
    input logic tx_req_o,
    input logic [3:0] tx_type_o,
    input logic [7:0] tx_id_o,
    input logic [23:0] tx_payload_o,
    input logic tx_done_i,
    input logic [15:0] share_err_o,
    input logic [PHASES_PER_DIE*12-1:0] share_trim_o,
    input logic share_heartbeat_o,
    input logic enum_leader_i,
    input logic enum_commit_busy_i,
    input logic vloop_all_on_i,
    input logic dpwm_frame_start_i,
    input logic share_shed_req_o,
    input logic [5:0] share_shed_count_o,
    input logic [5:0] share_total_live_q,
    input logic [3:0] share_total_dies_q,
    input logic share_clear,
    input logic [5:0] enum_active_count_i,
    input logic lock_due_end_i,
    input logic share_shed_full_o
);
  localparam TRIM_W = 12;

  // LINK REQUEST
  // Only a die that leaves RUN drops its request.
  tx_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_req_o && !tx_done_i) |=> (tx_req_o && $stable(
      tx_type_o
  ) && $stable(
      tx_id_o
  ) && $stable(
      tx_payload_o
  )) || (!tx_req_o && !$past(enum_run_i)))
  else $error("SHARE request dropped or changed before done");

  heartbeat_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) share_heartbeat_o |-> $past(
      tx_req_o && tx_done_i
  ))
  else $error("heartbeat without a sent frame");

  // SHED REQUEST
  shed_req_gated :
  assert property (@(posedge clk) disable iff (!rst_n) share_shed_req_o |->
      (enum_run_i && enum_leader_i && !enum_commit_busy_i && !vloop_all_on_i))
  else $error("shed request while busy, in all-on, stopped or not leader");

  shed_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) share_shed_req_o |=> !share_shed_req_o)
  else $error("shed request longer than one cycle");

  // A die still waiting for the mark after an all-on must not hold a shed
  // commit that the others switch, so none is asked for before the ninth
  // frame start after the all-on.
  int frames_after_all_on;
  logic all_on_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_after_all_on <= 8;
      all_on_last <= 1'b0;
    end else begin
      all_on_last <= vloop_all_on_i;
      if (vloop_all_on_i || all_on_last) frames_after_all_on <= 0;
      else if (dpwm_frame_start_i && frames_after_all_on < 8)
        frames_after_all_on <= frames_after_all_on + 1;
    end
  end

  shed_quiet_after_all_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      (share_shed_req_o && share_shed_count_o != '0) |-> frames_after_all_on == 8)
  else $error("shed count %0d asked %0d frame starts after an all-on", share_shed_count_o,
              frames_after_all_on);

  shed_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) share_shed_req_o |->
      (share_shed_count_o < share_total_live_q &&
       (share_shed_count_o != 6'd1 || share_total_dies_q < 4'd2)))
  else
    $error(
        "shed count %0d with %0d live phases on %0d dies",
        share_shed_count_o,
        share_total_live_q,
        share_total_dies_q
    );

  live_totals_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_total_live_q <= PHASES_PER_DIE * MAX_DIES && share_total_dies_q <= MAX_DIES)
  else $error("live totals %0d phases on %0d dies", share_total_live_q, share_total_dies_q);

  cover_shed_drop :
  cover property (@(posedge clk) share_shed_req_o && share_shed_count_o != '0);
  cover_shed_full :
  cover property (@(posedge clk) share_shed_req_o && share_shed_count_o == '0);
  cover_member_cleared :
  cover property (@(posedge clk) share_clear);

  // FULL SET DUE
  // Every running die is due from the end of every all-on, whatever A is in
  // force, until the lock unit ends the wait or switches with its phases on.
  full_due_only_when_running :
  assert property (@(posedge clk) disable iff (!rst_n) share_shed_full_o |-> enum_run_i)
  else $error("full set due while stopped");

  full_due_from_all_on_end :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(share_shed_full_o) |->
      $past(vloop_all_on_i, 2) && !$past(vloop_all_on_i))
  else $error("full set due without the end of an all-on");

  full_due_until_due_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(share_shed_full_o) |->
      !enum_run_i || $past(lock_due_end_i || !enum_run_i))
  else $error("full set no longer due without a due end from the lock unit or a stop");

  cover_due_full_in_force :
  cover property (@(posedge clk) $rose(share_shed_full_o) && enum_active_count_i == '0);
  cover_due_through_all_on :
  cover property (@(posedge clk) share_shed_full_o && vloop_all_on_i);
  cover_due_end :
  cover property (@(posedge clk) $fell(share_shed_full_o) && enum_run_i);

  // OUTPUT LIMITS
  err_zero_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !enum_run_i |=> (share_err_o == '0))
  else $error("share error while not running");

  // The error register is six stages behind the all-on input.
  err_zero_in_all_on :
  assert property (@(posedge clk) disable iff (!rst_n) vloop_all_on_i [* 7] |-> (share_err_o == '0))
  else $error("share error %0d during all-on", $signed(share_err_o));

  err_zero_without_active_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (active_mask_i == '0) [* 7] |->
      (share_err_o == '0))
  else $error("share error %0d with no active phase", $signed(share_err_o));

  // DIE REPORT
  // The report counts the phases active in the frame it averages, never a
  // shed one.
  report_count_within_mask :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(share_frame_mask_q) [* 48] |->
      (share_report_count_q == 3'($countones(share_frame_mask_q))))
  else $error("die report counts %0d phases, mask %b", share_report_count_q, share_frame_mask_q);

  cover_err_applied :
  cover property (@(posedge clk) share_err_o != '0);

  for (genvar phase = 0; phase < PHASES_PER_DIE; phase++) begin : g_phase
    wire signed [TRIM_W-1:0] trim = share_trim_o[phase*TRIM_W+:TRIM_W];
    wire signed [TRIM_W+1:0] limit = trim_limit_i[TRIM_W-1] ? 14'sd2047 : $signed(
        {2'b00, trim_limit_i}
    );

    trim_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n) $stable(
        trim_limit_i
    ) [* 3] |-> (trim <= limit && trim >= -limit))
    else $error("phase %0d trim %0d beyond limit %0d", phase, trim, limit);
  end

endmodule

bind kvr_share kvr_share_checker #(
    .PHASES_PER_DIE(PHASES_PER_DIE),
    .MAX_DIES      (MAX_DIES)
) u_share_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .enum_run_i        (enum_run_i),
    .active_mask_i     (active_mask_i),
    .share_frame_mask_q(u_avg.share_frame_mask_q),
    .share_report_count_q(share_report_count),
    .trim_limit_i      (trim_limit_i),
    .tx_req_o          (tx_req_o),
    .tx_type_o         (tx_type_o),
    .tx_id_o           (tx_id_o),
    .tx_payload_o      (tx_payload_o),
    .tx_done_i         (tx_done_i),
    .share_err_o       (share_err_o),
    .share_trim_o      (share_trim_o),
    .share_heartbeat_o (share_heartbeat_o),
    .enum_leader_i     (enum_leader_i),
    .enum_commit_busy_i(enum_commit_busy_i),
    .vloop_all_on_i    (vloop_all_on_i),
    .dpwm_frame_start_i(dpwm_frame_start_i),
    .share_shed_req_o  (share_shed_req_o),
    .share_shed_count_o(share_shed_count_o),
    .share_total_live_q(share_total_live_q),
    .share_total_dies_q(share_total_dies_q),
    .share_clear       (share_clear),
    .enum_active_count_i(enum_active_count_i),
    .lock_due_end_i    (lock_due_end_i),
    .share_shed_full_o (share_shed_full_o)
);
