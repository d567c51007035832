// Bound checker of the lock unit.
module kvr_lock_checker #(
    parameter PHASES_PER_DIE = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [17:0] period_i,
    input logic [7:0] sync_width_i,
    input logic enum_leader_i,
    input logic enum_sync_en_i,
    input logic dpwm_frame_start_i,
    input logic sync_pull_o,
    input logic [PHASES_PER_DIE*18-1:0] lock_offset_o
);
  localparam TIME_W = 18;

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
      if (dpwm_frame_start_i) pull_width_q <= sync_width_i;
      if (sync_pull_o) begin
        pull_run_q <= pull_last_q ? pull_run_q + 9'd1 : 9'd1;
      end
    end
  end

  wire drive = enum_leader_i && enum_sync_en_i;

  sync_pull_width :
  assert property (@(posedge clk) disable iff (!rst_n) ($fell(
      sync_pull_o
  ) && drive && $past(
      drive
  )) |-> (pull_run_q == {1'b0, pull_width_q}))
  else $error("SYNC pulled for %0d cycles, width %0d", pull_run_q, pull_width_q);

  sync_released_by_follower :
  assert property (@(posedge clk) disable iff (!rst_n) !drive |=> !sync_pull_o)
  else $error("SYNC pulled while not the leader");

  sync_starts_at_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sync_pull_o
  ) |-> $past(
      dpwm_frame_start_i
  ))
  else $error("SYNC pull began away from a frame start");

  // OFFSETS BELOW THE PERIOD
  // The offsets belong to period_i once two frame starts have passed since
  // its last change, because a set is ready well inside one frame.
  logic [1:0] settled_q;
  logic [TIME_W-1:0] period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
      period_q  <= '0;
    end else begin
      period_q <= period_i;
      if (period_i != period_q) begin
        settled_q <= '0;
      end else if (dpwm_frame_start_i && settled_q != 2'd2) begin
        settled_q <= settled_q + 2'd1;
      end
    end
  end

  for (genvar phase = 0; phase < PHASES_PER_DIE; phase++) begin : g_phase
    offset_below_period :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settled_q == 2'd2 && period_i == period_q) |-> (lock_offset_o[phase*TIME_W+:TIME_W] < period_i))
    else
      $error(
          "phase %0d offset %h not below period %h",
          phase,
          lock_offset_o[phase*TIME_W+:TIME_W],
          period_i
      );
  end

endmodule

bind kvr_lock kvr_lock_checker #(
    .PHASES_PER_DIE(PHASES_PER_DIE)
) u_lock_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .period_i          (period_i),
    .sync_width_i      (sync_width_i),
    .enum_leader_i     (enum_leader_i),
    .enum_sync_en_i    (enum_sync_en_i),
    .dpwm_frame_start_i(dpwm_frame_start_i),
    .sync_pull_o       (sync_pull_o),
    .lock_offset_o     (lock_offset_o)
);
