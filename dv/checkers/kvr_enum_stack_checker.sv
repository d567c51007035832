module kvr_enum_stack_checker #(
    parameter DIES = 3,
    parameter FINISH_CYCLES = 196608,
    parameter ELECT_CYCLES = 262144
) (
    input logic clk,
    input logic [DIES-1:0] rst_n,
    input logic startup,  // low once a test injects a run-time fault
    input logic [DIES-1:0][2:0] state,
    input logic [DIES-1:0][2:0] index,
    input logic [DIES-1:0] leader,
    input logic [DIES-1:0][3:0] dies,
    input logic [DIES-1:0][5:0] phases,
    input logic [DIES-1:0] run
);
  localparam [2:0] ST_RUN = 3'd5;
  localparam [2:0] ST_JOIN = 3'd6;

  wire all_reset = &rst_n;
  wire [DIES-1:0] running = run & rst_n;
  wire [DIES-1:0] leading = running & leader;

  // CYCLES SINCE THE LAST RESET RELEASE
  int unsigned cycle_count;
  always_ff @(posedge clk) begin
    if (!all_reset) cycle_count <= 0;
    else if (cycle_count < FINISH_CYCLES) cycle_count <= cycle_count + 1;
  end

  // CYCLES WITHOUT A LEADER
  // Counting starts when the last running leader leaves RUN or is reset
  // while another die runs, and stops at the next leader.
  logic electing;
  int unsigned elect_count;
  logic [DIES-1:0] leading_q;
  always_ff @(posedge clk) begin
    leading_q <= leading;
    if (|leading || !(|running)) begin
      if (electing && |leading)
        $display("kvr_enum_stack_checker: leader after %0d cycles", elect_count);
      electing <= 1'b0;
      elect_count <= 0;
    end else if (|leading_q) begin
      electing <= 1'b1;
      elect_count <= 0;
    end else if (electing && elect_count <= ELECT_CYCLES) begin
      elect_count <= elect_count + 1;
    end
  end

  // STACK SUMMARY
  logic index_unique;
  logic one_leader;
  logic agree;
  logic below_dies;
  logic finished;
  logic all_run;
  int   leaders;
  always_comb begin
    index_unique = 1'b1;
    agree = 1'b1;
    below_dies = 1'b1;
    finished = 1'b1;
    leaders = 0;
    for (int a = 0; a < DIES; a++) begin
      if (leading[a]) leaders++;
      if (running[a] && {1'b0, index[a]} >= dies[a]) below_dies = 1'b0;
      if (state[a] != ST_RUN && state[a] != ST_JOIN) finished = 1'b0;
      for (int b = 0; b < a; b++) begin
        if (running[a] && running[b] && index[a] == index[b]) index_unique = 1'b0;
        if (running[a] && running[b] && (dies[a] != dies[b] || phases[a] != phases[b]))
          agree = 1'b0;
      end
    end
    one_leader = leaders <= 1;
    all_run = &run;
  end

  // PROPERTIES
  // A die that missed a CLAIM can stand as a second starter at index 0 until
  // the two starters hear each other, so uniqueness is checked in RUN.
  a_index_unique :
  assert property (@(posedge clk) index_unique)
  else $error("kvr_enum_stack_checker: two dies in RUN hold the same index");

  // Re-election and commits change the leader, N and the member map in RUN,
  // so these two hold for start-up only.
  a_one_leader :
  assert property (@(posedge clk) disable iff (!startup) one_leader)
  else $error("kvr_enum_stack_checker: more than one leader in RUN");

  a_agree :
  assert property (@(posedge clk) disable iff (!startup) agree)
  else $error("kvr_enum_stack_checker: dies in RUN disagree on D or N");

  a_below_dies :
  assert property (@(posedge clk) below_dies)
  else $error("kvr_enum_stack_checker: index at or above D in RUN");

  // N is left out, because the sequencer can report phases absent at charging.
  a_stack_complete :
  assert property (@(posedge clk) disable iff (!startup) &running |-> dies[0] == DIES)
  else $error("kvr_enum_stack_checker: every die in RUN with D below the die count");

  a_finished :
  assert property (@(posedge clk) disable iff (!all_reset) cycle_count >= FINISH_CYCLES |-> finished)
  else
    $error(
        "kvr_enum_stack_checker: enumeration not finished %0d cycles after reset", FINISH_CYCLES
    );

  a_elected :
  assert property (@(posedge clk) electing |-> elect_count <= ELECT_CYCLES)
  else
    $error("kvr_enum_stack_checker: no leader %0d cycles after the leader was lost", ELECT_CYCLES);

  c_all_run :
  cover property (@(posedge clk) disable iff (!all_reset) all_run);

  c_elected :
  cover property (@(posedge clk) electing ##1 !electing && |leading);

endmodule
