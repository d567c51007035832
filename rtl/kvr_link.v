// Manchester frames on the DATA line and on the ring.
module kvr_link (
    clk,
    rst_n,
    bit_cycles_i,
    share_interval_i,
    enum_run_i,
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
    link_bus_clear_o,
    link_rx_sync_o,
    link_rx_quiet_o,
    link_retry_event_o,
    link_flag_event_o,
    link_own_fail_o,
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
  input wire [KVR_INTERVAL_W-1:0] share_interval_i;  // units of 256 cycles
  input wire enum_run_i;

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
  output wire link_bus_clear_o;  // recessive for seven bit times
  output wire link_rx_sync_o;  // start fall stamp, one cycle after the fall
  output wire link_rx_quiet_o;  // that fall came after six recessive bit times
  output wire link_retry_event_o;
  output wire link_flag_event_o;
  output wire link_own_fail_o;  // own frame not read back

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

  // BIT TIMING
  reg [KVR_BIT_CYCLES_W-1:0] link_bit_cycles_q;
  reg [KVR_BIT_CYCLES_W-1:0] link_half_cycles_q;
  reg [KVR_BIT_CYCLES_W-1:0] link_sample_cycle_q;
  reg [KVR_QUIET_W-1:0] link_arm_cycles_q;  // two bit times
  reg [KVR_QUIET_W-1:0] link_idle_cycles_q;  // three bit times
  reg [KVR_QUIET_W-1:0] link_late_cycles_q;  // four bit times
  reg [KVR_CLEAR_W-1:0] link_quiet_cycles_q;
  reg [KVR_CLEAR_W-1:0] link_clear_cycles_q;

  localparam [KVR_QUIET_W-1:0] BIT_DEFAULT_WIDE = {
    {(KVR_QUIET_W - KVR_BIT_CYCLES_W) {1'b0}}, KVR_BIT_CYCLES_DEFAULT
  };

  wire [KVR_QUIET_W-1:0] link_bit_wide = {{(KVR_QUIET_W - KVR_BIT_CYCLES_W) {1'b0}}, bit_cycles_i};
  wire [KVR_CLEAR_W-1:0] link_bit_clear = {{(KVR_CLEAR_W - KVR_BIT_CYCLES_W) {1'b0}}, bit_cycles_i};
  localparam [KVR_CLEAR_W-1:0] QUIET_BITS = KVR_TIMED_QUIET_BITS;
  localparam [KVR_CLEAR_W-1:0] CLEAR_BITS = KVR_TIMED_CLEAR_BITS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_bit_cycles_q   <= KVR_BIT_CYCLES_DEFAULT;
      link_half_cycles_q  <= KVR_BIT_CYCLES_DEFAULT >> 1;
      link_sample_cycle_q <= (KVR_BIT_CYCLES_DEFAULT >> 1) - KVR_SAMPLE_LEAD;
      link_arm_cycles_q   <= BIT_DEFAULT_WIDE << 1;
      link_idle_cycles_q  <= (BIT_DEFAULT_WIDE << 1) + BIT_DEFAULT_WIDE;
      link_late_cycles_q  <= BIT_DEFAULT_WIDE << 2;
      link_quiet_cycles_q <= QUIET_BITS * KVR_BIT_CYCLES_DEFAULT;
      link_clear_cycles_q <= CLEAR_BITS * KVR_BIT_CYCLES_DEFAULT;
    end else begin
      link_bit_cycles_q   <= bit_cycles_i;
      link_half_cycles_q  <= bit_cycles_i >> 1;
      link_sample_cycle_q <= (bit_cycles_i >> 1) - KVR_SAMPLE_LEAD;
      link_arm_cycles_q   <= link_bit_wide << 1;
      link_idle_cycles_q  <= (link_bit_wide << 1) + link_bit_wide;
      link_late_cycles_q  <= link_bit_wide << 2;
      link_quiet_cycles_q <= (link_bit_clear << 2) + (link_bit_clear << 1);
      link_clear_cycles_q <= (link_bit_clear << 3) - link_bit_clear;
    end
  end

  // BUS RECEIVER
  wire link_rx_busy;
  wire link_rx_idle;
  wire link_rx_idle_late;
  wire link_rx_start;
  wire link_rx_sync;
  wire link_rx_sync_quiet;
  wire link_rx_clear;
  wire link_rx_valid;
  wire link_rx_discard;
  wire [KVR_FRAME_DATA_W-1:0] link_rx_frame;
  wire link_rx_probe;
  wire link_flag_pull;

  kvr_link_rx #(
      .FLAGS(1)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .bit_cycles_i  (link_bit_cycles_q),
      .half_cycles_i (link_half_cycles_q),
      .sample_cycle_i(link_sample_cycle_q),
      .arm_cycles_i  (link_arm_cycles_q),
      .idle_cycles_i (link_idle_cycles_q),
      .late_cycles_i (link_late_cycles_q),
      .quiet_cycles_i(link_quiet_cycles_q),
      .clear_cycles_i(link_clear_cycles_q),
      .line_i        (data_sync_i),
      .rx_busy_o     (link_rx_busy),
      .rx_idle_o     (link_rx_idle),
      .rx_idle_late_o(link_rx_idle_late),
      .rx_start_o    (link_rx_start),
      .rx_sync_o     (link_rx_sync),
      .rx_quiet_o    (link_rx_sync_quiet),
      .rx_clear_o    (link_rx_clear),
      .rx_valid_o    (link_rx_valid),
      .rx_discard_o  (link_rx_discard),
      .rx_frame_o    (link_rx_frame),
      .rx_probe_o    (link_rx_probe),
      .rx_flag_pull_o(link_flag_pull)
  );

  // REQUEST SELECTION
  // The share port is served ahead of the sequencer, because a leader that
  // streams TABLE frames would otherwise hold back its own heartbeat for
  // intervals and the followers would claim the lead.
  reg [KVR_TX_PORTS-1:0] link_select;
  always @(*) begin
    if (tx_req_i[0]) begin
      link_select = 4'b0001;
    end else if (tx_req_i[1]) begin
      link_select = 4'b0010;
    end else if (tx_req_i[3]) begin
      link_select = 4'b1000;
    end else if (tx_req_i[2]) begin
      link_select = 4'b0100;
    end else begin
      link_select = 4'b0000;
    end
  end

  wire [KVR_FTYPE_W-1:0] link_select_type =
      ({KVR_FTYPE_W{link_select[0]}} & tx_type_i[0*KVR_FTYPE_W+:KVR_FTYPE_W]) |
      ({KVR_FTYPE_W{link_select[1]}} & tx_type_i[1*KVR_FTYPE_W+:KVR_FTYPE_W]) |
      ({KVR_FTYPE_W{link_select[2]}} & tx_type_i[2*KVR_FTYPE_W+:KVR_FTYPE_W]) |
      ({KVR_FTYPE_W{link_select[3]}} & tx_type_i[3*KVR_FTYPE_W+:KVR_FTYPE_W]);
  wire [KVR_FID_W-1:0] link_select_id =
      ({KVR_FID_W{link_select[0]}} & tx_id_i[0*KVR_FID_W+:KVR_FID_W]) |
      ({KVR_FID_W{link_select[1]}} & tx_id_i[1*KVR_FID_W+:KVR_FID_W]) |
      ({KVR_FID_W{link_select[2]}} & tx_id_i[2*KVR_FID_W+:KVR_FID_W]) |
      ({KVR_FID_W{link_select[3]}} & tx_id_i[3*KVR_FID_W+:KVR_FID_W]);
  wire [KVR_PAYLOAD_W-1:0] link_select_payload =
      ({KVR_PAYLOAD_W{link_select[0]}} & tx_payload_i[0*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]) |
      ({KVR_PAYLOAD_W{link_select[1]}} & tx_payload_i[1*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]) |
      ({KVR_PAYLOAD_W{link_select[2]}} & tx_payload_i[2*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]) |
      ({KVR_PAYLOAD_W{link_select[3]}} & tx_payload_i[3*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]);

  // BUS TRANSMITTER
  reg link_pending_q;  // own frame on the line, not lost
  reg link_probe_q;  // that frame is a probe
  reg link_withdrawn_q;
  reg link_sent_last_q;  // the last frame delivered was our own
  reg [KVR_TX_PORTS-1:0] link_port_q;
  reg [KVR_FRAME_DATA_W-1:0] link_copy_q;  // frame as sent

  wire link_tx_busy;
  wire link_tx_lost;
  wire link_tx_pull;
  /* verilator lint_off UNUSEDSIGNAL */
  wire link_tx_sent;  // the receiver decides the outcome
  /* verilator lint_on UNUSEDSIGNAL */
  // The die that sent the last frame waits one bit time more. It sees its own
  // frame end first, so without the wait it would start a line delay ahead of
  // the others and break the start skew that arbitration allows for.
  // The line is checked as well as the idle count, because the receiver takes
  // a cycle to leave its hunt for a fall that the line already shows.
  wire link_bus_free = link_sent_last_q ? link_rx_idle_late : link_rx_idle;
  reg link_cut_q;  // own start never heard, receiver taken as cut off
  reg link_probe_due_q;
  wire link_start = link_bus_free && data_sync_i && !link_tx_busy && !link_pending_q &&
      (link_cut_q ? link_probe_due_q : (|link_select));

  // A pending protection frame goes in place of the probe, so that an
  // overvoltage still reaches the other dies.
  wire link_start_probe = link_cut_q && !tx_req_i[KVR_TX_PROT];
  wire [KVR_FRAME_DATA_W-1:0] link_start_frame = link_start_probe ? KVR_PROBE_FRAME :
      {link_select_type, link_select_id, link_select_payload};
  wire [KVR_TX_PORTS-1:0] link_start_port = link_start_probe ? {KVR_TX_PORTS{1'b0}} : link_select;

  kvr_link_tx #(
      .ARBITRATION(1)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .bit_cycles_i (link_bit_cycles_q),
      .half_cycles_i(link_half_cycles_q),
      .line_i       (data_sync_i),
      .tx_start_i   (link_start),
      .tx_frame_i   (link_start_frame),
      .tx_busy_o    (link_tx_busy),
      .tx_lost_o    (link_tx_lost),
      .tx_sent_o    (link_tx_sent),
      .tx_pull_o    (link_tx_pull)
  );

  // OWN FRAME OUTCOME
  // A frame whose request drops while it is on the line is finished and can
  // be delivered, but it gets no done pulse and is never retried.
  // A pull that no longer reaches the line lets another die's frame through
  // where we sent a 0, so a delivery counts as ours only if it equals the copy.
  // A probe holds no port, so it is never done and never retried.
  wire link_port_held = |(link_port_q & tx_req_i);
  wire link_frame_end = link_rx_valid || link_rx_discard;
  wire link_copy_match = link_rx_frame == link_copy_q;
  wire link_own_valid = link_pending_q && link_rx_valid && link_copy_match;
  wire link_own_other = link_pending_q && link_rx_valid && !link_copy_match;
  wire link_lost_sync = link_pending_q && !link_tx_busy && !link_rx_busy && !link_frame_end;
  wire link_retry = link_pending_q && !link_withdrawn_q && link_port_held &&
      (link_tx_lost || link_lost_sync || (link_rx_discard && !link_tx_busy) || link_own_other);
  wire link_own_fail = link_pending_q && !link_probe_q && !link_tx_lost &&
      (link_lost_sync || link_rx_discard || link_own_other);

  // CUT-OFF RECEIVER
  // A die whose receiver never left its hunt while its own frame was on the
  // line cannot hear the line. Its receiver reports an idle bus as soon as the
  // frame ends, so a retry would follow at once and hold the line for good.
  // The held frame waits until the receiver syncs on a start fall. Meanwhile a
  // probe goes out after each wait, which ends a quarter interval or 2^14 bit
  // times after the last frame, whichever comes first, but never before 2^8
  // bit times. Outside RUN the wait is always 2^14 bit times, because the
  // start-up timers of the other dies restart at every frame, probes included.
  reg link_heard_q;  // receiver busy since the own start
  reg [KVR_PROBE_WAIT_W-1:0] link_probe_cycles_q;

  wire link_cut_set = link_lost_sync && !link_heard_q;
  wire link_probe_wait = link_cut_q && !link_pending_q;

  // wait compares, on the upper bits of the cycle count
  wire link_probe_floor = link_probe_cycles_q[KVR_PROBE_WAIT_W-1:KVR_PROBE_FLOOR_W] >=
      {{(KVR_PROBE_WAIT_W - KVR_PROBE_FLOOR_W - KVR_BIT_CYCLES_W) {1'b0}}, link_bit_cycles_q};
  wire link_probe_bound = link_probe_cycles_q[KVR_PROBE_WAIT_W-1:KVR_PROBE_BOUND_W] >=
      link_bit_cycles_q;
  wire link_probe_quarter = enum_run_i && (share_interval_i != {KVR_INTERVAL_W{1'b0}}) &&
      (link_probe_cycles_q[KVR_PROBE_WAIT_W-1:KVR_PROBE_QUARTER_W] >= share_interval_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_heard_q <= 1'b0;
      link_cut_q <= 1'b0;
      link_probe_cycles_q <= {KVR_PROBE_WAIT_W{1'b0}};
      link_probe_due_q <= 1'b0;
    end else begin
      if (link_start) begin
        link_heard_q <= 1'b0;
      end else if (link_rx_busy) begin
        link_heard_q <= 1'b1;
      end

      if (link_cut_set) begin
        link_cut_q <= 1'b1;
      end else if (link_rx_sync) begin
        link_cut_q <= 1'b0;
      end

      if (!link_probe_wait) begin
        link_probe_cycles_q <= {KVR_PROBE_WAIT_W{1'b0}};
      end else if (!link_probe_due_q) begin
        link_probe_cycles_q <= link_probe_cycles_q + 1'b1;
      end
      link_probe_due_q <= link_probe_wait && link_probe_floor &&
          (link_probe_bound || link_probe_quarter);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pending_q <= 1'b0;
      link_probe_q <= 1'b0;
      link_withdrawn_q <= 1'b0;
      link_port_q <= {KVR_TX_PORTS{1'b0}};
      link_copy_q <= {KVR_FRAME_DATA_W{1'b0}};
      link_sent_last_q <= 1'b0;
    end else begin
      if (link_rx_valid) begin
        link_sent_last_q <= link_own_valid;
      end else if (link_rx_discard) begin
        link_sent_last_q <= 1'b0;
      end

      if (link_start) begin
        link_pending_q <= 1'b1;
        link_probe_q <= link_start_probe;
        link_withdrawn_q <= 1'b0;
        link_port_q <= link_start_port;
        link_copy_q <= link_start_frame;
      end else begin
        if (link_tx_lost || link_frame_end || link_lost_sync) begin
          link_pending_q <= 1'b0;
        end
        if (link_pending_q && !link_port_held) begin
          link_withdrawn_q <= 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  // No die delivers a probe, the sender included.
  assign data_pull_o = link_tx_pull || link_flag_pull;
  assign tx_done_o = (link_own_valid && !link_withdrawn_q) ? (link_port_q & tx_req_i) :
      {KVR_TX_PORTS{1'b0}};
  assign rx_valid_o = link_rx_valid && !link_rx_probe;
  assign rx_type_o = link_rx_frame[KVR_FRAME_DATA_W-1-:KVR_FTYPE_W];
  assign rx_id_o = link_rx_frame[KVR_PAYLOAD_W+:KVR_FID_W];
  assign rx_payload_o = link_rx_frame[KVR_PAYLOAD_W-1:0];
  assign rx_own_o = link_own_valid && !link_rx_probe;
  assign link_bus_idle_o = link_rx_idle;
  assign link_bus_active_o = link_rx_start;
  assign link_bus_clear_o = link_rx_clear;
  assign link_rx_sync_o = link_rx_sync;
  assign link_rx_quiet_o = link_rx_sync_quiet;
  assign link_retry_event_o = link_retry;
  assign link_flag_event_o = link_rx_discard;
  assign link_own_fail_o = link_own_fail;

  // RING
  kvr_link_ring u_ring (
      .clk              (clk),
      .rst_n            (rst_n),
      .bit_cycles_i     (link_bit_cycles_q),
      .half_cycles_i    (link_half_cycles_q),
      .sample_cycle_i   (link_sample_cycle_q),
      .arm_cycles_i     (link_arm_cycles_q),
      .idle_cycles_i    (link_idle_cycles_q),
      .rin_sync_i       (rin_sync_i),
      .rout_o           (rout_o),
      .ring_toggle_i    (ring_toggle_i),
      .ring_tx_req_i    (ring_tx_req_i),
      .ring_tx_id_i     (ring_tx_id_i),
      .ring_tx_payload_i(ring_tx_payload_i),
      .ring_tx_done_o   (ring_tx_done_o),
      .ring_rx_valid_o  (ring_rx_valid_o),
      .ring_rx_id_o     (ring_rx_id_o),
      .ring_rx_payload_o(ring_rx_payload_o)
  );

endmodule
