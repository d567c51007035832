// Manchester frames on the DATA line and on the ring.
module kvr_link (
    clk,
    rst_n,
    bit_cycles_i,
    data_sync_i,
    data_pull_o,
    tx_req_i,
    tx_type_i,
    tx_id_i,
    tx_payload_i,
    tx_done_o,
    rx_valid_o,
    rx_type_o,
    rx_id_o,
    rx_payload_o,
    rx_own_o,
    link_bus_idle_o,
    link_bus_active_o,
    link_retry_event_o,
    link_flag_event_o,
    rin_sync_i,
    rout_o,
    ring_toggle_i,
    ring_tx_req_i,
    ring_tx_id_i,
    ring_tx_payload_i,
    ring_tx_done_o,
    ring_rx_valid_o,
    ring_rx_id_o,
    ring_rx_payload_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;
  input wire [KVR_BIT_CYCLES_W-1:0] bit_cycles_i;

  // DATA LINE
  input wire data_sync_i;
  output wire data_pull_o;  // high pulls the line low

  // TRANSMIT PORTS, request held until done
  input wire [KVR_TX_PORTS-1:0] tx_req_i;
  input wire [KVR_TX_PORTS*KVR_FTYPE_W-1:0] tx_type_i;
  input wire [KVR_TX_PORTS*KVR_FID_W-1:0] tx_id_i;
  input wire [KVR_TX_PORTS*KVR_PAYLOAD_W-1:0] tx_payload_i;
  output wire [KVR_TX_PORTS-1:0] tx_done_o;  // sent with no error flag

  // RECEIVED FRAMES, own frames included
  output wire rx_valid_o;
  output wire [KVR_FTYPE_W-1:0] rx_type_o;
  output wire [KVR_FID_W-1:0] rx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] rx_payload_o;
  output wire rx_own_o;

  // BUS STATE
  output wire link_bus_idle_o;
  output wire link_bus_active_o;  // a frame start was seen
  output wire link_retry_event_o;
  output wire link_flag_event_o;

  // RING
  input wire rin_sync_i;
  output wire rout_o;
  input wire ring_toggle_i;  // toggle ROUT while listening
  input wire ring_tx_req_i;
  input wire [KVR_FID_W-1:0] ring_tx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] ring_tx_payload_i;
  output wire ring_tx_done_o;
  output wire ring_rx_valid_o;
  output wire [KVR_FID_W-1:0] ring_rx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] ring_rx_payload_o;

endmodule
