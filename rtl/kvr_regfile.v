// Flop table with one write and one read port.
module kvr_regfile #(
    parameter WIDTH = 18,
    parameter DEPTH = 32,
    parameter ADDR_W = 5
) (
    clk,
    rst_n,
    rf_wr_en_i,
    rf_wr_addr_i,
    rf_wr_data_i,
    rf_rd_addr_i,
    rf_rd_data_o
);
  input wire clk;
  input wire rst_n;
  input wire rf_wr_en_i;
  input wire [ADDR_W-1:0] rf_wr_addr_i;
  input wire [WIDTH-1:0] rf_wr_data_i;
  input wire [ADDR_W-1:0] rf_rd_addr_i;
  output wire [WIDTH-1:0] rf_rd_data_o;

  reg [WIDTH-1:0] rf_mem_q[0:DEPTH-1];

  integer rf_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rf_entry = 0; rf_entry < DEPTH; rf_entry = rf_entry + 1) begin
        rf_mem_q[rf_entry] <= {WIDTH{1'b0}};
      end
    end else if (rf_wr_en_i) begin
      rf_mem_q[rf_wr_addr_i] <= rf_wr_data_i;
    end
  end

  assign rf_rd_data_o = rf_mem_q[rf_rd_addr_i];

endmodule
