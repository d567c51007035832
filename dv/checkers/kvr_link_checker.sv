// Bound checker of the link.
module kvr_link_checker (
    input logic clk,
    input logic rst_n,
    input logic [7:0] bit_cycles_q,
    input logic [15:0] share_interval_i,
    input logic enum_run_i,
    input logic [3:0] tx_req_i,
    input logic [15:0] tx_type_i,
    input logic [31:0] tx_id_i,
    input logic [95:0] tx_payload_i,
    input logic [3:0] tx_done_o,
    input logic rx_valid_o,
    input logic rx_own_o,
    input logic [35:0] rx_frame,
    input logic data_sync_i,
    input logic data_pull_o,
    input logic link_bus_idle_o,
    input logic link_bus_active_o,
    input logic link_retry_event_o,
    input logic link_own_fail_o,
    input logic own_pending,
    input logic probe_pending,
    input logic tx_busy,
    input logic rx_busy,
    input logic rx_window,
    input logic link_rx_sync_o,
    input logic ring_tx_req_i,
    input logic ring_tx_done_o
);
  localparam int PORTS = 4;
  localparam int FRAME_BITS = 45;
  localparam logic [35:0] PROBE = {4'd0, 8'd0, 4'd15, 20'd0};  // FAULT, id 0, code 15

  // CYCLES SINCE THE LAST START AND THE LAST DELIVERY
  int unsigned since_start_q;
  int unsigned since_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= 0;
      since_valid_q <= 0;
    end else begin
      since_start_q <= link_bus_active_o ? 0 : since_start_q + 1;
      since_valid_q <= rx_valid_o ? 0 : since_valid_q + 1;
    end
  end

  // REQUEST PORTS
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_frame_stable :
    assert property (@(posedge clk) disable iff (!rst_n) tx_req_i[p] && $past(
        tx_req_i[p] && !tx_done_o[p]
    ) |-> $stable(
        tx_type_i[p*4+:4]
    ) && $stable(
        tx_id_i[p*8+:8]
    ) && $stable(
        tx_payload_i[p*24+:24]
    ))
    else $error("link port %0d frame changed while requested", p);

    a_done_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) tx_done_o[p] |-> tx_req_i[p])
    else $error("link port %0d done without a request", p);
  end

  // DELIVERY
  a_done_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tx_done_o))
  else $error("link done on more than one port");

  a_done_own_frame :
  assert property (@(posedge clk) disable iff (!rst_n) |tx_done_o |-> rx_valid_o && rx_own_o)
  else $error("link done without its own frame delivered");

  a_own_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_own_o |-> rx_valid_o)
  else $error("link own flag without a frame");

  a_valid_at_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid_o |-> since_start_q >= (FRAME_BITS + 1) * bit_cycles_q)
  else $error("link delivered %0d cycles after a start", since_start_q);

  // A requester that withdraws on a delivery is always in time
  a_valid_before_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_bus_idle_o |-> since_valid_q + 1 >= bit_cycles_q)
  else $error("link idle %0d cycles after a delivery", since_valid_q);

  // LINE DRIVE
  a_pull_own_or_flag :
  assert property (@(posedge clk) disable iff (!rst_n) data_pull_o |-> tx_busy || rx_window)
  else $error("link pulls the line outside its frame and the error window");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(tx_busy) |-> $past(link_bus_idle_o))
  else $error("link started a frame on a busy line");

  // A die that already sees a low line never starts
  a_start_line_high :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(tx_busy) |-> $past(data_sync_i))
  else $error("link started a frame on a low line");

  // LATE START
  // A low line before the own start bit can return through the synchronizer
  // is another die's start, so the transmitter withdraws in that cycle.
  int unsigned since_tx_start_q;

  logic tx_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_busy_q <= 1'b0;
      since_tx_start_q <= 2;
    end else begin
      tx_busy_q <= tx_busy;
      if (tx_busy && !tx_busy_q) since_tx_start_q <= 0;
      else if (since_tx_start_q < 2) since_tx_start_q <= since_tx_start_q + 1;
    end
  end

  // the first two cycles of the start bit
  a_late_start_withdraws :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_busy && (!tx_busy_q || since_tx_start_q == 0) && !data_sync_i |=> !tx_busy)
  else $error("link kept sending after a start that came too late");

  c_late_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_busy && (!tx_busy_q || since_tx_start_q == 0) && !data_sync_i);

  // OWN FRAME
  // The frame delivered as our own is the frame we started, so a second
  // die that also believes it won shows up here.
  logic [35:0] sent_frame_q;
  logic [35:0] select_frame;

  // port order 0, 1, 3, 2, so the last match below is the one served
  always_comb begin
    select_frame = '0;
    for (int rank = PORTS - 1; rank >= 0; rank--) begin
      automatic int p = (rank == 2) ? 3 : (rank == 3) ? 2 : rank;
      if (tx_req_i[p]) select_frame = {tx_type_i[p*4+:4], tx_id_i[p*8+:8], tx_payload_i[p*24+:24]};
    end
  end

  logic [35:0] select_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_frame_q <= '0;
      sent_frame_q   <= '0;
    end else begin
      select_frame_q <= select_frame;
      if (tx_busy && !tx_busy_q) sent_frame_q <= probe_pending ? PROBE : select_frame_q;
    end
  end

  a_own_is_sent :
  assert property (@(posedge clk) disable iff (!rst_n) rx_own_o |-> rx_frame == sent_frame_q)
  else $error("link delivered %h as its own frame, sent %h", rx_frame, sent_frame_q);

  a_other_frame_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid_o && own_pending && !probe_pending && rx_frame != sent_frame_q |->
      !rx_own_o && link_own_fail_o)
  else
    $error(
        "link delivered %h while %h was on the line without a failed read-back",
        rx_frame,
        sent_frame_q
    );

  a_fail_needs_frame :
  assert property (@(posedge clk) disable iff (!rst_n) link_own_fail_o |-> own_pending && !rx_own_o)
  else $error("link reported a failed read-back with no own frame outstanding");

  cover property (@(posedge clk) disable iff (!rst_n) link_own_fail_o);

  // FLAG ECHO
  // A whole bit time of low samples in the window is a flag. The die pulls
  // from the next cycle to the end of its window and does not deliver.
  int unsigned low_run_q;
  logic flag_counted_q;
  wire flag_seen = rx_window && !data_sync_i && (low_run_q + 1 >= bit_cycles_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_run_q <= 0;
      flag_counted_q <= 1'b0;
    end else begin
      low_run_q <= (rx_window && !data_sync_i) ? low_run_q + 1 : 0;
      if ($rose(rx_window)) flag_counted_q <= flag_seen;
      else if (flag_seen) flag_counted_q <= 1'b1;
    end
  end

  a_flag_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_window && (flag_seen || (flag_counted_q && $past(
      rx_window
  ))) |=> data_pull_o || !rx_window)
  else $error("link counted a flag and did not pull the line");

  a_flag_discards :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid_o |-> !flag_counted_q)
  else $error("link delivered a frame after counting a flag");

  a_retry_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) link_retry_event_o |-> |tx_req_i)
  else $error("link retry with no request held");

  a_pull_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(data_pull_o))
  else $error("link pull unknown");

  // OWN FRAME LAST
  // The sender of the last delivered frame waits one bit time more, so its
  // next start is never less than one and a half bit times after delivery.
  logic own_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_last_q <= 1'b0;
    else if (rx_valid_o) own_last_q <= rx_own_o;
    else if (link_bus_active_o) own_last_q <= 1'b0;
  end

  a_own_last_waits :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tx_busy
  ) && own_last_q |-> since_valid_q >= (3 * bit_cycles_q) / 2)
  else $error("own frame delivered last, next start %0d cycles after delivery", since_valid_q);

  // CUT-OFF RECEIVER
  // An own frame that ends while the receiver never left its hunt holds every
  // port frame until the receiver syncs on a start fall. Meanwhile a probe,
  // or a pending protection frame in its place, starts after each wait: a
  // quarter interval in RUN or 2^14 bit times, whichever is shorter, and
  // never less than 2^8 bit times, from the end of the last own frame.
  logic heard_q;
  logic unheard_q;
  int unsigned unheard_cycles_q;
  longint unsigned probe_wait;

  always_comb begin
    probe_wait = 16384 * longint'(bit_cycles_q);
    if (enum_run_i && share_interval_i != 0 && 64 * longint'(share_interval_i) < probe_wait)
      probe_wait = 64 * longint'(share_interval_i);
    if (probe_wait < 256 * longint'(bit_cycles_q)) probe_wait = 256 * longint'(bit_cycles_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard_q <= 1'b0;
      unheard_q <= 1'b0;
      unheard_cycles_q <= 0;
    end else begin
      if (tx_busy && !tx_busy_q) heard_q <= rx_busy;
      else if (rx_busy) heard_q <= 1'b1;
      if ($fell(own_pending) && !heard_q && !rx_busy) begin
        unheard_q <= 1'b1;
        unheard_cycles_q <= 0;
      end else if (link_rx_sync_o) begin
        unheard_q <= 1'b0;
      end else if (unheard_q && !own_pending) begin
        unheard_cycles_q <= unheard_cycles_q + 1;
      end
    end
  end

  a_unheard_holds_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_busy && !tx_busy_q && unheard_q |-> probe_pending || $past(
      tx_req_i[0]
  ))
  else $error("link started a port frame after an own frame its receiver never heard");

  a_unheard_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_busy && !tx_busy_q && unheard_q |-> unheard_cycles_q >= probe_wait)
  else
    $error(
        "link started %0d cycles after an own frame its receiver never heard, wait %0d",
        unheard_cycles_q,
        probe_wait
    );

  a_probe_when_unheard :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_busy && !tx_busy_q && probe_pending |-> unheard_q && !$past(
      tx_req_i[0]
  ))
  else $error("link started a probe with its receiver not cut off or a protection frame pending");

  c_probe :
  cover property (@(posedge clk) disable iff (!rst_n) tx_busy && !tx_busy_q && probe_pending);

  c_protection_for_probe :
  cover property (@(posedge clk) disable iff (!rst_n) tx_busy && !tx_busy_q && unheard_q &&
                  !probe_pending);

  // PROBES
  // No die delivers a probe, and the sender's own probe ends with no port
  // event.
  a_probe_not_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid_o |-> rx_frame != PROBE)
  else $error("link delivered a probe");

  a_probe_no_port_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_pending |-> tx_done_o == '0 && !link_retry_event_o && !link_own_fail_o)
  else $error("link probe pulsed a done, retry or failed read-back");

  // RING
  a_ring_done_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) ring_tx_done_o |-> ring_tx_req_i)
  else $error("ring done without a request");

