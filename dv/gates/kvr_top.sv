`timescale 1ns / 1ps

// Gate-level stand-in for kvr_top that takes the testbenches' parameters and holds the netlist.
module kvr_top #(
    parameter int PHASES_PER_DIE = 4,
    parameter int MAX_DIES       = 8,
    parameter int DITHER_BITS    = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [                 11:0] paddr,
    input  wire                         psel,
    input  wire                         penable,
    input  wire                         pwrite,
    input  wire [                 31:0] pwdata,
    output wire [                 31:0] prdata,
    output wire                         pready,
    output wire                         pslverr,
    output wire [ 2*PHASES_PER_DIE-1:0] pwm_o,
    input  wire [PHASES_PER_DIE*10-1:0] isense_i,
    input  wire [   PHASES_PER_DIE-1:0] isense_valid_i,
    input  wire [                  8:0] verr_i,
    input  wire                         verr_valid_i,
    input  wire                         data_i,
    output wire                         data_pull_o,
    input  wire                         sync_i,
    output wire                         sync_pull_o,
    input  wire                         alert_i,
    output wire                         alert_pull_o,
    input  wire                         rin_i,
    output wire                         rout_o
);

  `include "kvr_regmap.vh"

  // CHECKER VIEW
  // The bound PWM checker reads these settings from the die by name. The
  // netlist has no such nets, so they are taken from completed APB writes,
  // and the all-on flag, which only feeds a cover point, is held low.
  reg  [31:0] regs_prot;
  reg  [31:0] regs_min_time;
  wire        vloop_force_on = 1'b0;
  wire        apb_write = psel && penable && pready && pwrite && !pslverr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_prot     <= KVR_PROT_RESET;
      regs_min_time <= KVR_MIN_TIME_RESET;
    end else if (apb_write) begin
      if (paddr == KVR_REG_PROT) regs_prot <= pwdata;
      if (paddr == KVR_REG_MIN_TIME) regs_min_time <= pwdata;
    end
  end

  // The netlist is synthesized at the default build only.
  initial begin
    if (PHASES_PER_DIE != 4 || MAX_DIES != 8 || DITHER_BITS != 4)
      $fatal(
          1,
          "gate-level kvr_top holds the 4, 8, 4 build, not %0d, %0d, %0d",
          PHASES_PER_DIE,
          MAX_DIES,
          DITHER_BITS
      );
  end

  kvr_top_netlist u_netlist (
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
      .pwm_o(pwm_o),
      .isense_i(isense_i),
      .isense_valid_i(isense_valid_i),
      .verr_i(verr_i),
      .verr_valid_i(verr_valid_i),
      .data_i(data_i),
      .data_pull_o(data_pull_o),
      .sync_i(sync_i),
      .sync_pull_o(sync_pull_o),
      .alert_i(alert_i),
      .alert_pull_o(alert_pull_o),
      .rin_i(rin_i),
      .rout_o(rout_o)
  );

endmodule
