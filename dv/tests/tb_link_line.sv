`timescale 1ns / 1fs

// Wired-AND DATA line with a delay between dies and glitch injection.
module tb_link_line #(
    parameter int  DIES     = 2,
    parameter real DELAY_NS = 10.0,
    parameter real SELF_NS  = 0.2
) (
    input  wire  [DIES-1:0] pull,
    output logic [DIES-1:0] line
);
  wire [DIES-1:0] far;  // pulls after the line delay
  wire [DIES-1:0] near;  // own pull at the die's pin
  logic [DIES-1:0] local_glitch;
  logic global_glitch;

  initial begin
    local_glitch  = '0;
    global_glitch = 1'b0;
  end

  // Inertial delays, because no pull is shorter than the line delay. Each
  // copy starts unknown until the first pull and is read with ===.
  for (genvar i = 0; i < DIES; i++) begin : g_pull
    wire known = (pull[i] === 1'b1);
    wire far_copy;
    wire near_copy;
    assign #(DELAY_NS) far_copy = known;
    assign #(SELF_NS) near_copy = known;
    assign far[i] = (far_copy === 1'b1);
    assign near[i] = (near_copy === 1'b1);
  end

  always_comb begin
    for (int j = 0; j < DIES; j++) begin
      line[j] = !((near[j] === 1'b1) || (local_glitch[j] === 1'b1) || (global_glitch === 1'b1));
      for (int i = 0; i < DIES; i++) begin
        if ((i != j) && (far[i] === 1'b1)) line[j] = 1'b0;
      end
    end
  end

  // GLITCHES
  task automatic glitch_all(input real width_ns);
    global_glitch = 1'b1;
    #(width_ns);
    global_glitch = 1'b0;
  endtask

  task automatic glitch_one(input int die, input real width_ns);
    local_glitch[die] = 1'b1;
    #(width_ns);
    local_glitch[die] = 1'b0;
  endtask

endmodule
