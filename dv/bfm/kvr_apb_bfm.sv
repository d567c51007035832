`timescale 1ns / 1ps

module kvr_apb_bfm #(
    parameter int TIMEOUT_CYCLES = 256
) (
    input  wire         clk,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    input  wire  [31:0] prdata,
    input  wire         pready,
    input  wire         pslverr
);

  int   errors = 0;
  int   transfers = 0;
  int   last_wait_cycles;
  logic busy = 1'b0;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
  end

  // TRANSFER
  // Starts in the cycle after the call, on the next rising edge. With
  // start_now set the setup phase is driven at once, so a transfer can be
  // placed in a chosen cycle.
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic slverr, input bit start_now = 0);
    int waited;
    wait (!busy);
    busy = 1'b1;
    if (!start_now) @(posedge clk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= wdata;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < TIMEOUT_CYCLES);
    last_wait_cycles = waited;
    if (pready !== 1'b1) begin
      errors++;
      $error("apb: no PREADY within %0d cycles at 0x%03h", TIMEOUT_CYCLES, addr);
    end
    rdata  = prdata;
    slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  // REQUEST IN RESET
  // Holds an access phase for a number of cycles and tells whether PREADY
  // was seen, for checks while the die is in reset.
  task automatic hold_request(input logic [11:0] addr, input int cycles, output bit completed);
    wait (!busy);
    busy = 1'b1;
    completed = 1'b0;
    @(posedge clk);
    paddr <= addr;
    pwrite <= 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (pready === 1'b1) completed = 1'b1;
    end
    psel <= 1'b0;
    penable <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, 32'h0, data, slverr);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    write(addr, data, slverr);
    if (slverr !== 1'b0) begin
      errors++;
      $error("apb: PSLVERR on write of 0x%08h to 0x%03h", data, addr);
    end
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    logic slverr;
    read(addr, data, slverr);
    if (slverr !== 1'b0 || (data & mask) !== (expected & mask)) begin
      errors++;
      $error("apb: read 0x%03h gave 0x%08h pslverr %b, expected 0x%08h mask 0x%08h", addr, data,
             slverr, expected, mask);
    end
  endtask

endmodule
