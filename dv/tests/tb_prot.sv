// Unit testbench of the protection unit.
module tb_prot #(
    parameter int PHASES_PER_DIE = 4
) ();

  localparam int P = PHASES_PER_DIE;
  localparam int HALF = 5;
  localparam logic [3:0] TYPE_FAULT = 4'd0;
  localparam logic [3:0] CODE_OV = 4'd1;

  // DUT
  logic clk;
  logic rst_n;
  logic [9:0] oc_limit;
  logic [3:0] oc_count;
  logic signed [8:0] ov_limit;
  logic signed [8:0] uv_limit;
  logic [7:0] uv_count;
  logic [6:0] fault_clear;
  logic [9:0] isense[P];
  logic [P*10-1:0] isense_bus;
  logic [P-1:0] isense_valid;
  logic signed [8:0] verr;
  logic verr_valid;
  logic regulating;
  logic run;
  logic [2:0] index;
  logic [4:0] epoch;
  logic frame_start;
  logic [P-1:0] high;
  logic rx_valid;
  logic [3:0] rx_type;
  logic [7:0] rx_id;
  logic [23:0] rx_payload;
  logic rx_own;
  wire tx_req;
  wire [3:0] tx_type;
  wire [7:0] tx_id;
  wire [23:0] tx_payload;
  logic tx_done;
  wire [P-1:0] cut;
  wire [P-1:0] phase_fault;
  wire force_low;
  wire uv;
  wire [6:0] fault;
  wire cut_start;

  always_comb begin
    for (int ph = 0; ph < P; ph++) isense_bus[ph*10+:10] = isense[ph];
  end

  kvr_prot #(
      .PHASES_PER_DIE(P)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .oc_limit_i        (oc_limit),
      .oc_count_i        (oc_count),
      .ov_limit_i        (ov_limit),
      .uv_limit_i        (uv_limit),
      .uv_count_i        (uv_count),
      .fault_clear_i     (fault_clear),
      .isense_i          (isense_bus),
      .isense_valid_i    (isense_valid),
      .verr_i            (verr),
      .verr_valid_i      (verr_valid),
      .vloop_regulating_i(regulating),
      .enum_run_i        (run),
      .enum_index_i      (index),
      .enum_epoch_i      (epoch),
      .dpwm_frame_start_i(frame_start),
      .dpwm_high_i       (high),
      .rx_valid_i        (rx_valid),
      .rx_type_i         (rx_type),
      .rx_id_i           (rx_id),
      .rx_payload_i      (rx_payload),
      .rx_own_i          (rx_own),
      .tx_req_o          (tx_req),
      .tx_type_o         (tx_type),
      .tx_id_o           (tx_id),
      .tx_payload_o      (tx_payload),
      .tx_done_i         (tx_done),
      .prot_cut_o        (cut),
      .prot_phase_fault_o(phase_fault),
      .prot_force_low_o  (force_low),
      .prot_uv_o         (uv),
      .prot_fault_o      (fault),
      .prot_cut_start_o  (cut_start)
  );

  bind kvr_prot kvr_prot_checker #(
      .PHASES_PER_DIE(PHASES_PER_DIE)
  ) u_prot_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .fault_clear_i     (fault_clear_i),
      .oc_limit_i        (oc_limit_i),
      .isense_i          (isense_i),
      .dpwm_frame_start_i(dpwm_frame_start_i),
      .dpwm_high_i       (dpwm_high_i),
      .isense_valid_i    (isense_valid_i),
      .tx_req_o          (tx_req_o),
      .tx_type_o         (tx_type_o),
      .tx_id_o           (tx_id_o),
      .tx_payload_o      (tx_payload_o),
      .tx_done_i         (tx_done_i),
      .prot_cut_o        (prot_cut_o),
      .prot_phase_fault_o(prot_phase_fault_o),
      .prot_force_low_o  (prot_force_low_o),
      .prot_uv_o         (prot_uv_o),
      .prot_fault_o      (prot_fault_o),
      .prot_cut_start_o  (prot_cut_start_o)
  );

  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  // REFERENCE MODEL, one update a rising edge from the inputs of the cycle before
  logic [P-1:0] m_cut;
  logic [P-1:0] m_cut_on;  // the cut has seen the high side
  logic m_cut_start;
  int cut_starts;
  logic [P-1:0] m_seen;
  int m_frames[P];
  logic [P-1:0] m_phase_fault;
  int m_uv_samples;
  logic m_ov;
  logic m_uv;
  logic m_remote;
  logic m_pending;
  logic [7:0] m_id;
  int frames_sent;
  int remote_frames;
  int oc_latches;
  int uv_latches;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_cut <= '0;
      m_cut_on <= '0;
      m_cut_start <= 1'b0;
      m_seen <= '0;
      m_phase_fault <= '0;
      for (int ph = 0; ph < P; ph++) m_frames[ph] <= 0;
      m_uv_samples <= 0;
      m_ov <= 1'b0;
      m_uv <= 1'b0;
      m_remote <= 1'b0;
      m_pending <= 1'b0;
      m_id <= '0;
    end else begin
      logic ov_hit;
      logic start;
      logic own;
      logic new_cut;
      new_cut = 1'b0;
      for (int ph = 0; ph < P; ph++) begin
        logic oc_hit;
        logic cut;
        int   limit;
        oc_hit = isense_valid[ph] && isense[ph] != 10'd1023 && isense[ph] > oc_limit;
        // held by the on-time it cuts, or waiting for the next one
        if (oc_hit) cut = 1'b1;
        else if (!m_cut[ph]) cut = 1'b0;
        else if (high[ph]) cut = 1'b1;
        else if (m_cut_on[ph]) cut = 1'b0;
        else cut = !isense_valid[ph];
        m_cut[ph] <= cut;
        m_cut_on[ph] <= cut && high[ph];
        if (oc_hit && !m_cut[ph]) new_cut = 1'b1;
        limit = (oc_count == 0) ? 1 : int'(oc_count);
        if (frame_start) begin
          m_seen[ph] <= oc_hit;
          if (m_seen[ph] && m_frames[ph] + 1 >= limit) begin
            m_phase_fault[ph] <= 1'b1;
            m_frames[ph] <= 0;
            oc_latches++;
          end else if (m_seen[ph]) begin
            m_frames[ph] <= m_frames[ph] + 1;
            m_phase_fault[ph] <= m_phase_fault[ph] && !fault_clear[ph];
          end else begin
            m_frames[ph] <= 0;
            m_phase_fault[ph] <= m_phase_fault[ph] && !fault_clear[ph];
          end
        end else begin
          if (oc_hit) m_seen[ph] <= 1'b1;
          m_phase_fault[ph] <= m_phase_fault[ph] && !fault_clear[ph];
        end
      end

      if (!(regulating && run)) begin
        m_uv_samples <= 0;
        m_uv <= m_uv && !fault_clear[5];
      end else if (verr_valid && verr > uv_limit) begin
        if (m_uv_samples + 1 >= ((uv_count == 0) ? 1 : int'(uv_count))) begin
          m_uv <= 1'b1;
          m_uv_samples <= 0;
          uv_latches++;
        end else begin
          m_uv_samples <= m_uv_samples + 1;
          m_uv <= m_uv && !fault_clear[5];
        end
      end else begin
        if (verr_valid) m_uv_samples <= 0;
        m_uv <= m_uv && !fault_clear[5];
      end

      m_cut_start <= new_cut;
      if (new_cut) cut_starts++;

      ov_hit = verr_valid && verr < ov_limit;
      m_ov <= ov_hit || (m_ov && !fault_clear[4]);
      start = ov_hit && !m_ov && !m_pending;
      if (start) begin
        m_pending <= 1'b1;
        m_id <= {index, epoch};
      end else if (tx_done) begin
        m_pending <= 1'b0;
      end
      own = rx_valid && rx_type == TYPE_FAULT && rx_own;
      if (rx_valid && rx_type == TYPE_FAULT && !own) begin
        m_remote <= 1'b1;
        remote_frames++;
      end else begin
        m_remote <= m_remote && !fault_clear[6];
      end
    end
  end

  // COMPARISON
  int errors = 0;
  int compared = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // Outputs are compared just after the falling edge, once every flop has settled.
  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      compared++;
      if (cut !== m_cut) fail($sformatf("cut %b, expected %b", cut, m_cut));
      if (cut_start !== m_cut_start)
        fail($sformatf("cut start %b, expected %b", cut_start, m_cut_start));
      if (phase_fault !== m_phase_fault)
        fail($sformatf("phase fault %b, expected %b", phase_fault, m_phase_fault));
      if (fault !== {m_remote, m_uv, m_ov, 4'(m_phase_fault)}) begin
        fail($sformatf("fault %b, expected %b", fault, {m_remote, m_uv, m_ov, 4'(m_phase_fault)}));
      end
      if (force_low !== (m_ov || m_remote)) fail("force low");
      if (uv !== m_uv) fail("uv");
      if (tx_req !== m_pending) fail($sformatf("tx_req %b, expected %b", tx_req, m_pending));
      if (m_pending && (tx_type !== TYPE_FAULT || tx_id !== m_id || tx_payload !== {CODE_OV, 20'd0})) begin
        fail($sformatf("frame %h %h %h", tx_type, tx_id, tx_payload));
      end
    end else if (cut !== '0 || cut_start !== 1'b0 || fault !== '0 || tx_req !== 1'b0) begin
      fail("outputs not cleared in reset");
    end
  end

  // STIMULUS HELPERS
  task automatic idle_inputs();
    oc_limit = 10'd960;
    oc_count = 4'd4;
    ov_limit = -9'sd128;
    uv_limit = 9'sd128;
    uv_count = 8'd16;
    fault_clear = '0;
    for (int ph = 0; ph < P; ph++) isense[ph] = 10'd100;
    isense_valid = '0;
    verr = '0;
    verr_valid = 1'b0;
    regulating = 1'b0;
    run = 1'b0;
    index = 3'd2;
    epoch = 5'd9;
    frame_start = 1'b0;
    high = '0;
    rx_valid = 1'b0;
    rx_type = '0;
    rx_id = '0;
    rx_payload = '0;
    rx_own = 1'b0;
    tx_done = 1'b0;
  endtask

  task automatic cycle();
    @(negedge clk);
    fault_clear = '0;
    isense_valid = '0;
    verr_valid = 1'b0;
    frame_start = 1'b0;
    rx_valid = 1'b0;
    rx_own = 1'b0;
    tx_done = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle();
  endtask

  // One frame of the given length for one phase: on-time, then off, with a sample
  // above the limit in the on-time when hit is set.
  task automatic oc_frame(input int ph, input bit hit, input int length);
    frame_start = 1'b1;
    high[ph] = 1'b1;
    for (int t = 0; t < length; t++) begin
      if (t == 4) begin
        isense[ph] = hit ? 10'd1000 : 10'd500;
        isense_valid[ph] = 1'b1;
      end
      if (t == 6 && hit && cut[ph] !== 1'b1) fail("no cut after an OC sample");
      if (t == 8 || (t == 6 && cut[ph])) high[ph] = 1'b0;
      cycle();
    end
  endtask

  task automatic sample (input int value);
    verr = 9'(value);
    verr_valid = 1'b1;
    cycle();
  endtask

  // DIRECTED CASES
  task automatic test_oc_cut_and_latch();
    oc_count = 4'd4;
    for (int ph = 0; ph < P; ph++) begin
      for (int f = 0; f < 4; f++) begin
        oc_frame(ph, 1'b1, 20);
        if (phase_fault[ph]) fail("phase fault before the fourth frame ended");
      end
      frame_start = 1'b1;
      cycle();
      if (!phase_fault[ph] || !fault[ph])
        fail($sformatf("phase %0d not latched after 4 frames", ph));
    end
    fault_clear = 7'h0f;
    cycle();
    if (phase_fault != '0) fail("phase faults not cleared");
  endtask

  task automatic test_oc_count_reset();
    oc_count = 4'd3;
    oc_frame(0, 1'b1, 20);
    oc_frame(0, 1'b1, 20);
    oc_frame(0, 1'b0, 20);
    oc_frame(0, 1'b1, 20);
    oc_frame(0, 1'b1, 20);
    oc_frame(0, 1'b1, 20);
    if (phase_fault[0]) fail("count not reset by a frame without OC");
    frame_start = 1'b1;
    cycle();
    if (!phase_fault[0]) fail("no latch after 3 consecutive frames");
    // the absent code never counts
    fault_clear = 7'h01;
    cycle();
    for (int f = 0; f < 5; f++) begin
      frame_start = 1'b1;
      high[0] = 1'b1;
      isense[0] = 10'd1023;
      isense_valid[0] = 1'b1;
      cycle();
      high[0] = 1'b0;
      repeat (10) cycle();
    end
    if (phase_fault[0] || cut[0]) fail("absent code counted");
  endtask

  // An off-time sample over the limit counts, and its cut waits for the next
  // on-time and ends with it. A sample at the limit drops a waiting cut.
  task automatic test_oc_off_time();
    oc_count = 4'd3;
    high[0] = 1'b0;
    isense[0] = 10'd1000;
    isense_valid[0] = 1'b1;
    cycle();
    if (!cut[0]) fail("no cut after an off-time OC sample");
    repeat (12) cycle();
    if (!cut[0]) fail("off-time cut dropped before the next on-time");
    high[0] = 1'b1;
    repeat (3) begin
      cycle();
      if (!cut[0]) fail("waiting cut fell in the on-time");
    end
    high[0] = 1'b0;
    cycle();
    cycle();
    if (cut[0]) fail("waiting cut held after its on-time");
    isense[0] = 10'd1000;
    isense_valid[0] = 1'b1;
    cycle();
    repeat (4) cycle();
    isense[0] = 10'd960;
    isense_valid[0] = 1'b1;
    cycle();
    cycle();
    if (cut[0]) fail("waiting cut not dropped by a sample at the limit");

    // rail duty: 31-cycle on-times between two samples 32 cycles apart, so
    // no sample falls in an on-time and the phase still latches
    frame_start = 1'b1;
    cycle();
    frame_start = 1'b1;
    cycle();
    for (int f = 0; f < 3; f++) begin
      for (int t = 0; t < 531; t++) begin
        frame_start = (t == 0);
        high[0] = (t >= 100) && (t < 131);
        if (t % 32 == 3) begin
          isense[0] = 10'd1000;
          isense_valid[0] = 1'b1;
        end
        cycle();
      end
      if (phase_fault[0]) fail("latch before the third frame ended");
    end
    frame_start = 1'b1;
    cycle();
    if (!phase_fault[0]) fail("no latch at the rail's duty after 3 frames");
    fault_clear = 7'h01;
    isense[0] = 10'd100;
    isense_valid[0] = 1'b1;
    cycle();
    oc_count = 4'd4;
  endtask

  // All-on: every high side is held on across frames, and the DPWM takes the
  // cut phase off in the cycle after the cut and back on at the frame start.
  task automatic test_oc_all_on();
    int ph;
    int cut_at;
    int off_at;
    ph = P - 1;
    oc_count = 4'd3;
    for (int other = 0; other < P; other++) isense[other] = 10'd500;
    high = '1;
    for (int f = 0; f < 3; f++) begin
      frame_start = 1'b1;
      high[ph] = 1'b1;
      cut_at = -1;
      off_at = -1;
      for (int t = 0; t < 40; t++) begin
        if (t == 5 + 7 * f) begin
          isense[ph]   = 10'd1000;
          isense_valid = '1;
        end
        if (cut_at >= 0 && off_at < 0) begin
          high[ph] = 1'b0;
          off_at   = t;
        end
        if (cut[ph] && cut_at < 0) cut_at = t;
        if (off_at >= 0 && t == off_at + 1 && cut[ph]) fail("cut held after the high side fell");
        if (cut & ~(P'(1) << ph)) fail("cut on a phase without an OC sample");
        cycle();
      end
      if (cut_at != 6 + 7 * f)
        fail($sformatf("all-on cut at %0d, sample at %0d", cut_at, 5 + 7 * f));
      if (phase_fault[ph]) fail("all-on phase fault before the third frame ended");
    end
    frame_start = 1'b1;
    high[ph] = 1'b1;
    cycle();
    if (!phase_fault[ph] || !fault[ph]) fail("no latch after 3 frames of all-on cuts");
    high = '0;
    fault_clear = 7'h0f;
    cycle();
    oc_count = 4'd4;
  endtask

  task automatic test_set_wins();
    oc_count = 4'd1;
    oc_frame(1 % P, 1'b1, 10);
    frame_start = 1'b1;
    fault_clear = 7'h7f;
    cycle();
    if (!phase_fault[1%P]) fail("clear beat a set in the same cycle");
    verr = -9'sd200;
    verr_valid = 1'b1;
    fault_clear = 7'h10;
    cycle();
    if (!fault[4]) fail("OV clear beat a set in the same cycle");
    uv_count = 8'd1;
    regulating = 1'b1;
    run = 1'b1;
    verr = 9'sd200;
    verr_valid = 1'b1;
    fault_clear = 7'h20;
    cycle();
    if (!uv) fail("UV clear beat a set in the same cycle");
    regulating = 1'b0;
    run = 1'b0;
    uv_count = 8'd16;
    rx_valid = 1'b1;
    rx_type = TYPE_FAULT;
    rx_id = {3'd6, 5'd1};
    fault_clear = 7'h40;
    verr = -9'sd200;
    verr_valid = 1'b1;
    cycle();
    if (!fault[6] || !fault[4]) fail("remote clear beat a FAULT frame, or OV lost beside it");
    fault_clear = 7'h7f;
    cycle();
    if (fault != '0) fail("clear all");

    // a clear of one bit beside a set of another
    verr = -9'sd200;
    verr_valid = 1'b1;
    cycle();
    rx_valid = 1'b1;
    rx_type = TYPE_FAULT;
    rx_id = {3'd6, 5'd1};
    fault_clear = 7'h10;
    cycle();
    if (fault[4] || !fault[6]) fail("OV clear beside a remote set");
    fault_clear = 7'h7f;
    cycle();
    if (fault != '0) fail("clear all after the remote set");
    while (tx_req) begin
      tx_done = 1'b1;
      cycle();
    end
    oc_count = 4'd4;
  endtask

  task automatic test_ov_frame();
    int waited = 0;
    index = 3'd5;
    epoch = 5'd17;
    sample (-100);
    if (fault[4] || tx_req) fail("OV at -100 with limit -128");
    sample (-129);
    if (!fault[4] || !force_low || !tx_req) fail("no OV latch");
    index = 3'd1;  // the frame keeps the id of its request
    repeat (5) begin
      sample (-200);
      repeat (3) cycle();
    end
    if (tx_id !== {3'd5, 5'd17}) fail("frame id changed while held");
    // another die's frame with the same id is still remote
    rx_valid = 1'b1;
    rx_type = TYPE_FAULT;
    rx_id = {3'd5, 5'd17};
    rx_payload = {CODE_OV, 20'd0};
    cycle();
    if (!fault[6] || !tx_req) fail("FAULT frame with the pending id but not own not latched");
    fault_clear = 7'h40;
    cycle();
    // own frame comes back with tx_done; it must not set the remote bit
    rx_valid = 1'b1;
    rx_own = 1'b1;
    rx_type = TYPE_FAULT;
    rx_id = {3'd5, 5'd17};
    rx_payload = {CODE_OV, 20'd0};
    tx_done = 1'b1;
    cycle();
    if (tx_req || fault[6]) fail("own FAULT frame taken as remote");
    // a second copy flagged as own, after the request ended
    rx_valid = 1'b1;
    rx_own   = 1'b1;
    rx_type  = TYPE_FAULT;
    cycle();
    if (fault[6]) fail("own FAULT frame after tx_done taken as remote");
    fault_clear = 7'h10;
    cycle();
    if (fault[4] || force_low) fail("OV not cleared");
    // a FAULT frame from another die
    rx_valid = 1'b1;
    rx_type = TYPE_FAULT;
    rx_id = {3'd3, 5'd17};
    cycle();
    if (!fault[6] || !force_low || tx_req) fail("remote FAULT not latched");
    rx_valid = 1'b1;
    rx_type  = 4'd12;
    cycle();
    fault_clear = 7'h40;
    cycle();
    if (force_low) fail("force low held after clear");
    waited = 0;
  endtask

  task automatic test_uv_count();
    uv_count = 8'd5;
    regulating = 1'b1;
    run = 1'b1;
    repeat (4) sample (129);
    sample (128);
    repeat (4) sample (200);
    if (uv) fail("UV before 5 consecutive samples");
    regulating = 1'b0;
    cycle();
    regulating = 1'b1;
    repeat (4) sample (200);
    if (uv) fail("UV count not reset outside regulation");
    sample (200);
    if (!uv || !fault[5]) fail("UV not latched after 5 samples");
    fault_clear = 7'h20;
    cycle();
    if (uv) fail("UV not cleared");
    run = 1'b0;
    repeat (20) sample (255);
    if (uv) fail("UV outside run");
    uv_count = 8'd16;
  endtask

  task automatic test_reset_mid_frame();
    sample (-200);
    if (!tx_req) fail("no request");
    @(negedge clk);
    rst_n = 1'b0;
    cycle();
    if (tx_req || fault != '0) fail("reset did not clear");
    rst_n = 1'b1;
    sample (-200);  // first cycle after reset
    if (!tx_req || !fault[4]) fail("no OV in the first cycle after reset");
    tx_done = 1'b1;
    cycle();
    fault_clear = 7'h7f;
    cycle();
  endtask

  // RANDOM TRAFFIC
  task automatic test_random(input int cycles);
    int frame_left = 0;
    int on_left[P];
    int link_wait = 0;
    for (int ph = 0; ph < P; ph++) on_left[ph] = 0;
    for (int c = 0; c < cycles; c++) begin
      if (frame_left == 0) begin
        frame_left  = $urandom_range(24, 60);
        frame_start = 1'b1;
        for (int ph = 0; ph < P; ph++) on_left[ph] = $urandom_range(0, 20);
      end
      frame_left--;
      for (int ph = 0; ph < P; ph++) begin
        if (cut[ph] && on_left[ph] > 2) on_left[ph] = $urandom_range(0, 2);
        high[ph] = on_left[ph] > 0;
        if (on_left[ph] > 0) on_left[ph]--;
        if ((c + ph * 8) % 32 == 0) begin
          int pick = $urandom_range(0, 99);
          isense[ph] = pick < 30 ?
              10'($urandom_range(961, 1023)) : (pick < 35 ? 10'd960 : 10'($urandom_range(0, 959)));
          isense_valid[ph] = 1'b1;
        end
      end
      if (c % 16 == 3) begin
        int pick = $urandom_range(0, 99);
        verr = pick < 3 ? -9'sd129 - 9'($urandom_range(0, 100)) :
            pick < 50 ? 9'sd129 + 9'($urandom_range(0, 100)) : 9'($urandom_range(0, 255)) - 9'sd128;
        verr_valid = 1'b1;
      end
      if ($urandom_range(0, 199) == 0) regulating = !regulating;
      if ($urandom_range(0, 299) == 0) run = !run;
      if ($urandom_range(0, 499) == 0) begin
        index = 3'($urandom());
        epoch = 5'($urandom());
      end
      if ($urandom_range(0, 999) == 0) oc_count = 4'($urandom());
      if ($urandom_range(0, 999) == 0) uv_count = 8'($urandom_range(0, 12));
      if ($urandom_range(0, 59) == 0) fault_clear = 7'($urandom());
      // link: the own frame comes back with tx_done, other frames at random
      if (tx_req) begin
        if (link_wait == 0) link_wait = $urandom_range(1, 80);
        link_wait--;
        if (link_wait == 0) begin
          tx_done = 1'b1;
          rx_valid = 1'b1;
          rx_own = 1'b1;
          rx_type = tx_type;
          rx_id = tx_id;
          rx_payload = tx_payload;
        end
      end else if ($urandom_range(0, 799) == 0) begin
        rx_valid = 1'b1;
        rx_type = 4'($urandom_range(0, 3));
        rx_id = $urandom_range(0, 1) ? tx_id : 8'($urandom());
        rx_own = $urandom_range(0, 3) == 0;
        rx_payload = {CODE_OV, 20'd0};
      end
      if ($urandom_range(0, 4999) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        link_wait = 0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end
      cycle();
    end
  endtask

  // MAIN
  initial begin
    int seed;
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    oc_latches = 0;
    cut_starts = 0;
    uv_latches = 0;
    remote_frames = 0;
    rst_n = 1'b0;
    idle_inputs();
    do_reset();
    test_oc_cut_and_latch();
    test_oc_count_reset();
    test_oc_off_time();
    test_oc_all_on();
    test_set_wins();
    test_ov_frame();
    test_uv_count();
    test_reset_mid_frame();
    test_random(60000);
    repeat (4) cycle();
    $display("compared %0d cycles, cuts %0d, OC latches %0d, UV latches %0d, remote frames %0d",
             compared, cut_starts, oc_latches, uv_latches, remote_frames);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (20_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog at 20,000,000 cycles");
    $finish;
  end

endmodule
