// Manchester frame transmitter with bitwise arbitration.
module kvr_link_tx #(
    parameter ARBITRATION = 1
) (
    clk,
    rst_n,
    bit_cycles_i,
    half_cycles_i,
    line_i,
    tx_start_i,
    tx_frame_i,
    tx_busy_o,
    tx_lost_o,
    tx_sent_o,
    tx_pull_o
);
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;
  input wire [KVR_BIT_CYCLES_W-1:0] bit_cycles_i;
  input wire [KVR_BIT_CYCLES_W-1:0] half_cycles_i;
  input wire line_i;  // synchronized, high is recessive
  input wire tx_start_i;
  input wire [KVR_FRAME_DATA_W-1:0] tx_frame_i;  // {type, id, payload}, held at start
  output wire tx_busy_o;
  output wire tx_lost_o;  // arbitration lost, driving stopped
  output wire tx_sent_o;  // last CRC bit sent
  output wire tx_pull_o;

  reg tx_busy_q;
  reg [KVR_BIT_CYCLES_W-1:0] tx_count_q;
  reg [KVR_BIT_INDEX_W-1:0] tx_bit_q;
  reg tx_value_q;
  reg [KVR_FRAME_DATA_W-1:0] tx_shift_q;
  reg [KVR_CRC_W-1:0] tx_crc_q;
  reg tx_pull_q;
  reg tx_lost_q;
  reg tx_sent_q;

  wire [KVR_CRC_W-1:0] tx_crc_next;

  wire tx_bit_end = (tx_count_q == bit_cycles_i - 1'b1);
  wire tx_half_end = (tx_count_q == half_cycles_i - 1'b1);
  wire tx_bit_first = (tx_bit_q == {KVR_BIT_INDEX_W{1'b0}});
  wire tx_in_data = !tx_bit_first && (tx_bit_q <= KVR_BIT_ARB_LAST);
  wire tx_last_data = (tx_bit_q == KVR_BIT_ARB_LAST);
  wire tx_last_crc = (tx_bit_q == KVR_BIT_CRC_LAST);

  // A recessive first half read back as dominant loses the bit
  wire tx_lose_bit = (ARBITRATION != 0) && tx_busy_q && tx_half_end && tx_in_data && tx_value_q &&
      !line_i;

  // LATE START
  // Our own pull needs two cycles to come back through the synchronizer, so a
  // low line before then is another die's start bit that reached the pin
  // before ours began. We withdraw at once, because arbitration only holds for
  // starts less than a line delay apart.
  localparam [KVR_BIT_CYCLES_W-1:0] TX_ECHO_CYCLES = 2;
  wire tx_late = (ARBITRATION != 0) && tx_busy_q && tx_bit_first && (tx_count_q < TX_ECHO_CYCLES) &&
      !line_i;
  wire tx_lose = tx_lose_bit || tx_late;

  kvr_link_crc u_crc (
      .crc_i(tx_crc_q),
      .bit_i(tx_shift_q[KVR_FRAME_DATA_W-1]),
      .crc_o(tx_crc_next)
  );

  // NEXT BIT VALUE
  reg tx_value_next;
  always @(*) begin
    if (tx_bit_first) begin
      tx_value_next = tx_shift_q[KVR_FRAME_DATA_W-1];
    end else if (tx_last_data) begin
      tx_value_next = tx_crc_next[KVR_CRC_W-1];
    end else if (tx_in_data) begin
      tx_value_next = tx_shift_q[KVR_FRAME_DATA_W-2];
    end else begin
      tx_value_next = tx_crc_q[KVR_CRC_W-2];
    end
  end

  // BIT SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_busy_q  <= 1'b0;
      tx_count_q <= {KVR_BIT_CYCLES_W{1'b0}};
      tx_bit_q   <= {KVR_BIT_INDEX_W{1'b0}};
      tx_value_q <= 1'b0;
      tx_shift_q <= {KVR_FRAME_DATA_W{1'b0}};
      tx_crc_q   <= KVR_CRC_INIT;
      tx_pull_q  <= 1'b0;
      tx_lost_q  <= 1'b0;
      tx_sent_q  <= 1'b0;
    end else begin
      tx_lost_q <= tx_lose;
      tx_sent_q <= tx_busy_q && tx_bit_end && tx_last_crc;

      if (!tx_busy_q) begin
        if (tx_start_i) begin
          tx_busy_q  <= 1'b1;
          tx_count_q <= {KVR_BIT_CYCLES_W{1'b0}};
          tx_bit_q   <= {KVR_BIT_INDEX_W{1'b0}};
          tx_value_q <= 1'b0;
          tx_shift_q <= tx_frame_i;
          tx_crc_q   <= KVR_CRC_INIT;
          tx_pull_q  <= 1'b1;
        end
      end else if (tx_lose) begin
        tx_busy_q <= 1'b0;
        tx_pull_q <= 1'b0;
      end else if (tx_bit_end) begin
        tx_count_q <= {KVR_BIT_CYCLES_W{1'b0}};
        if (tx_last_crc) begin
          tx_busy_q <= 1'b0;
          tx_pull_q <= 1'b0;
        end else begin
          tx_bit_q   <= tx_bit_q + 1'b1;
          tx_value_q <= tx_value_next;
          tx_pull_q  <= !tx_value_next;
          if (tx_in_data) begin
            tx_crc_q   <= tx_crc_next;
            tx_shift_q <= {tx_shift_q[KVR_FRAME_DATA_W-2:0], 1'b0};
          end else if (!tx_bit_first) begin
            tx_crc_q <= {tx_crc_q[KVR_CRC_W-2:0], 1'b0};
          end
        end
      end else begin
        tx_count_q <= tx_count_q + 1'b1;
        if (tx_half_end) begin
          tx_pull_q <= tx_value_q;
        end
      end
    end
  end

  assign tx_busy_o = tx_busy_q;
  assign tx_lost_o = tx_lost_q;
  assign tx_sent_o = tx_sent_q;
  assign tx_pull_o = tx_pull_q;

endmodule
