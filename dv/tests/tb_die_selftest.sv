`timescale 1ns / 1ps

module tb_die_selftest;
  import kvr_frame_pkg::*;

  localparam int BIT_CYCLES = 24;

  logic clk;
  logic rst_n;
  wire  line;
  wire  encoder_pull;
  wire  ring_pull;
  int   errors = 0;
  int   seed = 1;

  initial begin
    clk = 1'b0;
    forever begin
      #1.176 clk = 1'b1;
      #1.177 clk = 1'b0;
    end
  end

  kvr_line_model #(
      .PULLERS (1),
      .DELAY_NS(10.0)
  ) u_line (
      .pull(encoder_pull),
      .line(line)
  );

  kvr_frame_encoder u_encoder (
      .clk (clk),
      .pull(encoder_pull)
  );

  kvr_frame_encoder u_ring_encoder (
      .clk (clk),
      .pull(ring_pull)
  );

  kvr_frame_decoder #(
      .RING(1'b0),
      .NAME("data")
  ) u_decoder (
      .clk(clk),
      .enable(rst_n),
      .line(line),
      .bit_cycles(8'(BIT_CYCLES))
  );

  kvr_frame_checker u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .data_i(line),
      .data_pull_o(encoder_pull),
      .rout_o(!ring_pull),
      .paddr(12'h0),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .pwdata(32'h0),
      .pready(1'b0),
      .pslverr(1'b0)
  );

  task automatic fail(input string message);
    errors++;
    $display("CHECK FAIL %s", message);
  endtask

  // SEND AND COMPARE
  task automatic loop_frame(input logic [3:0] ftype, input logic [7:0] id,
                            input logic [23:0] payload);
    fork
      u_encoder.send(ftype, id, payload, BIT_CYCLES);
      begin
        @(u_decoder.frame_done);
        if (u_decoder.last.ftype !== ftype || u_decoder.last.id !== id ||
            u_decoder.last.payload !== payload || !u_decoder.last.crc_ok || u_decoder.last.flagged)
          fail($sformatf(
               "frame %h %h %h decoded as %h %h %h crc_ok %0d",
               ftype,
               id,
               payload,
               u_decoder.last.ftype,
               u_decoder.last.id,
               u_decoder.last.payload,
               u_decoder.last.crc_ok
               ));
      end
    join
  endtask

  initial begin
    #(2ms);
    $display("TEST FAILED: watchdog");
    $finish;
  end

  initial begin
    int count_before;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4 * BIT_CYCLES) @(posedge clk);

    // CRC REFERENCE
    // Vectors from a polynomial long division done outside the testbench.
    if (crc8(
            36'h0
        ) !== 8'h33 || crc8(
            36'hb1234_5678
        ) !== 8'h90 || crc8(
            36'h3_ffff_ffff
        ) !== 8'h4b || crc8(
            36'h5_1400_000f
        ) !== 8'hcc)
      fail("CRC-8 routine does not match the reference vectors");

    // RANDOM FRAMES
    for (int n = 0; n < 40; n++) loop_frame(4'($urandom), 8'($urandom), 24'($urandom));
    if (u_checker.errors != 0) fail("frame checker reported clean frames");
    if (u_decoder.frames != 40) fail($sformatf("%0d frames decoded of 40", u_decoder.frames));

    // SHORT GLITCH IS IGNORED
    u_checker.line_errors_expected = 1'b1;
    count_before = u_decoder.frames;
    u_line.glitch(6.0);
    repeat (4 * BIT_CYCLES) @(posedge clk);
    if (u_decoder.frames != count_before) fail("a 6 ns glitch was decoded as a frame");

    // CODE VIOLATION
    count_before = u_decoder.code_violations;
    fork
      u_encoder.send(4'd12, 8'h21, 24'h123456, BIT_CYCLES, 20);
    join
    if (u_decoder.code_violations != count_before + 1) fail("code violation not seen");

    // CRC ERROR
    count_before = u_decoder.crc_errors;
    fork
      u_encoder.send(4'd7, 8'h00, 24'h0a5a5a, BIT_CYCLES, -1, 1'b1);
      @(u_decoder.frame_done);
    join
    if (u_decoder.crc_errors != count_before + 1) fail("CRC error not seen");

    // ERROR FLAG IN THE WINDOW
    count_before = u_decoder.flags;
    fork
      u_encoder.send(4'd3, 8'h00, 24'h140000, BIT_CYCLES);
      begin
        repeat (45 * BIT_CYCLES + 4) @(posedge clk);
        u_line.glitch(2.0 * BIT_CYCLES * 2.353 - 4.0);
      end
      @(u_decoder.frame_done);
    join
    if (u_decoder.flags != count_before + 1) fail("error flag in the window not counted");
    repeat (4 * BIT_CYCLES) @(posedge clk);

    // SHORT PULSE IN THE WINDOW IS NOT A FLAG
    count_before = u_decoder.flags;
    fork
      u_encoder.send(4'd3, 8'h00, 24'h140000, BIT_CYCLES);
      begin
        repeat (45 * BIT_CYCLES + 4) @(posedge clk);
        u_line.glitch(8.0);
      end
      @(u_decoder.frame_done);
    join
    if (u_decoder.flags != count_before) fail("a short pulse in the window counted as a flag");
    repeat (4 * BIT_CYCLES) @(posedge clk);
    u_checker.line_errors_expected = 1'b0;

    // RING
    fork
      u_ring_encoder.send(4'd0, 8'h5a, 24'h1043_21, BIT_CYCLES);
      begin
        @(u_checker.u_ring.frame_done);
        if (u_checker.u_ring.last.payload !== 24'h104321 || !u_checker.u_ring.last.crc_ok)
          fail("ring frame decoded wrongly");
      end
    join

    if (errors == 0 && u_checker.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, checker %0d", errors, u_checker.errors);
    $finish;
  end

endmodule
