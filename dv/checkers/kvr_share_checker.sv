// Bound checker of the current-share unit.
module kvr_share_checker #(
    parameter PHASES_PER_DIE = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enum_run_i,
    input logic [11:0] trim_limit_i,
    input logic tx_req_o,
    input logic [3:0] tx_type_o,
    input logic [7:0] tx_id_o,
    input logic [23:0] tx_payload_o,
    input logic tx_done_i,
    input logic [15:0] share_err_o,
    input logic [PHASES_PER_DIE*12-1:0] share_trim_o,
    input logic share_heartbeat_o
);
  localparam TRIM_W = 12;

  // LINK REQUEST
  tx_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_req_o && !tx_done_i) |=> (tx_req_o && $stable(
      tx_type_o
  ) && $stable(
      tx_id_o
  ) && $stable(
      tx_payload_o
  )))
  else $error("SHARE request dropped or changed before done");

  heartbeat_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) share_heartbeat_o |-> $past(
      tx_req_o && tx_done_i
  ))
  else $error("heartbeat without a sent frame");

  // OUTPUT LIMITS
  err_zero_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !enum_run_i |=> (share_err_o == '0))
  else $error("share error while not running");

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
    .PHASES_PER_DIE(PHASES_PER_DIE)
) u_share_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .enum_run_i       (enum_run_i),
    .trim_limit_i     (trim_limit_i),
    .tx_req_o         (tx_req_o),
    .tx_type_o        (tx_type_o),
    .tx_id_o          (tx_id_o),
    .tx_payload_o     (tx_payload_o),
    .tx_done_i        (tx_done_i),
    .share_err_o      (share_err_o),
    .share_trim_o     (share_trim_o),
    .share_heartbeat_o(share_heartbeat_o)
);
