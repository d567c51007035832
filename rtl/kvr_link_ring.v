// Ring port: token frames point to point and the ROUT toggle.
module kvr_link_ring (
    clk,
    rst_n,
    bit_cycles_i,
    half_cycles_i,
    sample_cycle_i,
    arm_cycles_i,
    idle_cycles_i,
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
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;
  input wire [KVR_BIT_CYCLES_W-1:0] bit_cycles_i;
  input wire [KVR_BIT_CYCLES_W-1:0] half_cycles_i;
  input wire [KVR_BIT_CYCLES_W-1:0] sample_cycle_i;
  input wire [KVR_QUIET_W-1:0] arm_cycles_i;
  input wire [KVR_QUIET_W-1:0] idle_cycles_i;
  input wire rin_sync_i;
  output wire rout_o;
  input wire ring_toggle_i;
  input wire ring_tx_req_i;
  input wire [KVR_FID_W-1:0] ring_tx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] ring_tx_payload_i;
  output wire ring_tx_done_o;
  output wire ring_rx_valid_o;
  output wire [KVR_FID_W-1:0] ring_rx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] ring_rx_payload_o;

  localparam TOGGLE_W = 7;
  localparam [TOGGLE_W-1:0] TOGGLE_LAST = KVR_RING_TOGGLE_CYCLES - 1;

  reg ring_rout_q;
  reg ring_level_q;
  reg [TOGGLE_W-1:0] ring_toggle_count_q;
  reg [KVR_QUIET_W-1:0] ring_gap_q;  // cycles of ROUT high
  reg ring_done_q;

  wire ring_tx_busy;
  wire ring_tx_sent;
  wire ring_tx_pull;
  wire ring_rx_valid;
  wire [KVR_FRAME_DATA_W-1:0] ring_rx_frame;

  // The ring has no arbitration, flags, probes or bus state.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ring_tx_lost;
  wire ring_rx_busy;
  wire ring_rx_idle;
  wire ring_rx_idle_late;
  wire ring_rx_start;
  wire ring_rx_sync;
  wire ring_rx_quiet;
  wire ring_rx_clear;
  wire ring_rx_probe;
  wire ring_rx_discard;
  wire ring_rx_flag_pull;
  /* verilator lint_on UNUSEDSIGNAL */

  // TRANSMIT
  // ROUT is held high for three bit times before a token, so the receiver at
  // the next die is armed whatever the toggle was doing.
  wire ring_gap_full = (ring_gap_q >= idle_cycles_i);
  wire ring_start = ring_tx_req_i && !ring_tx_busy && ring_gap_full && !ring_done_q;
  wire ring_sending = ring_tx_req_i || ring_tx_busy;
  wire ring_toggling = ring_toggle_i && !ring_sending;

  kvr_link_tx #(
      .ARBITRATION(0)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .bit_cycles_i (bit_cycles_i),
      .half_cycles_i(half_cycles_i),
      .line_i       (1'b1),
      .tx_start_i   (ring_start),
      .tx_frame_i   ({KVR_RT_TOKEN, ring_tx_id_i, ring_tx_payload_i}),
      .tx_busy_o    (ring_tx_busy),
      .tx_lost_o    (ring_tx_lost),
      .tx_sent_o    (ring_tx_sent),
      .tx_pull_o    (ring_tx_pull)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rout_q <= 1'b1;
      ring_level_q <= 1'b1;
      ring_toggle_count_q <= {TOGGLE_W{1'b0}};
      ring_gap_q <= {KVR_QUIET_W{1'b0}};
      ring_done_q <= 1'b0;
    end else begin
      if (ring_toggling) begin
        ring_toggle_count_q <= (ring_toggle_count_q == TOGGLE_LAST) ? {TOGGLE_W{1'b0}} :
            ring_toggle_count_q + 1'b1;
        if (ring_toggle_count_q == TOGGLE_LAST) begin
          ring_level_q <= !ring_level_q;
        end
      end else begin
        ring_toggle_count_q <= {TOGGLE_W{1'b0}};
        ring_level_q <= 1'b1;
      end

      if (ring_tx_busy) begin
        ring_rout_q <= !ring_tx_pull;
      end else if (ring_toggling) begin
        ring_rout_q <= ring_level_q;
      end else begin
        ring_rout_q <= 1'b1;
      end

      if (!ring_rout_q || ring_tx_busy) begin
        ring_gap_q <= {KVR_QUIET_W{1'b0}};
      end else if (!ring_gap_full) begin
        ring_gap_q <= ring_gap_q + 1'b1;
      end

      // done pulses once, the requester drops its request on it
      if (ring_tx_sent && ring_tx_req_i) begin
        ring_done_q <= 1'b1;
      end else if (!ring_tx_req_i) begin
        ring_done_q <= 1'b0;
      end
    end
  end

  // RECEIVE
  kvr_link_rx #(
      .FLAGS(0)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .bit_cycles_i  (bit_cycles_i),
      .half_cycles_i (half_cycles_i),
      .sample_cycle_i(sample_cycle_i),
      .arm_cycles_i  (arm_cycles_i),
      .idle_cycles_i (idle_cycles_i),
      .late_cycles_i (idle_cycles_i),
      .quiet_cycles_i({KVR_CLEAR_W{1'b0}}),
      .clear_cycles_i({KVR_CLEAR_W{1'b0}}),
      .line_i        (rin_sync_i),
      .rx_busy_o     (ring_rx_busy),
      .rx_idle_o     (ring_rx_idle),
      .rx_idle_late_o(ring_rx_idle_late),
      .rx_start_o    (ring_rx_start),
      .rx_sync_o     (ring_rx_sync),
      .rx_quiet_o    (ring_rx_quiet),
      .rx_clear_o    (ring_rx_clear),
      .rx_valid_o    (ring_rx_valid),
      .rx_discard_o  (ring_rx_discard),
      .rx_frame_o    (ring_rx_frame),
      .rx_probe_o    (ring_rx_probe),
      .rx_flag_pull_o(ring_rx_flag_pull)
  );

  assign rout_o = ring_rout_q;
  assign ring_tx_done_o = ring_tx_sent && ring_tx_req_i;
  assign ring_rx_valid_o = ring_rx_valid &&
      (ring_rx_frame[KVR_FRAME_DATA_W-1-:KVR_FTYPE_W] == KVR_RT_TOKEN);
  assign ring_rx_id_o = ring_rx_frame[KVR_PAYLOAD_W+:KVR_FID_W];
  assign ring_rx_payload_o = ring_rx_frame[KVR_PAYLOAD_W-1:0];

endmodule
