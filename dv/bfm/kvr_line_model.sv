`timescale 1ns / 1ps

module kvr_line_model #(
    parameter int  PULLERS  = 1,
    parameter real DELAY_NS = 10.0
) (
    input  wire [PULLERS-1:0] pull,
    output wire               line
);

  logic glitch_low = 1'b0;
  logic line_low;
  int   glitches = 0;

  // A puller at X is treated as releasing the line, so the line itself stays
  // known. The checkers flag unknown pull outputs after reset.
  wire  pulled = (|pull === 1'b1) || glitch_low;

  // TRANSPORT DELAY
  // Each change is carried by a process of its own, because Verilator holds
  // the loop for the whole delay of an intra-assignment delay and would drop
  // a pulse shorter than the line delay.
  initial begin
    line_low = 1'b0;
    forever begin
      @(pulled);
      fork
        automatic logic level = pulled;
        begin
          #(DELAY_NS);
          line_low <= level;
        end
      join_none
    end
  end

  assign line = !line_low;

  // GLITCH INJECTION
  // The glitch is added after the line delay, as if coupled onto the trace
  // next to the receivers.
  task automatic glitch(input real width_ns);
    glitches++;
    #(DELAY_NS);
    glitch_low = 1'b1;
    #(width_ns);
    glitch_low = 1'b0;
  endtask

endmodule
