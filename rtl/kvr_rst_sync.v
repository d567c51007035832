// Reset synchronizer, asserted at once and released on the clock.
module kvr_rst_sync (
    clk,
    rst_n_i,
    rst_n_o
);
  input wire clk;
  input wire rst_n_i;
  output wire rst_n_o;

  reg rst_meta_s1;
  reg rst_q_s2;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_s1 <= 1'b0;
      rst_q_s2 <= 1'b0;
    end else begin
      rst_meta_s1 <= 1'b1;
      rst_q_s2 <= rst_meta_s1;
    end
  end

  assign rst_n_o = rst_q_s2;

endmodule
