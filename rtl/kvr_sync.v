// Two-flop synchronizer for an asynchronous line.
module kvr_sync #(
    parameter RESET_VALUE = 1'b1
) (
    clk,
    rst_n,
    sync_d_i,
    sync_q_o
);
  input wire clk;
  input wire rst_n;
  input wire sync_d_i;
  output wire sync_q_o;

  reg sync_meta_s1;
  reg sync_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_s1 <= RESET_VALUE;
      sync_q_s2 <= RESET_VALUE;
    end else begin
      sync_meta_s1 <= sync_d_i;
      sync_q_s2 <= sync_meta_s1;
    end
  end

  assign sync_q_o = sync_q_s2;

endmodule
