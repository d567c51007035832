`timescale 1ns / 1ps

module kvr_frame_encoder (
    input  wire  clk,
    output logic pull
);
  import kvr_frame_pkg::*;

  initial pull = 1'b0;

  // Drives one half bit. A 1 on the wire releases the line.
  task automatic drive_level(input logic level, input int cycles);
    pull <= !level;
    repeat (cycles) @(posedge clk);
  endtask

  // FRAME
  // bad_bit places a code violation at that frame bit (no mid-bit
  // transition), and crc_flip inverts the CRC.
  task automatic send(input logic [3:0] ftype, input logic [7:0] id, input logic [23:0] payload,
                      input int bit_cycles = 24, input int bad_bit = -1, input bit crc_flip = 0);
    logic [44:0] bits;
    logic [ 7:0] crc;
    int first, second;
    first = bit_cycles / 2;
    second = bit_cycles - first;
    crc = crc8({ftype, id, payload}) ^ (crc_flip ? 8'hff : 8'h00);
    bits = {1'b0, ftype, id, payload, crc};
    @(posedge clk);
    for (int b = 44; b >= 0; b--) begin
      drive_level(bits[b], first);
      drive_level((44 - b == bad_bit) ? bits[b] : !bits[b], second);
    end
    drive_level(1'b1, 3 * bit_cycles);
  endtask

  task automatic flag(input int cycles);
    drive_level(1'b0, cycles);
    pull <= 1'b0;
  endtask

endmodule
