// Sequential shift-subtract divider, one quotient bit a cycle.
module kvr_div #(
    parameter DIVIDEND_W = 18,
    parameter DIVISOR_W  = 6
) (
    clk,
    rst_n,
    div_start_i,
    div_dividend_i,
    div_divisor_i,
    div_busy_o,
    div_done_o,
    div_quotient_o
);
  localparam COUNT_W = 6;

  input wire clk;
  input wire rst_n;
  input wire div_start_i;
  input wire [DIVIDEND_W-1:0] div_dividend_i;
  input wire [DIVISOR_W-1:0] div_divisor_i;
  output wire div_busy_o;
  output wire div_done_o;  // one-cycle pulse
  output wire [DIVIDEND_W-1:0] div_quotient_o;

  reg div_busy_q;
  reg div_done_q;
  reg [COUNT_W-1:0] div_count_q;
  reg [DIVIDEND_W-1:0] div_quotient_q;
  reg [DIVISOR_W-1:0] div_divisor_q;
  reg [DIVISOR_W-1:0] div_rem_q;

  wire [DIVISOR_W:0] div_rem_shift = {div_rem_q, div_quotient_q[DIVIDEND_W-1]};
  wire [DIVISOR_W+1:0] div_diff = {1'b0, div_rem_shift} - {2'b00, div_divisor_q};
  wire div_fits = ~div_diff[DIVISOR_W+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q <= 1'b0;
      div_done_q <= 1'b0;
      div_count_q <= {COUNT_W{1'b0}};
      div_quotient_q <= {DIVIDEND_W{1'b0}};
      div_divisor_q <= {DIVISOR_W{1'b0}};
      div_rem_q <= {DIVISOR_W{1'b0}};
    end else begin
      div_done_q <= 1'b0;
      if (div_start_i) begin
        div_busy_q <= 1'b1;
        div_count_q <= DIVIDEND_W[COUNT_W-1:0];
        div_quotient_q <= div_dividend_i;
        div_divisor_q <= div_divisor_i;
        div_rem_q <= {DIVISOR_W{1'b0}};
      end else if (div_busy_q) begin
        // quotient shifts in where the dividend shifts out
        div_quotient_q <= {div_quotient_q[DIVIDEND_W-2:0], div_fits};
        div_rem_q <= div_fits ? div_diff[DIVISOR_W-1:0] : div_rem_shift[DIVISOR_W-1:0];
        div_count_q <= div_count_q - 1'b1;
        if (div_count_q == 1) begin
          div_busy_q <= 1'b0;
          div_done_q <= 1'b1;
        end
      end
    end
  end

  assign div_busy_o = div_busy_q;
  assign div_done_o = div_done_q;
  assign div_quotient_o = div_quotient_q;

endmodule
