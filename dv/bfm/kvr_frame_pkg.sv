`timescale 1ns / 1ps

package kvr_frame_pkg;

  typedef struct {
    logic [3:0]  ftype;
    logic [7:0]  id;
    logic [23:0] payload;
    logic [7:0]  crc;
    bit          crc_ok;
    bit          flagged;
    longint      start_cycle;
    longint      end_cycle;
  } frame_t;

  localparam int FRAME_BITS = 45;  // start, type, id, payload, CRC
  localparam int TOTAL_BITS = 48;  // with error window and end bit

  function automatic logic [7:0] crc8(input logic [35:0] bits);
    logic [7:0] crc;
    crc = 8'hff;
    for (int i = 35; i >= 0; i--) begin
      if (crc[7] ^ bits[i]) crc = {crc[6:0], 1'b0} ^ 8'h07;
      else crc = {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic string type_name(input logic [3:0] ftype);
    case (ftype)
      4'd0: return "FAULT";
      4'd1: return "CONFIG";
      4'd2: return "ACK";
      4'd3: return "START";
      4'd4: return "SKIP";
      4'd5: return "CHARGE";
      4'd6: return "LEADER_CLAIM";
      4'd7: return "ANNOUNCE";
      4'd8: return "ENUM";
      4'd9: return "GRANT";
      4'd10: return "JOIN";
      4'd11: return "CLAIM";
      4'd12: return "SHARE";
      4'd13: return "TABLE";
      4'd14: return "REPORT";
      default: return "UNKNOWN";
    endcase
  endfunction

endpackage
