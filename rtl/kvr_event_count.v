// Saturating event counter for status.
module kvr_event_count (
    clk,
    rst_n,
    count_event_i,
    count_value_o
);
  input wire clk;
  input wire rst_n;
  input wire count_event_i;
  output wire [7:0] count_value_o;

  reg [7:0] count_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_value_q <= 8'd0;
    end else if (count_event_i && (count_value_q != 8'hff)) begin
      count_value_q <= count_value_q + 8'd1;
    end
  end

  assign count_value_o = count_value_q;

endmodule
