module kvr_enum_props #(
    parameter DIES = 3,
    parameter FINISH_CYCLES = 196608
) (
    input logic clk,
    input logic rst_n,
    input logic startup,  // low once a test injects a run-time fault
    input logic [DIES-1:0][2:0] state,
    input logic [DIES-1:0][2:0] index,
    input logic [DIES-1:0] index_valid,
    input logic [DIES-1:0] leader,
    input logic [DIES-1:0][3:0] dies,
    input logic [DIES-1:0][5:0] phases,
    input logic [DIES-1:0] run
);
  localparam [2:0] ST_RUN = 3'd5;
  localparam [2:0] ST_JOIN = 3'd6;

  // CYCLES SINCE RESET RELEASE
  int unsigned cycle_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_count <= 0;
    else if (cycle_count < FINISH_CYCLES) cycle_count <= cycle_count + 1;
  end

  // STACK SUMMARY
  logic index_unique;
  logic one_leader;
  logic agree;
  logic below_dies;
  logic finished;
  logic all_run;
  int leaders;
  always_comb begin
    index_unique = 1'b1;
    agree = 1'b1;
    below_dies = 1'b1;
    finished = 1'b1;
    leaders = 0;
    for (int a = 0; a < DIES; a++) begin
      if (run[a] && leader[a]) leaders++;
      if (run[a] && {1'b0, index[a]} >= dies[a]) below_dies = 1'b0;
      if (state[a] != ST_RUN && state[a] != ST_JOIN) finished = 1'b0;
      for (int b = 0; b < a; b++) begin
        if (index_valid[a] && index_valid[b] && index[a] == index[b]) index_unique = 1'b0;
        if (run[a] && run[b] && (dies[a] != dies[b] || phases[a] != phases[b])) agree = 1'b0;
      end
    end
    one_leader = leaders <= 1;
    all_run = &run;
  end

  // PROPERTIES
  a_index_unique :
  assert property (@(posedge clk) disable iff (!rst_n) index_unique)
  else $error("kvr_enum_props: two dies hold the same index");

  // Re-election and commits change the leader, N and the member map in RUN,
  // so these two hold for start-up only.
  a_one_leader :
  assert property (@(posedge clk) disable iff (!rst_n || !startup) one_leader)
  else $error("kvr_enum_props: more than one leader in RUN");

  a_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !startup) agree)
  else $error("kvr_enum_props: dies in RUN disagree on D or N");

  a_below_dies :
  assert property (@(posedge clk) disable iff (!rst_n) below_dies)
  else $error("kvr_enum_props: index at or above D in RUN");

  a_finished :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_count >= FINISH_CYCLES |-> finished)
  else $error("kvr_enum_props: enumeration not finished %0d cycles after reset", FINISH_CYCLES);

  c_all_run :
  cover property (@(posedge clk) disable iff (!rst_n) all_run);

endmodule