endmodule

// Bus checker of several dies on one line, sampled on one die's clock.
module kvr_link_bus_checker #(
    parameter int DIES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [DIES-1:0] sending,  // own frame past the arbitration field
    input logic [DIES-1:0] probing  // own frame is a probe
);
  // Probes are identical at every die, so they are one frame on the line
  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sending
  ) || (sending & ~probing) == '0)
  else $error("link: %b all sending past arbitration", sending);

endmodule

bind kvr_link kvr_link_checker u_link_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .bit_cycles_q      (link_bit_cycles_q),
    .share_interval_i  (share_interval_i),
    .enum_run_i        (enum_run_i),
    .tx_req_i          (tx_req_i),
    .tx_type_i         (tx_type_i),
    .tx_id_i           (tx_id_i),
    .tx_payload_i      (tx_payload_i),
    .tx_done_o         (tx_done_o),
    .rx_valid_o        (rx_valid_o),
    .rx_own_o          (rx_own_o),
    .rx_frame          ({rx_type_o, rx_id_o, rx_payload_o}),
    .data_sync_i       (data_sync_i),
    .data_pull_o       (data_pull_o),
    .link_bus_idle_o   (link_bus_idle_o),
    .link_bus_active_o (link_bus_active_o),
    .link_retry_event_o(link_retry_event_o),
    .link_own_fail_o   (link_own_fail_o),
    .own_pending       (link_pending_q),
    .probe_pending     (link_pending_q && link_probe_q),
    .tx_busy           (link_tx_busy),
    .rx_busy           (link_rx_busy),
    .rx_window         (u_rx.rx_state_q == 2'd3),
    .link_rx_sync_o    (link_rx_sync_o),
    .ring_tx_req_i     (ring_tx_req_i),
    .ring_tx_done_o    (ring_tx_done_o)
);
