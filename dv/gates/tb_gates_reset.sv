`timescale 1ns / 1ps

// Die from an unknown start through reset and the first listen window, with every control output checked for x.
module tb_gates_reset;
  `include "kvr_regmap.vh"

  localparam int P = 4;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 60000;  // past the listen window into contention

  // CLOCK
  logic clk = 1'b0;
  always #1.1765 clk = ~clk;

  // DIE PORTS
  logic           rst_n;
  logic [   11:0] paddr = '0;
  logic           psel = 1'b0;
  logic           penable = 1'b0;
  logic           pwrite = 1'b0;
  logic [   31:0] pwdata = '0;
  wire  [   31:0] prdata;
  wire            pready;
  wire            pslverr;
  wire  [2*P-1:0] pwm;
  wire            data_pull;
  wire            sync_pull;
  wire            alert_pull;
  wire            ring;

  kvr_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pwm_o(pwm),
      .isense_i({P{10'd0}}),
      .isense_valid_i({P{1'b0}}),
      .verr_i(9'sd0),
      .verr_valid_i(1'b0),
      .data_i(!data_pull),
      .data_pull_o(data_pull),
      .sync_i(!sync_pull),
      .sync_pull_o(sync_pull),
      .alert_i(!alert_pull),
      .alert_pull_o(alert_pull),
      .rin_i(ring),
      .rout_o(ring)
  );

  // OUTPUT CHECK
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  logic checking = 1'b0;
  wire [2*P+35:0] outputs = {pwm, data_pull, sync_pull, alert_pull, ring, prdata, pready, pslverr};

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking) begin
      checked <= checked + 1;
      if ($isunknown(outputs)) begin
        errors <= errors + 1;
        if (errors < 10)
          $error(
              "cycle %0d: unknown output pwm %b data %b sync %b alert %b rout %b prdata %h pready %b pslverr %b",
              cycle,
              pwm,
              data_pull,
              sync_pull,
              alert_pull,
              ring,
              prdata,
              pready,
              pslverr
          );
      end
    end
  end

  // APB READ
  task automatic apb_read(input logic [11:0] address);
    @(posedge clk);
    paddr <= address;
    psel  <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // SEQUENCE
  // The reset is asserted at time zero, so no register has seen a clock
  // edge before it, and the check starts at the first edge in reset.
  initial begin
    rst_n = 1'b0;
    @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    repeat (16) @(posedge clk);
    apb_read(KVR_REG_ID);
    apb_read(KVR_REG_STATUS);
    repeat (RUN_CYCLES) @(posedge clk);
    $display("RESULT %0d cycles checked, %0d with an unknown output", checked, errors);
    if (errors == 0 && checked > RUN_CYCLES) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
