// One serial step of the frame CRC-8.
module kvr_link_crc (
    crc_i,
    bit_i,
    crc_o
);
  `include "kvr_frames.vh"

  input wire [KVR_CRC_W-1:0] crc_i;
  input wire bit_i;
  output wire [KVR_CRC_W-1:0] crc_o;

  wire crc_feedback = crc_i[KVR_CRC_W-1] ^ bit_i;

  assign crc_o = {crc_i[KVR_CRC_W-2:0], 1'b0} ^ (crc_feedback ? KVR_CRC_POLY : {KVR_CRC_W{1'b0}});

endmodule
