`timescale 1ns / 1ps

module kvr_frame_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        data_i,
    input wire        data_pull_o,
    input wire        rout_o,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire        pready,
    input wire        pslverr
);
  `include "kvr_regmap.vh"

  int errors = 0;
  bit line_errors_expected = 1'b0;  // set by tests that disturb the line
  logic [7:0] bit_cycles;
  int pull_run;

  // BIT TIME
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bit_cycles <= KVR_BUS_RESET[7:0];
    else if (psel && penable && pready && pwrite && !pslverr && paddr == KVR_REG_BUS)
      bit_cycles <= pwdata[7:0];
  end

  // DECODERS
  kvr_frame_decoder #(
      .RING(1'b0),
      .NAME("data check")
  ) u_data (
      .clk(clk),
      .enable(rst_n),
      .line(data_i),
      .bit_cycles(bit_cycles)
  );

  kvr_frame_decoder #(
      .RING(1'b1),
      .NAME("ring check")
  ) u_ring (
      .clk(clk),
      .enable(rst_n),
      .line(rout_o),
      .bit_cycles(bit_cycles)
  );

  // ERROR REPORTS
  // Counts are compared each cycle so that every new fault is reported
  // where it happens.
  initial begin
    int data_seen, ring_seen, data_now, ring_now;
    data_seen = 0;
    ring_seen = 0;
    forever begin
      @(negedge clk);
      data_now = u_data.code_violations + u_data.crc_errors + u_data.timing_errors +
          u_data.window_errors;
      ring_now = u_ring.code_violations + u_ring.crc_errors + u_ring.timing_errors;
      if (data_now != data_seen && !line_errors_expected) begin
        errors += data_now - data_seen;
        $error("frame checker: DATA fault (violations %0d, CRC %0d, timing %0d, window %0d)",
               u_data.code_violations, u_data.crc_errors, u_data.timing_errors,
               u_data.window_errors);
      end
      if (ring_now != ring_seen) begin
        errors += ring_now - ring_seen;
        $error("frame checker: ring fault (violations %0d, CRC %0d, timing %0d)",
               u_ring.code_violations, u_ring.crc_errors, u_ring.timing_errors);
      end
      data_seen = data_now;
      ring_seen = ring_now;
    end
  end

  // PULL LENGTH
  // A driven low never lasts longer than an error flag of two bit times,
  // plus one half bit when the flag follows a driven first half.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pull_run <= 0;
    else pull_run <= data_pull_o ? pull_run + 1 : 0;
  end

  a_pull_length :
  assert property (@(posedge clk) disable iff (!rst_n) pull_run <= 2 * int'(bit_cycles) + int'(bit_cycles) / 2)
  else begin
    errors++;
    $error("frame checker: DATA pulled for %0d cycles", pull_run);
  end

endmodule
