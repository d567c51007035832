`timescale 1ns / 1fs

// Unit testbench of the link: several dies on one wired-AND line and a ring.
module tb_link;
  parameter int DIES = 4;
  parameter int BIT_CYCLES = 24;
  parameter int DELAY_PS = 10000;
  parameter int RANDOM_FRAMES = 40;
  parameter int TEST = 0;  // 0 all units, 1 start skew, 2 error window glitches, 3 cut-off input,
                           // 4 probe wait
  parameter int SHARE_INTERVAL = 128;
  parameter int PPM_MODE = 0;  // 0 random within 200 ppm, 1 alternate +200 and -200
  parameter int SKEW_ROUNDS = 40;
  parameter int GLITCH_KIND = 2;  // 0 whole line, 1 one pin, 2 both
  parameter int GLITCH_ALL_WIDTHS = 0;  // 0 the listed widths, 1 every width in range
  parameter int GLITCH_MIN = 1;
  parameter int GLITCH_MAX = 2 * BIT_CYCLES;
  parameter int OFFSET_STEP = 1;
  parameter real WATCHDOG_NS = 50.0e6;

  localparam real PERIOD_NS = 2.353;
  localparam int PORTS = 4;
  localparam int DATA_W = 36;
  localparam int FRAME_BITS = 45;  // start, type, id, payload, CRC
  localparam int SAMPLE = BIT_CYCLES / 2 - 2;
  localparam int HALF = BIT_CYCLES / 2;
  localparam int ARB_LAST_BIT = 36;  // last payload bit
  localparam int WINDOW_BIT = 45;  // first bit of the error window
  localparam real DELAY_NS = DELAY_PS / 1000.0;
  localparam real SELF_NS = 0.2;
  localparam real TIE_NS = 0.001;  // closer than this to a clock edge is a race
  localparam logic [DATA_W-1:0] PROBE = {4'd0, 8'h00, 4'd15, 20'h00000};  // FAULT, fault code 15
  localparam int PROBE_FLOOR_BITS = 256;
  localparam int PROBE_BOUND_BITS = 16384;
  localparam int PROBE_LATENCY = 4;  // cycles from the end of the wait to the start

  // DIES AND LINES
  wire [DIES-1:0] clk;
  logic [DIES-1:0] rst_n;
  real half_ns[DIES];
  real phase_ns[DIES];
  bit clocks_ready;

  wire [DIES-1:0] pull;
  wire [DIES-1:0] die_pull;
  logic [DIES-1:0] cut;  // the die's pull no longer reaches the line
  logic [DIES-1:0] deaf;  // the die's DATA input reads high, its pull still works
  logic [DIES-1:0] rin_force;  // RIN driven by the testbench, not by the ring
  logic [15:0] share_interval;
  logic [DIES-1:0] run;  // the die is in RUN
  logic [DIES-1:0] rin_level;
  wire [DIES-1:0] line;
  wire [DIES-1:0] rout;
  wire [DIES-1:0] rin;

  // Packed, so that writes from the requester threads wake the port logic
  logic [DIES-1:0][PORTS-1:0] req;
  logic [DIES-1:0][PORTS-1:0][DATA_W-1:0] frame;
  wire [PORTS-1:0] done[DIES];
  wire [DIES-1:0] rx_valid;
  wire [DIES-1:0] rx_own;
  wire [DATA_W-1:0] rx_frame[DIES];
  wire [DIES-1:0] bus_idle;
  wire [DIES-1:0] bus_active;
  wire [DIES-1:0] retry_event;
  wire [DIES-1:0] flag_event;
  wire [DIES-1:0] own_fail;
  wire [DIES-1:0] sending;
  wire [DIES-1:0] probing;

  logic [DIES-1:0] ring_toggle;
  logic [DIES-1:0] ring_req;
  logic [DIES-1:0][31:0] ring_data;  // {id, payload}
  wire [DIES-1:0] ring_done;
  wire [DIES-1:0] ring_valid;
  wire [31:0] ring_rx[DIES];

  // SCOREBOARD STATE
  logic [DATA_W-1:0] pend[DIES][PORTS][$];
  bit withdraw_now[DIES][PORTS];
  bit withdraw_on_rx[DIES][PORTS];
  logic [DATA_W:0] rx_log[DIES][$];  // {own, frame}
  logic [DATA_W-1:0] done_log[$];
  logic [DATA_W-1:0] withdrawn_log[$];
  int sender[logic [DATA_W-1:0]];
  int retry_count[DIES];
  int flag_count[DIES];
  int fail_count[DIES];
  int ring_count[DIES];
  int cycles[DIES];
  int start_count[DIES];
  int start_cycle[DIES];  // cycle of the last own start
  int fail_cycle[DIES];  // cycle of the last failed read-back
  logic [31:0] ring_last[DIES];
  logic [DATA_W:0] sent_log[DIES][$];  // {whole, frame} decoded from the die's own pull
  int sent_cycle[DIES][$];  // its start, in cycles of the die's clock
  real sent_ns[DIES][$];
  bit ring_forward;
  logic [31:0] ring_pend[DIES][$];

  real req_ns[DIES];  // last request rise
  real pos_ns[DIES];  // last rising clock edge
  real fall_ns[DIES];
  bit end_armed;
  int end_state[DIES];  // 1 delivered, 2 discarded

  int errors;
  int checks;
  int seed;
  int tag;

  tb_link_line #(
      .DIES    (DIES),
      .DELAY_NS(DELAY_NS),
      .SELF_NS (SELF_NS)
  ) u_line (
      .pull(pull),
      .line(line)
  );

  kvr_link_bus_checker #(
      .DIES(DIES)
  ) u_bus_checker (
      .clk    (clk[0]),
      .rst_n  (&rst_n),
      .sending(sending),
      .probing(probing)
  );

  // Inertial delay, because ROUT never pulses shorter than the line delay
  for (genvar i = 0; i < DIES; i++) begin : g_ring
    wire hop;
    assign #(DELAY_PS / 1000.0) hop = rout[i];
    assign rin[(i+1)%DIES] = rin_force[(i+1)%DIES] ? rin_level[(i+1)%DIES] : (hop !== 1'b0);
  end

  // ONE DIE
  for (genvar d = 0; d < DIES; d++) begin : g_die
    logic clk_d;
    wire  data_sync;
    wire  rin_sync;
    wire  link_start = u_link.link_start;

    initial begin
      clk_d = 1'b0;
      wait (clocks_ready);
      #(phase_ns[d]);
      forever #(half_ns[d]) clk_d = ~clk_d;
    end
    assign clk[d]  = clk_d;
    assign pull[d] = die_pull[d] && !cut[d];

    kvr_sync #(
        .RESET_VALUE(1'b1)
    ) u_data_sync (
        .clk     (clk_d),
        .rst_n   (rst_n[d]),
        .sync_d_i(line[d] || deaf[d]),
        .sync_q_o(data_sync)
    );

    kvr_sync #(
        .RESET_VALUE(1'b1)
    ) u_rin_sync (
        .clk     (clk_d),
        .rst_n   (rst_n[d]),
        .sync_d_i(rin[d]),
        .sync_q_o(rin_sync)
    );

    kvr_link u_link (
        .clk(clk_d),
        .rst_n(rst_n[d]),
        .bit_cycles_i(8'(BIT_CYCLES)),
        .share_interval_i(share_interval),
        .enum_run_i(run[d]),
        .data_sync_i(data_sync),
        .data_pull_o(die_pull[d]),
        .tx_req_i(req[d]),
        .tx_type_i({
          frame[d][3][35:32], frame[d][2][35:32], frame[d][1][35:32], frame[d][0][35:32]
        }),
        .tx_id_i({frame[d][3][31:24], frame[d][2][31:24], frame[d][1][31:24], frame[d][0][31:24]}),
        .tx_payload_i({frame[d][3][23:0], frame[d][2][23:0], frame[d][1][23:0], frame[d][0][23:0]}),
        .tx_done_o(done[d]),
        .rx_valid_o(rx_valid[d]),
        .rx_type_o(rx_frame[d][35:32]),
        .rx_id_o(rx_frame[d][31:24]),
        .rx_payload_o(rx_frame[d][23:0]),
        .rx_own_o(rx_own[d]),
        .link_bus_idle_o(bus_idle[d]),
        .link_bus_active_o(bus_active[d]),
        .link_retry_event_o(retry_event[d]),
        .link_flag_event_o(flag_event[d]),
        .link_own_fail_o(own_fail[d]),
        .rin_sync_i(rin_sync),
        .rout_o(rout[d]),
        .ring_toggle_i(ring_toggle[d]),
        .ring_tx_req_i(ring_req[d]),
        .ring_tx_id_i(ring_data[d][31:24]),
        .ring_tx_payload_i(ring_data[d][23:0]),
        .ring_tx_done_o(ring_done[d]),
        .ring_rx_valid_o(ring_valid[d]),
        .ring_rx_id_o(ring_rx[d][31:24]),
        .ring_rx_payload_o(ring_rx[d][23:0])
    );

    // REQUESTER OF ONE PORT
    // Requesters and monitors work on the falling edge to stay clear of the
    // link's own edge.
    task automatic requester(input int p);
      forever begin
        @(negedge clk_d);
        if (!rst_n[d]) begin
          if (req[d][p]) void'(pend[d][p].pop_front());
          req[d][p] = 1'b0;
        end else if (req[d][p]) begin
          if (done[d][p]) begin
            req[d][p] = 1'b0;
            done_log.push_back(frame[d][p]);
            void'(pend[d][p].pop_front());
          end else if (withdraw_now[d][p] || (withdraw_on_rx[d][p] && rx_valid[d])) begin
            req[d][p] = 1'b0;
            withdrawn_log.push_back(frame[d][p]);
            withdraw_now[d][p] = 1'b0;
            void'(pend[d][p].pop_front());
          end
        end else if (pend[d][p].size() > 0) begin
          // the frame is set up a cycle ahead of the request
          frame[d][p] = pend[d][p][0];
          @(negedge clk_d);
          if (rst_n[d]) begin
            req[d][p] = 1'b1;
            req_ns[d] = $realtime;
          end
        end
      end
    endtask

    // RING AGENT
    task automatic ring_agent();
      forever begin
        @(negedge clk_d);
        if (ring_valid[d]) begin
          ring_count[d]++;
          ring_last[d] = ring_rx[d];
          if (ring_forward && (d != 0)) ring_pend[d].push_back(ring_rx[d] + 1);
        end
        if (!rst_n[d]) begin
          ring_req[d] = 1'b0;
        end else if (ring_req[d]) begin
          if (ring_done[d]) begin
            ring_req[d] = 1'b0;
            void'(ring_pend[d].pop_front());
          end
        end else if (ring_pend[d].size() > 0) begin
          ring_data[d] = ring_pend[d][0];
          ring_req[d]  = 1'b1;
        end
      end
    endtask

    // MONITOR
    task automatic monitor();
      forever begin
        @(negedge clk_d);
        cycles[d]++;
        if (rst_n[d]) begin
          if (rx_valid[d]) rx_log[d].push_back({rx_own[d], rx_frame[d]});
          if (retry_event[d]) retry_count[d]++;
          if (flag_event[d]) flag_count[d]++;
          if (own_fail[d]) begin
            fail_count[d]++;
            fail_cycle[d] = cycles[d];
          end
          if (link_start) begin
            start_count[d]++;
            start_cycle[d] = cycles[d];
          end
          if (end_armed && end_state[d] == 0) begin
            if (rx_valid[d]) end_state[d] = 1;
            else if (flag_event[d]) end_state[d] = 2;
          end
        end
      end
    endtask

    // PULL DECODER
    // Reads every frame start of this die from its own pull, which is low
    // for the first half of a 0 and the second half of a 1. A frame cut short
    // by a lost arbitration, and an error flag, decode as not whole.
    task automatic pull_decoder();
      int count = 0;
      int released = 0;
      forever begin
        @(negedge clk_d);
        count++;
        if (rst_n[d] && die_pull[d] && released >= 2 * BIT_CYCLES) begin
          logic [DATA_W:0] first = '0;
          logic [DATA_W:0] second = '0;
          sent_cycle[d].push_back(count);
          sent_ns[d].push_back($realtime);
          for (int t = 0; t < (DATA_W + 1) * BIT_CYCLES; t++) begin
            if (t % BIT_CYCLES == HALF / 2) first[DATA_W-t/BIT_CYCLES] = die_pull[d];
            if (t % BIT_CYCLES == HALF + (BIT_CYCLES - HALF) / 2)
              second[DATA_W-t/BIT_CYCLES] = die_pull[d];
            if (t + 1 < (DATA_W + 1) * BIT_CYCLES) begin
              @(negedge clk_d);
              count++;
            end
          end
          sent_log[d].push_back({(first ^ second) == '1 && first[DATA_W], ~first[DATA_W-1:0]});
          released = 0;
        end
        released = die_pull[d] ? 0 : released + 1;
      end
    endtask

    always @(posedge clk_d) pos_ns[d] = $realtime;
    always @(negedge line[d]) if (fall_ns[d] < 0.0) fall_ns[d] = $realtime;

    // At most one die is still sending once the arbitration field is over,
    // unless every one of them sends a probe. A die whose pull is cut reaches
    // nobody, and dies whose inputs read high cannot arbitrate, so they are
    // left out.
    assign sending[d] = u_link.u_tx.tx_busy_q && (u_link.u_tx.tx_bit_q > ARB_LAST_BIT) && !cut[d] &&
        !deaf[d];
    assign probing[d] = u_link.link_pending_q && u_link.link_probe_q;

    initial begin
      req[d] = '0;
      ring_req[d] = 1'b0;
      ring_data[d] = '0;
      for (int p = 0; p < PORTS; p++) frame[d][p] = '0;
      wait (clocks_ready);
      fork
        requester(0);
        requester(1);
        requester(2);
        requester(3);
        ring_agent();
        monitor();
        pull_decoder();
      join_none
    end
  end

  // REFERENCE
  function automatic logic [7:0] crc8(input logic [DATA_W-1:0] data);
    logic [7:0] crc = 8'hff;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      logic feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  function automatic logic [DATA_W-1:0] new_frame(input int die, input logic [3:0] ftype,
                                                  input logic [7:0] id, input logic [11:0] high);
    logic [DATA_W-1:0] f;
    tag++;
    f = {ftype, id, high, 12'(tag)};
    sender[f] = die;
    return f;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  task automatic send(input int die, input int port, input logic [DATA_W-1:0] f);
    pend[die][port].push_back(f);
  endtask

  function automatic real bit_ns(input int die);
    return 2.0 * half_ns[die] * BIT_CYCLES;
  endfunction

  // Wait until no request is left and every live die sees an idle bus.
  task automatic wait_quiet(input logic [DIES-1:0] live);
    int stable = 0;
    int limit = 0;
    while (stable < 8 * BIT_CYCLES) begin
      bit busy = 1'b0;
      @(posedge clk[0]);
      limit++;
      for (int d = 0; d < DIES; d++) begin
        if (req[d] != 0) busy = 1'b1;
        for (int p = 0; p < PORTS; p++) if (pend[d][p].size() != 0) busy = 1'b1;
        if (live[d] && !bus_idle[d]) busy = 1'b1;
        if (ring_req[d] || ring_pend[d].size() != 0) busy = 1'b1;
      end
      stable = busy ? 0 : stable + 1;
      if (limit > 400 * 48 * BIT_CYCLES) begin
        fail("bus never went quiet");
        break;
      end
    end
  endtask

  // Every live die must have logged exactly the expected frames in order,
  // own at the sender only.
  task automatic check_logs(input string name, input logic [DATA_W-1:0] expected[$],
                            input logic [DIES-1:0] live);
    for (int d = 0; d < DIES; d++) begin
      if (!live[d]) begin
        rx_log[d].delete();
        continue;
      end
      checks++;
      if (rx_log[d].size() != expected.size()) begin
        fail($sformatf(
             "%s: die %0d delivered %0d frames, expected %0d",
             name,
             d,
             rx_log[d].size(),
             expected.size()
             ));
      end else begin
        for (int i = 0; i < expected.size(); i++) begin
          logic own = (sender.exists(expected[i]) && sender[expected[i]] == d);
          if (rx_log[d][i] != {own, expected[i]}) begin
            fail($sformatf(
                 "%s: die %0d frame %0d is %h, expected %h",
                 name,
                 d,
                 i,
                 rx_log[d][i],
                 {
                   own, expected[i]
                 }
                 ));
          end
        end
      end
      rx_log[d].delete();
    end
  endtask

  // One die's log alone, so that its own frames can differ from the others'
  task automatic check_die_log(input string name, input int d,
                               input logic [DATA_W-1:0] expected[$]);
    logic [DATA_W-1:0] others[$];
    for (int i = 0; i < rx_log[d].size(); i++) others.push_back(rx_log[d][i][DATA_W-1:0]);
    checks++;
    if (others != expected) begin
      fail($sformatf(
           "%s: die %0d delivered %0d frames, expected %0d",
           name,
           d,
           rx_log[d].size(),
           expected.size()
           ));
      for (int i = 0; i < rx_log[d].size(); i++) $display("  delivered %h", rx_log[d][i]);
    end else begin
      foreach (expected[i]) begin
        logic own = sender.exists(expected[i]) && sender[expected[i]] == d;
        if (rx_log[d][i][DATA_W] != own)
          fail($sformatf("%s: die %0d frame %0d own flag %b", name, d, i, rx_log[d][i][DATA_W]));
      end
    end
    rx_log[d].delete();
  endtask

  // PROBES
  // The wait of a cut-off die, from the end of its last frame to its probe
  function automatic int probe_wait_cycles(input int interval, input bit in_run = 1'b1);
    int wait_cycles = PROBE_BOUND_BITS * BIT_CYCLES;
    if (in_run && interval != 0 && interval * 64 < wait_cycles) wait_cycles = interval * 64;
    if (wait_cycles < PROBE_FLOOR_BITS * BIT_CYCLES) wait_cycles = PROBE_FLOOR_BITS * BIT_CYCLES;
    return wait_cycles;
  endfunction

  task automatic wait_sent(input string name, input int d, input int count, input int limit);
    int cycles_waited = 0;
    while (sent_log[d].size() < count && cycles_waited < limit) begin
      @(posedge clk[d]);
      cycles_waited++;
    end
    checks++;
    if (sent_log[d].size() < count)
      fail($sformatf("%s: die %0d sent %0d frames, expected %0d", name, d, sent_log[d].size(), count
           ));
  endtask

  task automatic wait_fail(input string name, input int d, input int count);
    int cycles_waited = 0;
    while (fail_count[d] < count && cycles_waited < 100 * BIT_CYCLES) begin
      @(posedge clk[d]);
      cycles_waited++;
    end
    checks++;
    if (fail_count[d] != count)
      fail($sformatf("%s: die %0d frame did not fail to read back", name, d));
  endtask

  // Frame k of die d is a whole probe that started one frame and one wait
  // after frame k - 1.
  task automatic check_probe(input string name, input int d, input int k, input int interval,
                             input bit in_run = 1'b1, input logic [DATA_W-1:0] probe_frame = PROBE);
    int expected = FRAME_BITS * BIT_CYCLES + probe_wait_cycles(interval, in_run);
    int spacing;
    checks += 2;
    if (k >= sent_log[d].size()) begin
      fail($sformatf("%s: die %0d has no frame %0d", name, d, k));
      return;
    end
    spacing = sent_cycle[d][k] - sent_cycle[d][k-1];
    if (sent_log[d][k] != {1'b1, probe_frame})
      fail($sformatf(
           "%s: die %0d frame %0d is %h, expected %h", name, d, k, sent_log[d][k], probe_frame));
    if (spacing < expected || spacing > expected + PROBE_LATENCY)
      fail($sformatf(
           "%s: die %0d probe %0d cycles after its last frame, expected %0d to %0d (interval %0d)",
           name,
           d,
           spacing,
           expected,
           expected + PROBE_LATENCY,
           interval
           ));
  endtask

  task automatic check_sent(input string name, input int d, input int k,
                            input logic [DATA_W:0] expected);
    checks++;
    if (k >= sent_log[d].size()) fail($sformatf("%s: die %0d has no frame %0d", name, d, k));
    else if (sent_log[d][k] != expected)
      fail($sformatf(
           "%s: die %0d frame %0d is %h, expected %h", name, d, k, sent_log[d][k], expected));
  endtask

  function automatic int sum(input int counts[DIES]);
    int total = 0;
    for (int d = 0; d < DIES; d++) total += counts[d];
    return total;
  endfunction

  // LINE DECODER
  // Samples die 0's pin in the middle of each half bit and checks the coding
  // and CRC against the reference.
  task automatic decode_line(input logic [DATA_W-1:0] f);
    logic [FRAME_BITS-1:0] bits = {1'b0, f, crc8(f)};
    real t_bit = bit_ns(0);
    @(negedge line[0]);
    #(t_bit / 4.0);
    for (int k = 0; k < FRAME_BITS + 3; k++) begin
      logic first = line[0];
      logic second;
      #(t_bit / 2.0);
      second = line[0];
      checks++;
      if (k < FRAME_BITS) begin
        if (first != bits[FRAME_BITS-1-k] || second != !bits[FRAME_BITS-1-k])
          fail($sformatf(
               "line bit %0d reads %b%b, expected %b", k, first, second, bits[FRAME_BITS-1-k]));
      end else if (!first || !second) begin
        fail($sformatf("line low in bit %0d after the CRC", k));
      end
      #(t_bit / 2.0);
    end
  endtask

  // SCENARIOS
  task automatic test_loopback();
    logic [DATA_W-1:0] a = new_frame(0, 4'd5, 8'h21, 12'h9c3);
    logic [DATA_W-1:0] b = new_frame(0, 4'd2, 8'h20, 12'h001);
    logic [DATA_W-1:0] expected[$];
    int done_before = done_log.size();
    $display("loopback");
    fork
      decode_line(a);
      send(0, 1, a);
    join
    send(0, 3, b);
    wait_quiet('1);
    expected = '{a, b};
    check_logs("loopback", expected, '1);
    checks++;
    if (done_log.size() != done_before + 2) fail("loopback: done pulses missing");
  endtask

  task automatic test_arbitration(input int rounds);
    $display("arbitration, %0d rounds", rounds);
    for (int r = 0; r < rounds; r++) begin
      logic [DATA_W-1:0] expected[$];
      int flags_before = sum(flag_count);
      int retries_before = sum(retry_count);
      int n = (r == 0) ? DIES : $urandom_range(2, DIES);
      for (int d = 0; d < n; d++) begin
        logic [DATA_W-1:0] f;
        // Low types collide often, so the id and payload also decide rounds
        f = new_frame(d, 4'($urandom_range(0, 3)), 8'($urandom_range(0, 3)), 12'($urandom));
        expected.push_back(f);
        send(d, $urandom_range(0, PORTS - 1), f);
      end
      expected.sort();
      wait_quiet('1);
      check_logs($sformatf("arbitration round %0d", r), expected, '1);
      checks += 2;
      if (sum(flag_count) != flags_before) fail("arbitration: a frame was flagged");
      if (sum(retry_count) - retries_before < n - 1)
        fail($sformatf(
             "arbitration: %0d retries for %0d frames", sum(retry_count) - retries_before, n));
    end
  endtask

  task automatic test_crc_error();
    logic [DATA_W-1:0] f = new_frame(1, 4'd7, 8'h40, 12'h800);
    logic [DATA_W-1:0] expected[$];
    int flags_before[DIES] = flag_count;
    int retries_before = retry_count[1];
    int fails_before = fail_count[1];
    int victim = (DIES > 2) ? 2 : 0;
    real t_bit = bit_ns(victim);
    $display("CRC error at die %0d", victim);
    send(1, 2, f);
    // payload bit 23 is frame bit 13 and reads 1, so a dip at its sample
    // point reads 0 with both transitions in place
    @(negedge line[victim]);
    #(13 * t_bit + (SAMPLE - 2) * t_bit / BIT_CYCLES);
    u_line.glitch_one(victim, 4 * t_bit / BIT_CYCLES);
    wait_quiet('1);
    expected = '{f};
    check_logs("CRC error", expected, '1);
    for (int d = 0; d < DIES; d++) begin
      checks++;
      if (flag_count[d] != flags_before[d] + 1)
        fail($sformatf("CRC error: die %0d saw %0d flags", d, flag_count[d] - flags_before[d]));
    end
    checks++;
    if (retry_count[1] != retries_before + 1) fail("CRC error: sender did not retry once");
    checks++;
    if (fail_count[1] != fails_before + 1) fail("CRC error: sender did not fail a read-back once");
  endtask

  // Die 1's pull is cut. Its frame never reads back, and it receives die
  // 0's frames as another die's, never as its own, until the pull works.
  task automatic test_pull_cut();
    logic [DATA_W-1:0] mine = new_frame(1, 4'd12, 8'h20, 12'h000);
    logic [DATA_W-1:0] other[$];
    logic [DATA_W-1:0] expected[$];
    int fails_before[DIES] = fail_count;
    $display("pull of die 1 cut");
    cut[1] = 1'b1;
    send(1, 2, mine);
    for (int i = 0; i < 3; i++) begin
      logic [DATA_W-1:0] f = new_frame(0, 4'd12, 8'h40, 12'($urandom));
      other.push_back(f);
      #(($urandom_range(20, 60) * BIT_CYCLES) * PERIOD_NS);
      send(0, 2, f);
    end
    // die 1 retries once the line is idle and finds no start bit of its own
    while (req[0] != 0 || pend[0][2].size() != 0) @(posedge clk[0]);
    #(60 * bit_ns(0));
    checks += 2;
    if (fail_count[1] == fails_before[1]) fail("pull cut: no failed read-back at die 1");
    if (fail_count[0] != fails_before[0]) fail("pull cut: die 0 failed a read-back");
    cut[1] = 1'b0;
    // its last frame found no start bit, so it waits for a frame of another die
    other.push_back(new_frame(0, 4'd12, 8'h40, 12'($urandom)));
    send(0, 2, other[3]);
    wait_quiet('1);
    expected = other;
    expected.push_back(mine);
    check_logs("pull cut", expected, '1);
  endtask

  // Die 1 reads its DATA input high while its pull still works. Its frame goes
  // out once and never reads back. From then on it leaves the line to the
  // others and sends only probes, which no die delivers. Its input returns,
  // and the start fall of another die's frame releases the held frame.
  task automatic test_deaf();
    logic [DATA_W-1:0] mine = new_frame(1, 4'd12, 8'h20, 12'h0d0);
    logic [DATA_W-1:0] other[$];
    logic [DATA_W-1:0] expected[$];
    logic [DIES-1:0] live = ~(DIES'(1) << 1);
    int fails_before = fail_count[1];
    int retries_before = retry_count[1];
    int done_before = done_log.size();
    int first = sent_log[1].size();
    int probe_cycles = FRAME_BITS * BIT_CYCLES + probe_wait_cycles(share_interval);
    $display("DATA input of die 1 reads high");
    deaf[1] = 1'b1;
    send(1, 3, mine);
    wait_fail("deaf", 1, fails_before + 1);

    // the other dies keep the line, inside the first wait
    for (int i = 0; i < 3; i++) begin
      logic [DATA_W-1:0] f = new_frame(0, 4'd12, 8'h40, 12'($urandom));
      other.push_back(f);
      #(($urandom_range(5, 30) * BIT_CYCLES) * PERIOD_NS);
      send(0, 2, f);
    end
    wait_sent("deaf", 1, first + 4, 4 * probe_cycles + 200 * BIT_CYCLES);
    #(12 * bit_ns(1));
    check_sent("deaf", 1, first, {1'b1, mine});
    for (int k = first + 1; k <= first + 3; k++) check_probe("deaf", 1, k, share_interval);
    checks += 3;
    if (sent_log[1].size() != first + 4)
      fail($sformatf("deaf: die 1 sent %0d frames, expected %0d", sent_log[1].size(), first + 4));
    if (fail_count[1] != fails_before + 1 || retry_count[1] != retries_before + 1)
      fail($sformatf(
           "deaf: die 1 counted %0d failed read-backs and %0d retries, expected 1 each",
           fail_count[1] - fails_before,
           retry_count[1] - retries_before
           ));
    if (done_log.size() != done_before + 3) fail("deaf: done pulses other than die 0's frames");
    expected = {};
    check_die_log("deaf", 1, expected);
    expected = {mine};
    foreach (other[i]) expected.push_back(other[i]);
    check_logs("deaf", expected, live);

    // the input returns in the wait, and another die's start fall ends it
    deaf[1] = 1'b0;
    other   = {new_frame(0, 4'd12, 8'h40, 12'($urandom))};
    send(0, 2, other[0]);
    wait_quiet('1);
    check_sent("deaf repaired", 1, first + 4, {1'b1, mine});
    checks++;
    if (sent_log[1].size() != first + 5)
      fail($sformatf(
           "deaf repaired: die 1 sent %0d frames, expected %0d", sent_log[1].size(), first + 5));
    expected = {other[0], mine};
    check_logs("deaf repaired", expected, '1);
  endtask

  // A probe that die 1 reads back ends its wait. Its held frame starts at the
  // next free bus, four bit times after the probe's error window began.
  task automatic test_probe_release();
    localparam int RELEASE_SLACK = 8;  // synchronizer and start stamp of the own probe
    logic [DATA_W-1:0] mine = new_frame(1, 4'd12, 8'h20, 12'h0e0);
    logic [DATA_W-1:0] expected[$];
    int fails_before = fail_count[1];
    int retries_before = retry_count[1];
    int done_before = done_log.size();
    int first = sent_log[1].size();
    int gap;
    $display("probe read back");
    deaf[1] = 1'b1;
    send(1, 3, mine);
    wait_fail("probe read back", 1, fails_before + 1);
    #(20 * bit_ns(1));
    deaf[1] = 1'b0;
    wait_quiet('1);
    check_sent("probe read back", 1, first, {1'b1, mine});
    check_probe("probe read back", 1, first + 1, share_interval);
    check_sent("probe read back", 1, first + 2, {1'b1, mine});
    checks += 3;
    if (sent_log[1].size() != first + 3)
      fail($sformatf(
           "probe read back: die 1 sent %0d frames, expected %0d", sent_log[1].size(), first + 3));
    if (sent_log[1].size() >= first + 3) begin
      gap = sent_cycle[1][first+2] - sent_cycle[1][first+1];
      if (gap < (FRAME_BITS + 4) * BIT_CYCLES || gap > (FRAME_BITS + 4) * BIT_CYCLES + RELEASE_SLACK)
        fail($sformatf(
             "probe read back: held frame %0d cycles after the probe, expected %0d",
             gap,
             (FRAME_BITS + 4) * BIT_CYCLES
             ));
    end
    if (fail_count[1] != fails_before + 1 || retry_count[1] != retries_before + 1 ||
        done_log.size() != done_before + 1)
      fail($sformatf(
           "probe read back: die 1 counted %0d failed read-backs, %0d retries, %0d done",
           fail_count[1] - fails_before,
           retry_count[1] - retries_before,
           done_log.size() - done_before
           ));
    expected = {mine};
    check_die_log("probe read back", 1, expected);
    expected = {mine, mine};
    check_logs("probe read back", expected, ~(DIES'(1) << 1));
  endtask

  // Every die's input reads high while dies 1 and 2, on equal clocks, send
  // together. Both are cut off, the inputs return in the wait, and their
  // probes start together as one frame, which both read back.
  task automatic test_probe_together();
    logic [DATA_W-1:0] a = new_frame(1, 4'd12, 8'h20, 12'h0a0);
    logic [DATA_W-1:0] b = new_frame(2, 4'd12, 8'h40, 12'h0b0);
    logic [DATA_W-1:0] expected[$];
    int first[DIES];
    int fails_before[DIES] = fail_count;
    real saved = half_ns[2];
    $display("probes of two dies together");
    half_ns[2] = half_ns[1];
    for (int d = 0; d < DIES; d++) first[d] = sent_log[d].size();
    deaf = '1;
    send(1, 3, a);
    send(2, 3, b);
    wait_fail("probes together", 1, fails_before[1] + 1);
    wait_fail("probes together", 2, fails_before[2] + 1);
    #(20 * bit_ns(1));
    deaf = '0;
    wait_quiet('1);
    half_ns[2] = saved;

    // b loses arbitration to a once after the probe
    check_sent("probes together", 1, first[1], {1'b1, a});
    check_probe("probes together", 1, first[1] + 1, share_interval);
    check_sent("probes together", 1, first[1] + 2, {1'b1, a});
    check_sent("probes together", 2, first[2], {1'b1, b});
    check_probe("probes together", 2, first[2] + 1, share_interval);
    check_sent("probes together", 2, first[2] + 3, {1'b1, b});
    checks += 2;
    if (sent_ns[1].size() > first[1] + 1 && sent_ns[2].size() > first[2] + 1 &&
        (sent_ns[1][first[1]+1] - sent_ns[2][first[2]+1] > DELAY_NS ||
         sent_ns[2][first[2]+1] - sent_ns[1][first[1]+1] > DELAY_NS))
      fail($sformatf(
           "probes together: probes %0.3f ns apart", sent_ns[1][first[1]+1] - sent_ns[2][first[2]+1]
           ));
    for (int d = 1; d <= 2; d++)
      if (fail_count[d] != fails_before[d] + 1)
        fail($sformatf(
             "probes together: die %0d counted %0d failed read-backs",
             d,
             fail_count[d] - fails_before[d]
             ));
    expected = {a, b};
    check_logs("probes together", expected, '1);
  endtask

  // Die 1's input reads high, and the share interval changes as each of its
  // frames starts, so that every wait runs under one value: one where the
  // floor of 256 bit times rules, the reset value, a long interval and 0,
  // where the bound of 16,384 bit times rules. The last wait runs outside
  // RUN, where the bound rules whatever the interval.
  task automatic test_probe_wait();
    int intervals[5] = '{16, 128, 1024, 0, 128};
    bit in_run[5] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b0};
    logic [DATA_W-1:0] mine = new_frame(1, 4'd12, 8'h20, 12'h0f0);
    logic [DATA_W-1:0] expected[$];
    int first = sent_log[1].size();
    $display("probe wait");
    deaf[1] = 1'b1;
    share_interval = 16'(intervals[0]);
    send(1, 3, mine);
    for (int i = 0; i < 5; i++) begin
      int wait_cycles = probe_wait_cycles(intervals[i], in_run[i]);
      int limit = (FRAME_BITS + 200) * BIT_CYCLES + wait_cycles;
      // the value holds from the start of the frame that the wait follows
      while (sent_ns[1].size() < first + i + 1 && limit > 0) begin
        @(posedge clk[1]);
        limit--;
      end
      share_interval = 16'(intervals[i]);
      run[1] = in_run[i];
      wait_sent("probe wait", 1, first + i + 2, 2 * limit);
      check_probe("probe wait", 1, first + i + 1, intervals[i], in_run[i]);
    end
    check_sent("probe wait", 1, first, {1'b1, mine});
    expected = {};
    check_die_log("probe wait", 1, expected);
    expected = {mine};
    check_logs("probe wait", expected, ~(DIES'(1) << 1));

    // the input returns and the next probe releases the held frame
    #(12 * bit_ns(1));
    share_interval = 16'(SHARE_INTERVAL);
    run[1] = 1'b1;
    deaf[1] = 1'b0;
    wait_quiet('1);
    expected = {mine};
    check_die_log("probe wait repaired", 1, expected);
    check_logs("probe wait repaired", expected, ~(DIES'(1) << 1));
  endtask

  // Die 1's input reads high while a protection frame is pending. The frame
  // goes out in place of each probe, as a normal frame that fails to read
  // back. Once the input returns, it is read back and the held frame
  // follows.
  task automatic test_probe_fault();
    logic [DATA_W-1:0] mine = new_frame(1, 4'd12, 8'h20, 12'h0c0);
    logic [DATA_W-1:0] fault = new_frame(1, 4'd0, 8'h20, 12'h100);
    logic [DATA_W-1:0] expected[$];
    int fails_before = fail_count[1];
    int retries_before = retry_count[1];
    int done_before = done_log.size();
    int first = sent_log[1].size();
    int wait_cycles = probe_wait_cycles(share_interval);
    int limit = 2 * (FRAME_BITS * BIT_CYCLES + wait_cycles) + 200 * BIT_CYCLES;
    $display("protection frame in place of the probe");
    deaf[1] = 1'b1;
    send(1, 3, mine);
    wait_fail("protection frame", 1, fails_before + 1);
    send(1, 0, fault);
    wait_sent("protection frame", 1, first + 3, limit);
    #(12 * bit_ns(1));
    deaf[1] = 1'b0;
    wait_quiet('1);
    check_sent("protection frame", 1, first, {1'b1, mine});
    for (int k = first + 1; k <= first + 3; k++)
      check_probe("protection frame", 1, k, share_interval, 1'b1, fault);
    check_sent("protection frame", 1, first + 4, {1'b1, mine});
    checks += 2;
    if (sent_log[1].size() != first + 5)
      fail($sformatf(
           "protection frame: die 1 sent %0d frames, expected %0d", sent_log[1].size(), first + 5));
    if (fail_count[1] != fails_before + 3 || retry_count[1] != retries_before + 3 ||
        done_log.size() != done_before + 2)
      fail($sformatf(
           "protection frame: die 1 counted %0d failed read-backs, %0d retries, %0d done",
           fail_count[1] - fails_before,
           retry_count[1] - retries_before,
           done_log.size() - done_before
           ));
    expected = {fault, mine};
    check_die_log("protection frame", 1, expected);
    expected = {mine, fault, fault, fault, mine};
    check_logs("protection frame", expected, ~(DIES'(1) << 1));
  endtask

  task automatic test_code_violation();
    logic [DATA_W-1:0] f = new_frame(0, 4'd12, 8'h00, 12'h5a5);
    logic [DATA_W-1:0] expected[$];
    int flags_before[DIES] = flag_count;
    real t_bit = bit_ns(0);
    $display("code violation");
    send(0, 0, f);
    @(negedge line[0]);
    #(20.3 * t_bit);
    u_line.glitch_all(1.5 * t_bit);
    wait_quiet('1);
    expected = '{f};
    check_logs("code violation", expected, '1);
    for (int d = 0; d < DIES; d++) begin
      checks++;
      if (flag_count[d] != flags_before[d] + 1)
        fail($sformatf("code violation: die %0d saw %0d flags", d, flag_count[d] - flags_before[d]
             ));
    end
  endtask

  task automatic test_window_glitch();
    logic [DATA_W-1:0] f = new_frame(DIES - 1, 4'd4, 8'h60, 12'h3c3);
    logic [DATA_W-1:0] expected[$];
    int flags_before = sum(flag_count);
    real t_bit = bit_ns(0);
    $display("short glitches in the error window");
    send(DIES - 1, 0, f);
    @(negedge line[0]);
    #(45.4 * t_bit);
    u_line.glitch_all(3 * t_bit / BIT_CYCLES);
    #(0.5 * t_bit);
    u_line.glitch_one(0, 0.5 * t_bit);
    wait_quiet('1);
    expected = '{f};
    check_logs("window glitch", expected, '1);
    checks++;
    if (sum(flag_count) != flags_before) fail("window glitch: counted as a flag");
  endtask

  task automatic test_withdraw();
    logic [DATA_W-1:0] busy = new_frame(0, 4'd14, 8'h01, 12'h111);
    logic [DATA_W-1:0] early = new_frame(1, 4'd1, 8'h02, 12'h222);
    logic [DATA_W-1:0] winner = new_frame(0, 4'd3, 8'h00, 12'h333);
    logic [DATA_W-1:0] loser = new_frame(DIES - 1, 4'd3, 8'h07, 12'h444);
    logic [DATA_W-1:0] late = new_frame(1, 4'd9, 8'h03, 12'h555);
    logic [DATA_W-1:0] expected[$];
    int done_before;
    real t_bit = bit_ns(0);
    $display("withdraw");

    // before the start, while another frame holds the bus
    send(0, 3, busy);
    @(posedge bus_active[1]);
    send(1, 2, early);
    #(10 * t_bit);
    withdraw_now[1][2] = 1'b1;
    wait_quiet('1);
    expected = '{busy};
    check_logs("withdraw before start", expected, '1);

    // on the delivery of the frame that beat it
    withdraw_on_rx[DIES-1][1] = 1'b1;
    send(0, 0, winner);
    send(DIES - 1, 1, loser);
    wait_quiet('1);
    withdraw_on_rx[DIES-1][1] = 1'b0;
    expected = '{winner};
    check_logs("withdraw on delivery", expected, '1);

    // on the line: finished and delivered, no done and no retry
    done_before = done_log.size();
    send(1, 1, late);
    @(negedge line[1]);
    #(10 * t_bit);
    withdraw_now[1][1] = 1'b1;
    wait_quiet('1);
    expected = '{late};
    check_logs("withdraw on the line", expected, '1);
    checks++;
    if (done_log.size() != done_before) fail("withdraw on the line: done pulsed");
  endtask

  task automatic test_ring();
    logic [31:0] token = {8'ha5, 24'h310000};
    int count_before = ring_count[0];
    $display("ring token loop");
    ring_forward = 1'b1;
    ring_pend[0].push_back(token);
    wait_quiet('1);
    ring_forward = 1'b0;
    checks++;
    if (ring_count[0] != count_before + 1 || ring_last[0] != token + DIES - 1)
      fail($sformatf("ring: token back as %h, expected %h", ring_last[0], token + DIES - 1));

    // ROUT toggles at the stated half period and the next die takes no frame
    $display("ROUT toggle");
    count_before   = ring_count[1%DIES];
    ring_toggle[0] = 1'b1;
    begin
      int   last = -1;
      int   cycle = 0;
      int   edges = 0;
      logic level = rout[0];
      repeat (20 * 64) begin
        @(posedge clk[0]);
        cycle++;
        if (rout[0] != level) begin
          level = rout[0];
          if (last >= 0) begin
            checks++;
            if (cycle - last != 64) fail($sformatf("ROUT toggled after %0d cycles", cycle - last));
          end
          last = cycle;
          edges++;
        end
      end
      checks++;
      if (edges < 15) fail($sformatf("ROUT toggled %0d times", edges));
    end
    // a token while toggling stops the toggle and still arrives
    ring_pend[0].push_back(token);
    wait_quiet('1);
    checks++;
    if (ring_count[1%DIES] != count_before + 1) fail("ring: token lost behind the toggle");
    ring_toggle[0] = 1'b0;
    repeat (200) @(posedge clk[0]);
    checks++;
    if (rout[0] !== 1'b1) fail("ROUT not high after the toggle stopped");
  endtask

  // RIN of the next die toggles as a listening predecessor's ROUT does, and
  // the die leaves reset meanwhile, so its receiver has never seen an idle
  // ring. RIN then stays high for exactly 3 bit times before a token starts.
  task automatic test_ring_after_toggle();
    int t = 1 % DIES;
    logic [31:0] token = {8'h5a, 24'h21c3e5};
    logic [DATA_W-1:0] f = {4'd0, token};
    logic [FRAME_BITS-1:0] bits = {1'b0, f, crc8(f)};
    int count_before = ring_count[t];
    $display("ring token after %0d cycles of high RIN", 3 * BIT_CYCLES);
    @(negedge clk[t]);
    rin_level[t] = 1'b0;
    rin_force[t] = 1'b1;
    for (int k = 0; k < 10; k++) begin
      if (k == 2) rst_n[t] = 1'b0;
      if (k == 3) rst_n[t] = 1'b1;
      repeat (64) @(negedge clk[t]);
      rin_level[t] = !rin_level[t];
    end
    repeat (64) @(negedge clk[t]);
    rin_level[t] = 1'b1;
    repeat (3 * BIT_CYCLES) @(negedge clk[t]);
    for (int k = FRAME_BITS - 1; k >= 0; k--) begin
      rin_level[t] = bits[k];
      repeat (HALF) @(negedge clk[t]);
      rin_level[t] = !bits[k];
      repeat (BIT_CYCLES - HALF) @(negedge clk[t]);
    end
    rin_level[t] = 1'b1;
    repeat (4 * BIT_CYCLES) @(negedge clk[t]);
    rin_force[t] = 1'b0;
    checks++;
    if (ring_count[t] != count_before + 1 || ring_last[t] != token)
      fail($sformatf(
           "ring after toggle: die %0d took %0d tokens, last %h, expected %h",
           t,
           ring_count[t] - count_before,
           ring_last[t],
           token
           ));
    wait_quiet('1);
  endtask

  task automatic reset_die(input int die, input real hold_ns);
    rst_n[die] = 1'b0;
    #(hold_ns);
    checks++;
    if (rout[die] !== 1'b1 || pull[die] !== 1'b0) fail("lines not released in reset");
    rst_n[die] = 1'b1;
  endtask

  task automatic test_reset();
    logic [DATA_W-1:0] cut = new_frame(1, 4'd8, 8'h20, 12'h777);
    logic [DATA_W-1:0] after = new_frame(1, 4'd8, 8'h20, 12'h778);
    logic [DATA_W-1:0] missed = new_frame(0, 4'd6, 8'h00, 12'h999);
    logic [DATA_W-1:0] expected[$];
    int flags_before[DIES] = flag_count;
    int wait_cycles = 0;
    real t_bit = bit_ns(1);
    $display("reset of a sender mid-frame");
    send(1, 0, cut);
    @(negedge line[1]);
    #(20.5 * t_bit);
    reset_die(1, 30.0);
    while (!bus_idle[1]) begin
      @(posedge clk[1]);
      wait_cycles++;
    end
    checks++;
    if (wait_cycles < 3 * BIT_CYCLES) fail($sformatf("idle %0d cycles after reset", wait_cycles));
    wait_quiet('1);
    expected = {};
    check_logs("sender reset", expected, '1);
    for (int d = 0; d < DIES; d++) begin
      if (d == 1) continue;
      checks++;
      if (flag_count[d] != flags_before[d] + 1)
        fail($sformatf("sender reset: die %0d saw %0d flags", d, flag_count[d] - flags_before[d]));
    end
    send(1, 0, after);
    wait_quiet('1);
    expected = '{after};
    check_logs("after reset", expected, '1);

    if (DIES > 2) begin
      $display("reset of a receiver mid-frame");
      send(0, 1, missed);
      @(negedge line[0]);
      #(30.2 * t_bit);
      reset_die(2, 40.0);
      wait_quiet('1);
      expected = '{missed};
      check_logs("receiver reset", expected, ~(DIES'(1) << 2));
    end
  endtask

  task automatic test_random(input int frames);
    logic [DATA_W-1:0] sent[$];
    logic [DATA_W:0] reference[$];
    int done_before = done_log.size();
    int withdrawn_before = withdrawn_log.size();
    bit in_log[logic [DATA_W-1:0]];
    $display("random traffic, %0d frames", frames);
    for (int i = 0; i < frames; i++) begin
      int d = $urandom_range(0, DIES - 1);
      int p = $urandom_range(0, PORTS - 1);
      logic [DATA_W-1:0] f = new_frame(d, 4'($urandom_range(0, 14)), 8'($urandom), 12'($urandom));
      send(d, p, f);
      sent.push_back(f);
      if ($urandom_range(0, 9) == 0) begin
        fork
          automatic int wd = d;
          automatic int wp = p;
          begin
            #($urandom_range(0, 60) * bit_ns(0));
            if (pend[wd][wp].size() != 0) withdraw_now[wd][wp] = 1'b1;
          end
        join_none
      end
      #($urandom_range(0, 50) * bit_ns(0));
    end
    #(100 * bit_ns(0));
    wait_quiet('1);

    // all dies agree, every frame delivered once unless withdrawn
    reference = rx_log[0];
    foreach (reference[i]) begin
      if (in_log.exists(reference[i][DATA_W-1:0])) fail("random: frame delivered twice");
      in_log[reference[i][DATA_W-1:0]] = 1'b1;
    end
    foreach (sent[i]) begin
      bit was_withdrawn = 1'b0;
      for (int w = withdrawn_before; w < withdrawn_log.size(); w++)
      if (withdrawn_log[w] == sent[i]) was_withdrawn = 1'b1;
      checks++;
      if (!was_withdrawn && !in_log.exists(sent[i])) fail($sformatf("random: %h lost", sent[i]));
    end
    begin
      logic [DATA_W-1:0] expected[$];
      foreach (reference[i]) expected.push_back(reference[i][DATA_W-1:0]);
      check_logs("random", expected, '1);
    end
    checks++;
    if (done_log.size() - done_before + withdrawn_log.size() - withdrawn_before != frames)
      fail($sformatf(
           "random: %0d done and %0d withdrawn of %0d",
           done_log.size() - done_before,
           withdrawn_log.size() - withdrawn_before,
           frames
           ));
  endtask

  // START SKEW
  // Requests reach the dies of a round at random times on an idle bus. A die
  // whose start edge comes before the first start's fall reaches its pin is a
  // contender, and the lowest contender wins. A later die either never starts
  // or withdraws in its start bit. The rest follow from a common frame end,
  // lowest first. Starts within a picosecond of the bound may go either way.
  task automatic test_skew(input int rounds, input real max_skew_ns);
    int contenders_seen = 0;
    int late_seen = 0;
    $display("start skew, %0d rounds up to %0.2f ns", rounds, max_skew_ns);
    for (int r = 0; r < rounds; r++) begin
      int dies[$];
      real skew[DIES];
      logic [DATA_W-1:0] fr[DIES];
      logic [DATA_W-1:0] rest[$];
      logic [DATA_W-1:0] sure_min;
      logic [DATA_W-1:0] any_min;
      logic [DATA_W-1:0] first;
      logic [DATA_W-1:0] expected[$];
      real first_edge;
      int n = (r == 0) ? DIES : $urandom_range(2, DIES);
      bit same = (r % 4 == 0);
      int flags_before = sum(flag_count);
      for (int d = 0; d < DIES; d++) dies.push_back(d);
      dies.shuffle();
      while (dies.size() > n) void'(dies.pop_back());

      wait_quiet('1);
      #($urandom_range(0, 999) * bit_ns(0) / 1000.0);
      foreach (dies[i]) begin
        int d = dies[i];
        fr[d] = new_frame(d, 4'($urandom_range(0, 3)), 8'($urandom_range(0, 3)), 12'($urandom));
        skew[d] = same ? 0.0 : $urandom_range(0, 10000) * max_skew_ns / 10000.0;
        req_ns[d] = -1.0;
      end
      foreach (dies[i]) begin
        fork
          automatic int d = dies[i];
          begin
            #(skew[d]);
            send(d, $urandom_range(0, PORTS - 1), fr[d]);
          end
        join_none
      end
      wait fork;
      wait_quiet('1);

      // reference
      first_edge = 1.0e30;
      foreach (dies[i]) begin
        int d = dies[i];
        if (req_ns[d] + half_ns[d] < first_edge) first_edge = req_ns[d] + half_ns[d];
      end
      sure_min = '1;
      any_min  = '1;
      foreach (dies[i]) begin
        int  d = dies[i];
        real lead = first_edge + DELAY_NS - (req_ns[d] + half_ns[d]);
        if (lead > TIE_NS) begin
          contenders_seen++;
          if (fr[d] < sure_min) sure_min = fr[d];
        end else begin
          late_seen++;
        end
        if (lead > -TIE_NS && fr[d] < any_min) any_min = fr[d];
      end
      first = (rx_log[0].size() > 0) ? rx_log[0][0][DATA_W-1:0] : '0;
      checks++;
      if (first != sure_min && first != any_min) begin
        fail($sformatf("skew round %0d: first frame %h, expected %h", r, first, sure_min));
        first = sure_min;
      end
      foreach (dies[i]) if (fr[dies[i]] != first) rest.push_back(fr[dies[i]]);
      rest.sort();
      expected.push_back(first);
      foreach (rest[i]) expected.push_back(rest[i]);
      check_logs($sformatf("skew round %0d", r), expected, '1);
      checks++;
      if (sum(flag_count) != flags_before)
        fail($sformatf("skew round %0d: a frame was flagged", r));
    end
    $display("start skew: %0d contenders and %0d later dies", contenders_seen, late_seen);
  endtask

  // ERROR WINDOW REFERENCE
  // Each die's window is found from the line at its pin as the spec times it.
  // The receiver takes the first rising edge after the last mid-bit fall as the
  // middle of that bit, and the window is the next 2 bit times of samples. A die
  // counts a flag at its B-th low sample in a row and then pulls from two cycles
  // later to the end of its window. Counts are repeated until no die changes.
  function automatic real next_edge(input int die, input real t, inout bit tie);
    real period = 2.0 * half_ns[die];
    real edge_ns = pos_ns[die] - $floor((pos_ns[die] - t) / period) * period;
    if (edge_ns - t < TIE_NS) begin
      if (edge_ns - t > -TIE_NS) tie = 1'b1;
      if (edge_ns <= t) edge_ns += period;
    end
    return edge_ns;
  endfunction

  function automatic bit low_at(input real s, input real from_ns, input real to_ns, inout bit tie);
    if ((s - from_ns < TIE_NS && s - from_ns > -TIE_NS) || (s - to_ns < TIE_NS && s - to_ns > -TIE_NS))
      tie = 1'b1;
    return (s > from_ns) && (s <= to_ns);
  endfunction

  task automatic window_reference(input logic [DATA_W-1:0] f, input int sender, input int pin,
                                  input real from_ns, input real to_ns, output bit counted[DIES],
                                  output bit tie);
    logic [FRAME_BITS-1:0] bits = {1'b0, f, crc8(f)};
    real t_sender = 2.0 * half_ns[sender];
    real start_ns[DIES];
    real count_ns[DIES];
    int last_one = 1;
    tie = 1'b0;
    for (int k = 1; k < FRAME_BITS; k++) if (bits[FRAME_BITS-1-k]) last_one = k;
    for (int d = 0; d < DIES; d++) begin
      real period = 2.0 * half_ns[d];
      real mid = fall_ns[d] + (last_one * BIT_CYCLES + HALF) * t_sender;
      start_ns[d] = next_edge(d, mid, tie) + ((WINDOW_BIT - last_one) * BIT_CYCLES - HALF) * period;
      counted[d] = 1'b0;
      count_ns[d] = 0.0;
    end
    for (int pass = 0; pass <= DIES; pass++) begin
      bit changed = 1'b0;
      for (int d = 0; d < DIES; d++) begin
        real period = 2.0 * half_ns[d];
        int  run = 0;
        if (counted[d]) continue;
        for (int k = 0; k < 2 * BIT_CYCLES; k++) begin
          real s = start_ns[d] + k * period;
          bit  low = (pin < 0 || pin == d) ? low_at(s, from_ns, to_ns, tie) : 1'b0;
          for (int e = 0; e < DIES; e++) begin
            real echo_period = 2.0 * half_ns[e];
            real delay = (e == d) ? SELF_NS : DELAY_NS;
            if (!counted[e]) continue;
            if (low_at(
                    s,
                    count_ns[e] + 2 * echo_period + delay,
                    start_ns[e] + (2 * BIT_CYCLES + 1) * echo_period + delay,
                    tie
                ))
              low = 1'b1;
          end
          run = low ? run + 1 : 0;
          if (run == BIT_CYCLES) begin
            counted[d] = 1'b1;
            count_ns[d] = s;
            changed = 1'b1;
            break;
          end
        end
      end
      if (!changed) break;
    end
  endtask

  // ERROR WINDOW GLITCHES
  int glitch_cases;
  int glitch_ties;
  int glitch_split;
  int glitch_none;
  int glitch_all_count;

  task automatic glitch_case(input int kind, input int sender, input real offset, input real width);
    logic [DATA_W-1:0] f = new_frame(
        sender, 4'($urandom_range(0, 14)), 8'($urandom), 12'($urandom)
    );
    int pin = (kind == 0) ? -1 : $urandom_range(0, DIES - 1);
    real t_sender = 2.0 * half_ns[sender];
    real from_ns;
    real to_ns;
    bit counted[DIES];
    bit tie;
    int discards = 0;
    for (int d = 0; d < DIES; d++) end_state[d] = 0;
    wait_quiet('1);
    for (int d = 0; d < DIES; d++) fall_ns[d] = -1.0;
    end_armed = 1'b1;
    send(sender, $urandom_range(0, PORTS - 1), f);
    for (int d = 0; d < DIES; d++) begin
      while (fall_ns[d] < 0.0) @(posedge clk[0]);
    end
    from_ns = fall_ns[sender] + WINDOW_BIT * BIT_CYCLES * t_sender + offset * t_sender;
    to_ns   = from_ns + width * t_sender;
    #(from_ns - $realtime);
    if (pin < 0) u_line.glitch_all(to_ns - from_ns);
    else u_line.glitch_one(pin, to_ns - from_ns);
    wait_quiet('1);
    end_armed = 1'b0;

    window_reference(f, sender, pin, from_ns, to_ns, counted, tie);
    glitch_cases++;
    for (int d = 0; d < DIES; d++) discards += counted[d];
    if (tie) glitch_ties++;
    else if (discards == 0) glitch_none++;
    else if (discards == DIES) glitch_all_count++;
    else glitch_split++;
    if (discards != 0 && discards != DIES && !tie)
      $display(
          "split: kind %0d pin %0d sender %0d offset %0.2f width %0.2f, %0d of %0d discard",
          kind,
          pin,
          sender,
          offset,
          width,
          discards,
          DIES
      );

    for (int d = 0; d < DIES; d++) begin
      int copies = 0;
      int expected_copies = ((end_state[d] == 1) ? 1 : 0) + ((end_state[sender] == 2) ? 1 : 0);
      checks++;
      if (end_state[d] == 0) begin
        fail($sformatf("glitch offset %0.2f width %0.2f: die %0d ended no frame", offset, width, d
             ));
      end else if (!tie && end_state[d] != (counted[d] ? 2 : 1)) begin
        fail($sformatf(
             "glitch kind %0d pin %0d offset %0.2f width %0.2f: die %0d %s, expected %s",
             kind,
             pin,
             offset,
             width,
             d,
             (end_state[d] == 2) ? "discarded" : "delivered",
             counted[d] ? "discard" : "delivery"
             ));
      end
      foreach (rx_log[d][i]) begin
        if (rx_log[d][i] == {(d == sender), f}) copies++;
        else fail($sformatf("glitch: die %0d delivered %h", d, rx_log[d][i]));
      end
      if (copies != expected_copies)
        fail($sformatf(
             "glitch: die %0d delivered %0d copies, expected %0d", d, copies, expected_copies));
      rx_log[d].delete();
    end
  endtask

  task automatic test_glitches();
    int widths[$];
    int last_offset = 2 * BIT_CYCLES + $ceil(DELAY_NS / PERIOD_NS) + 2;
    int n = 0;
    glitch_cases = 0;
    glitch_ties = 0;
    glitch_split = 0;
    glitch_none = 0;
    glitch_all_count = 0;
    if (GLITCH_ALL_WIDTHS != 0) begin
      for (int w = GLITCH_MIN; w <= GLITCH_MAX; w++) widths.push_back(w);
    end else begin
      widths = '{
          1,
          3,
          HALF,
          BIT_CYCLES - 2,
          BIT_CYCLES - 1,
          BIT_CYCLES,
          BIT_CYCLES + 1,
          BIT_CYCLES + 6,
          3 * HALF,
          2 * BIT_CYCLES
      };
    end
    $display("error window glitches, widths %0d to %0d, offsets -2 to %0d", widths[0],
             widths[widths.size()-1], last_offset);
    foreach (widths[i]) begin
      for (int o = -2; o <= last_offset; o += OFFSET_STEP) begin
        int  kind = (GLITCH_KIND == 2) ? (n % 2) : GLITCH_KIND;
        real fraction = $urandom_range(0, 999) / 1000.0;
        glitch_case(kind, n % DIES, o + fraction, widths[i] - 0.5 + fraction);
        n++;
      end
    end
    $display("glitch cases %0d: %0d delivered by all, %0d discarded by all, %0d split, %0d races",
             glitch_cases, glitch_none, glitch_all_count, glitch_split, glitch_ties);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    tag = 0;
    rst_n = '0;
    ring_toggle = '0;
    ring_forward = 1'b0;
    end_armed = 1'b0;
    share_interval = 16'(SHARE_INTERVAL);
    run = '1;
    for (int d = 0; d < DIES; d++) begin
      automatic
      int
      ppm = (PPM_MODE != 0) ? ((d % 2 == 0) ? 200 : -200) : $urandom_range(
          0, 400
      ) - 200;
      half_ns[d] = PERIOD_NS * (1.0 + ppm * 1.0e-6) / 2.0;
      phase_ns[d] = $urandom_range(0, 999) * PERIOD_NS / 1000.0;
      fall_ns[d] = 0.0;
      retry_count[d] = 0;
      flag_count[d] = 0;
      fail_count[d] = 0;
      cut[d] = 1'b0;
      deaf[d] = 1'b0;
      rin_force[d] = 1'b0;
      rin_level[d] = 1'b1;
      cycles[d] = 0;
      start_count[d] = 0;
      start_cycle[d] = 0;
      fail_cycle[d] = 0;
      ring_count[d] = 0;
      ring_last[d] = '0;
      for (int p = 0; p < PORTS; p++) begin
        withdraw_now[d][p]   = 1'b0;
        withdraw_on_rx[d][p] = 1'b0;
      end
      $display("die %0d clock %0d ppm", d, ppm);
    end
    $display("dies %0d, bit time %0d cycles, line delay %0d ps, seed %0d", DIES, BIT_CYCLES,
             DELAY_PS, seed);
    clocks_ready = 1'b1;
    #(20 * PERIOD_NS);
    for (int d = 0; d < DIES; d++) begin
      #($urandom_range(0, 2000) / 1000.0);
      rst_n[d] = 1'b1;
    end
    wait_quiet('1);

    if (TEST == 1) begin
      test_skew(SKEW_ROUNDS, DELAY_NS + 4 * PERIOD_NS);
    end else if (TEST == 2) begin
      test_glitches();
    end else if (TEST == 3) begin
      test_deaf();
      test_probe_release();
      test_probe_fault();
      if (DIES > 2) test_probe_together();
      test_ring_after_toggle();
    end else if (TEST == 4) begin
      test_probe_wait();
    end else begin
      test_loopback();
      test_arbitration(12);
      test_crc_error();
      test_code_violation();
      test_window_glitch();
      test_withdraw();
      test_pull_cut();
      test_deaf();
      test_ring();
      test_ring_after_toggle();
      test_reset();
      test_random(RANDOM_FRAMES);
    end

    $display("checks %0d, errors %0d, retries %0d, flags %0d", checks, errors, sum(retry_count),
             sum(flag_count));
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end


  initial begin
    #(WATCHDOG_NS);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
