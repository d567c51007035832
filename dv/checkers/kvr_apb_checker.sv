// APB3 protocol checker, bound to kvr_regs.
module kvr_apb_checker #(
    parameter ADDR_W = 12,
    parameter DATA_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [DATA_W-1:0] pwdata,
    input logic [DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr
);

  wire  [ADDR_W+DATA_W:0] request = {paddr, pwrite, pwdata};
  logic [ADDR_W+DATA_W:0] request_q;

  always_ff @(posedge clk) request_q <= request;

  // REQUEST SEQUENCING
  property p_enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  assert property (p_enable_needs_select)
  else $error("APB: penable without psel");

  property p_setup_then_access;
    @(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable);
  endproperty
  assert property (p_setup_then_access)
  else $error("APB: setup phase not followed by access phase");

  property p_access_held;
    @(posedge clk) disable iff (!rst_n)
    (psel && penable && !pready) |=> (psel && penable && (request == request_q));
  endproperty
  assert property (p_access_held)
  else $error("APB: request changed while waiting");

  property p_setup_stable;
    @(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (request == request_q);
  endproperty
  assert property (p_setup_stable)
  else $error("APB: request changed between setup and access");

  property p_end_of_transfer;
    @(posedge clk) disable iff (!rst_n) (psel && penable && pready) |=> !penable;
  endproperty
  assert property (p_end_of_transfer)
  else $error("APB: penable held after the transfer completed");

  // RESPONSE
  property p_ready_in_access;
    @(posedge clk) pready |-> (psel && penable);
  endproperty
  assert property (p_ready_in_access)
  else $error("APB: pready outside the access phase");

  property p_error_with_ready;
    @(posedge clk) pslverr |-> pready;
  endproperty
  assert property (p_error_with_ready)
  else $error("APB: pslverr without pready");

  property p_no_ready_in_reset;
    @(posedge clk) !rst_n |-> !pready;
  endproperty
  assert property (p_no_ready_in_reset)
  else $error("APB: transfer completed in reset");

  property p_read_data_zero;
    @(posedge clk) !(pready && !pwrite) |-> (prdata == '0);
  endproperty
  assert property (p_read_data_zero)
  else $error("APB: read data outside a read access");

  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  property p_no_wait_out_of_reset;
    @(posedge clk) disable iff (!rst_n) (psel && penable && out_of_reset) |-> pready;
  endproperty
  assert property (p_no_wait_out_of_reset)
  else $error("APB: wait state with the register file out of reset");

  // COVERAGE
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready ##1 psel && !penable);

endmodule
