`timescale 1ns / 1fs
module tb_enum #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8,
    parameter DUTS = 1,
    parameter TEST = 0
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"

  localparam P = PHASES_PER_DIE;
  localparam real PERIOD_NS = 2.352941;
  localparam FRAME_CYCLES = 1152;
  localparam RING_CYCLES = 1152;  // one token hop
  localparam TOGGLE_CYCLES = 64;
  localparam DPWM_PERIOD = 531;
  localparam LIMIT_CYCLES = 1500000;
  localparam SHARE_INTERVAL = 32768;

  // SCENARIOS
  localparam TEST_SINGLE = 0;
  localparam TEST_COMMON = 1;
  localparam TEST_STUCK_STARTER = 2;
  localparam TEST_STUCK_OTHER = 3;
  localparam TEST_RESET_MID = 4;
  localparam TEST_P1 = 5;
  localparam TEST_P2 = 6;
  localparam TEST_SINGLE_STUCK = 7;

  // STIMULUS
  logic [DUTS-1:0] rst_n;
  logic [DUTS-1:0] clk;
  logic [DUTS-1:0] enable;
  logic [DUTS-1:0][P-1:0] phase_en;
  logic [DUTS-1:0][P-1:0] share_absent;
  logic [DUTS-1:0][P-1:0] phase_fault;
  logic [DUTS-1:0] rin_stuck;
  logic [DUTS-1:0] rin_stuck_level;
  logic [DUTS-1:0][DUTS-1:0] lose;
  logic isense_noise;
  real period[DUTS];
  real offset[DUTS];
  int seq_delay[DUTS];
  int errors;
  int seed;

  // DUT SIGNALS
  logic [DUTS-1:0] tx_req;
  logic [DUTS-1:0][3:0] tx_type;
  logic [DUTS-1:0][7:0] tx_id;
  logic [DUTS-1:0][23:0] tx_payload;
  logic [DUTS-1:0] tx_done;
  logic [DUTS-1:0] rx_valid;
  logic [DUTS-1:0][3:0] rx_type;
  logic [DUTS-1:0][7:0] rx_id;
  logic [DUTS-1:0][23:0] rx_payload;
  logic [DUTS-1:0] rx_own;
  logic [DUTS-1:0] rin_sync;
  logic [DUTS-1:0] ring_toggle;
  logic [DUTS-1:0] ring_req;
  logic [DUTS-1:0][7:0] ring_id;
  logic [DUTS-1:0][23:0] ring_payload;
  logic [DUTS-1:0] ring_done;
  logic [DUTS-1:0] ring_rx_valid;
  logic [DUTS-1:0][7:0] ring_rx_id;
  logic [DUTS-1:0][23:0] ring_rx_payload;
  logic [DUTS-1:0] frame_start;
  logic [DUTS-1:0] frame_align;
  logic [DUTS-1:0] charge_start;
  logic [DUTS-1:0] seq_done;
  logic [DUTS-1:0][2:0] state;
  logic [DUTS-1:0][2:0] index;
  logic [DUTS-1:0] index_valid;
  logic [DUTS-1:0] leader;
  logic [DUTS-1:0][3:0] dies;
  logic [DUTS-1:0][5:0] phases;
  logic [DUTS-1:0][4:0] first_phase;
  logic [DUTS-1:0][P-1:0] live_mask;
  logic [DUTS-1:0][P-1:0] active_mask;
  logic [DUTS-1:0][15:0] frame_num;
  logic [DUTS-1:0] run;
  logic [DUTS-1:0] softstart;
  logic [DUTS-1:0][P*KVR_ISENSE_W-1:0] isense;
  logic [DUTS-1:0][P-1:0] isense_valid;
  int align_count[DUTS];
  int softstart_count[DUTS];
  int charge_count[DUTS];

  // REFERENCE CLOCK OF THE BUS MODEL
  logic bus_clk;
  initial begin
    bus_clk = 1'b0;
    forever #(PERIOD_NS / 2.0) bus_clk = ~bus_clk;
  end

  logic bus_idle;
  logic bus_active;
  logic [DUTS-1:0] active_seen;
  int delivered[DUTS];
  logic [3:0] last_type[DUTS];
  logic [7:0] last_id[DUTS];
  logic [23:0] last_payload[DUTS];
  logic last_own[DUTS];
  int done_count[2*DUTS];
  logic [DUTS-1:0] share_req;
  logic [DUTS-1:0][3:0] share_type;
  logic [DUTS-1:0][7:0] share_id;
  logic [DUTS-1:0][23:0] share_payload;
  int first_claim_sender;
  int frames_sent;

  tb_enum_bus #(
      .DUTS(DUTS),
      .FRAME_CYCLES(FRAME_CYCLES)
  ) u_bus (
      .clk               (bus_clk),
      .tx_req            ({share_req & rst_n, tx_req & rst_n}),
      .tx_type           ({share_type, tx_type}),
      .tx_id             ({share_id, tx_id}),
      .tx_payload        ({share_payload, tx_payload}),
      .lose              (lose),
      .bus_idle          (bus_idle),
      .bus_active        (bus_active),
      .active_seen       (active_seen),
      .delivered         (delivered),
      .last_type         (last_type),
      .last_id           (last_id),
      .last_payload      (last_payload),
      .last_own          (last_own),
      .done_count        (done_count),
      .first_claim_sender(first_claim_sender),
      .frames_sent       (frames_sent)
  );

  // RING, die i drives the RIN of die i + 1
  int token_sent[DUTS];
  logic [7:0] token_id[DUTS];
  logic [23:0] token_payload[DUTS];
  logic [DUTS-1:0] rout_level;

  for (genvar d = 0; d < DUTS; d++) begin : g_die
    localparam int UP = (d + DUTS - 1) % DUTS;

    initial begin
      #(offset[d]);
      clk[d] = 1'b0;
      forever begin
        #(period[d] / 2.0) clk[d] = ~clk[d];
      end
    end

    // ROUT toggles while listening and stays put while a token is sent
    int toggle_count;
    int ring_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        rout_level[d] <= 1'b1;
        toggle_count <= 0;
        ring_count <= 0;
        ring_done[d] <= 1'b0;
      end else begin
        ring_done[d] <= 1'b0;
        if (ring_req[d] && !ring_done[d]) begin
          ring_count <= ring_count + 1;
          if (ring_count == RING_CYCLES - 1) begin
            ring_count   <= 0;
            ring_done[d] <= 1'b1;
            token_id[d] = ring_id[d];
            token_payload[d] = ring_payload[d];
            token_sent[d]++;
          end
        end else if (ring_toggle[d]) begin
          toggle_count <= toggle_count + 1;
          if (toggle_count == TOGGLE_CYCLES - 1) begin
            toggle_count  <= 0;
            rout_level[d] <= ~rout_level[d];
          end
        end
      end
    end

    // RIN through a two-flop synchronizer, or held by a stuck pin
    logic rin_meta;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        rin_meta <= 1'b1;
        rin_sync[d] <= 1'b1;
      end else begin
        rin_meta <= rin_stuck[d] ? rin_stuck_level[d] : rout_level[UP];
        rin_sync[d] <= rin_meta;
      end
    end

    // token delivery to this die, lost behind a stuck pin
    int token_seen;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        token_seen <= token_sent[UP];
        ring_rx_valid[d] <= 1'b0;
        ring_rx_id[d] <= '0;
        ring_rx_payload[d] <= '0;
      end else begin
        ring_rx_valid[d] <= 1'b0;
        if (token_seen != token_sent[UP]) begin
          token_seen <= token_sent[UP];
          if (!rin_stuck[d]) begin
            ring_rx_valid[d] <= 1'b1;
            ring_rx_id[d] <= token_id[UP];
            ring_rx_payload[d] <= token_payload[UP];
          end
        end
      end
    end

    // bus frames in this die's clock
    int frame_seen;
    int done_seen;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        frame_seen <= delivered[d];
        done_seen <= done_count[d];
        rx_valid[d] <= 1'b0;
        rx_type[d] <= '0;
        rx_id[d] <= '0;
        rx_payload[d] <= '0;
        rx_own[d] <= 1'b0;
        tx_done[d] <= 1'b0;
      end else begin
        rx_valid[d] <= 1'b0;
        tx_done[d]  <= 1'b0;
        if (frame_seen != delivered[d]) begin
          frame_seen <= delivered[d];
          rx_valid[d] <= 1'b1;
          rx_type[d] <= last_type[d];
          rx_id[d] <= last_id[d];
          rx_payload[d] <= last_payload[d];
          rx_own[d] <= last_own[d];
        end
        if (done_seen != done_count[d]) begin
          done_seen  <= done_count[d];
          tx_done[d] <= 1'b1;
        end
      end
    end

    // SHARE heartbeat stand-in of a running die
    int share_count;
    int share_done_seen;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        share_count <= 0;
        share_done_seen <= done_count[DUTS+d];
        share_req[d] <= 1'b0;
        share_type[d] <= KVR_FT_SHARE;
        share_id[d] <= '0;
        share_payload[d] <= '0;
      end else begin
        if (share_done_seen != done_count[DUTS+d]) begin
          share_done_seen <= done_count[DUTS+d];
          share_req[d] <= 1'b0;
        end
        if (run[d]) begin
          share_count <= (share_count == SHARE_INTERVAL - 1) ? 0 : share_count + 1;
          if (share_count == SHARE_INTERVAL - 1 && !share_req[d]) begin
            share_req[d] <= 1'b1;
            share_id[d]  <= {index[d], 5'd0};
          end
        end
      end
    end

    // sequencer stand-in, done a fixed time after each charge start
    int seq_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        seq_done[d] <= 1'b0;
        seq_count   <= 0;
      end else if (charge_start[d]) begin
        seq_done[d] <= 1'b0;
        seq_count   <= seq_delay[d];
      end else if (seq_count > 1) begin
        seq_count <= seq_count - 1;
      end else if (seq_count == 1) begin
        seq_count   <= 0;
        seq_done[d] <= 1'b1;
      end
    end

    // DPWM timebase stand-in, restarted by the align
    int dpwm_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        dpwm_count <= 0;
        frame_start[d] <= 1'b1;
      end else begin
        frame_start[d] <= frame_align[d] || (dpwm_count == DPWM_PERIOD - 1);
        dpwm_count <= (frame_align[d] || dpwm_count == DPWM_PERIOD - 1) ? 0 : dpwm_count + 1;
      end
    end

    // current samples every 32 cycles
    int sample_count;
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        sample_count <= 0;
        isense_valid[d] <= '0;
        isense[d] <= '0;
      end else begin
        sample_count <= (sample_count + 1) % 32;
        isense_valid[d] <= (sample_count == 0) ? '1 : '0;
        if (sample_count == 0 && isense_noise) isense[d] <= {P{10'($urandom_range(0, 7))}};
      end
    end

    always @(posedge clk[d]) begin
      if (rst_n[d] && ring_rx_valid[d])
        $display(
            "%0t ring: die %0d token id %02h payload %06h",
            $time,
            d,
            ring_rx_id[d],
            ring_rx_payload[d]
        );
      if (rst_n[d] && state[d] != $past(state[d]))
        $display("%0t die %0d: state %0d", $time, d, state[d]);
    end

    // pulse counts
    always @(posedge clk[d] or negedge rst_n[d]) begin
      if (!rst_n[d]) begin
        align_count[d] <= 0;
        softstart_count[d] <= 0;
        charge_count[d] <= 0;
      end else begin
        align_count[d] <= align_count[d] + int'(frame_align[d]);
        softstart_count[d] <= softstart_count[d] + int'(softstart[d]);
        charge_count[d] <= charge_count[d] + int'(charge_start[d]);
      end
    end

    kvr_enum #(
        .PHASES_PER_DIE(P),
        .MAX_DIES      (MAX_DIES)
    ) u_enum (
        .clk               (clk[d]),
        .rst_n             (rst_n[d]),
        .enable_i          (enable[d]),
        .phase_en_i        (phase_en[d]),
        .share_absent_i    (share_absent[d]),
        .prot_phase_fault_i(phase_fault[d]),
        .isense_i          (isense[d]),
        .isense_valid_i    (isense_valid[d]),
        .rx_valid_i        (rx_valid[d]),
        .rx_type_i         (rx_type[d]),
        .rx_id_i           (rx_id[d]),
        .rx_payload_i      (rx_payload[d]),
        .rx_own_i          (rx_own[d]),
        .link_bus_idle_i   (bus_idle || !active_seen[d]),
        .link_bus_active_i (active_seen[d]),
        .tx_req_o          (tx_req[d]),
        .tx_type_o         (tx_type[d]),
        .tx_id_o           (tx_id[d]),
        .tx_payload_o      (tx_payload[d]),
        .tx_done_i         (tx_done[d]),
        .rin_sync_i        (rin_sync[d]),
        .ring_toggle_o     (ring_toggle[d]),
        .ring_tx_req_o     (ring_req[d]),
        .ring_tx_id_o      (ring_id[d]),
        .ring_tx_payload_o (ring_payload[d]),
        .ring_tx_done_i    (ring_done[d]),
        .ring_rx_valid_i   (ring_rx_valid[d]),
        .ring_rx_id_i      (ring_rx_id[d]),
        .ring_rx_payload_i (ring_rx_payload[d]),
        .dpwm_frame_start_i(frame_start[d]),
        .enum_frame_align_o(frame_align[d]),
        .seq_charge_start_o(charge_start[d]),
        .seq_done_i        (seq_done[d]),
        .enum_state_o      (state[d]),
        .enum_index_o      (index[d]),
        .enum_index_valid_o(index_valid[d]),
        .enum_leader_o     (leader[d]),
        .enum_dies_o       (dies[d]),
        .enum_phases_o     (phases[d]),
        .enum_first_phase_o(first_phase[d]),
        .enum_live_mask_o  (live_mask[d]),
        .enum_active_mask_o(active_mask[d]),
        .enum_epoch_o      (),
        .enum_frame_num_o  (frame_num[d]),
        .enum_run_o        (run[d]),
        .enum_softstart_o  (softstart[d])
    );
  end

  // REFERENCE
  // Expected results follow the start-up rules: the starter is the die whose
  // CLAIM reaches the bus first, indices follow the ring from it, and the
  // ring stops at the first die that cannot receive the token.
  int exp_state  [DUTS];
  int exp_index  [DUTS];
  int exp_first  [DUTS];
  int exp_dies;
  int exp_phases;

  function automatic int live_count(int d);
    int n = 0;
    for (int p = 0; p < P; p++)
    n += int'(phase_en[d][p] && !share_absent[d][p] && !phase_fault[d][p]);
    return n;
  endfunction

  function automatic logic [P-1:0] live_expected(int d);
    return phase_en[d] & ~share_absent[d] & ~phase_fault[d];
  endfunction

  task automatic reference(input int starter);
    int die_at;
    int sum = 0;
    exp_dies = 0;
    for (int d = 0; d < DUTS; d++) exp_state[d] = KVR_ST_JOIN;
    for (int k = 0; k < DUTS && k < MAX_DIES; k++) begin
      die_at = (starter + k) % DUTS;
      if (k > 0 && rin_stuck[die_at]) break;
      exp_state[die_at] = KVR_ST_RUN;
      exp_index[die_at] = k;
      exp_first[die_at] = sum;
      sum += live_count(die_at);
      exp_dies++;
    end
    exp_phases = sum;
  endtask

  // CHECKS
  task automatic fail(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endtask

  task automatic check_invariants();
    int leaders = 0;
    int running = 0;
    for (int a = 0; a < DUTS; a++) begin
      if (state[a] != KVR_ST_RUN && state[a] != KVR_ST_JOIN)
        fail($sformatf("die %0d ended in state %0d", a, state[a]));
      if (state[a] != KVR_ST_RUN) continue;
      running++;
      if (!run[a]) fail($sformatf("die %0d in RUN without enum_run_o", a));
      if (active_mask[a] != live_mask[a])
        fail($sformatf("die %0d active mask differs from live", a));
      if (live_mask[a] != live_expected(a)) fail($sformatf("die %0d live mask wrong", a));
      if (index[a] >= dies[a])
        fail($sformatf("die %0d index %0d not below D %0d", a, index[a], dies[a]));
      if (align_count[a] != 1) fail($sformatf("die %0d saw %0d aligns", a, align_count[a]));
      if (softstart_count[a] != 1)
        fail($sformatf("die %0d saw %0d soft-starts", a, softstart_count[a]));
      if (index[a] == 0) begin
        leaders++;
        if (!leader[a]) fail($sformatf("index-0 die %0d is not the leader", a));
      end else if (leader[a]) begin
        fail($sformatf("die %0d leads with index %0d", a, index[a]));
      end
      for (int b = 0; b < a; b++) begin
        if (state[b] != KVR_ST_RUN) continue;
        if (index[a] == index[b])
          fail($sformatf("dies %0d and %0d share index %0d", a, b, index[a]));
        if (dies[a] != dies[b] || phases[a] != phases[b])
          fail($sformatf("dies %0d and %0d disagree on D or N", a, b));
        if (frame_num[a] != frame_num[b])
          fail($sformatf("dies %0d and %0d disagree on the frame number", a, b));
      end
    end
    if (running == 0) fail("no die reached RUN");
    if (leaders != 1) fail($sformatf("%0d index-0 dies in RUN", leaders));
  endtask

  task automatic check_reference(input int starter);
    reference(starter);
    $display("reference: starter %0d, D %0d, N %0d", starter, exp_dies, exp_phases);
    for (int d = 0; d < DUTS; d++) begin
      $display("die %0d: state %0d index %0d first %0d D %0d N %0d live %b frame %0d", d, state[d],
               index[d], first_phase[d], dies[d], phases[d], live_mask[d], frame_num[d]);
      if (state[d] != exp_state[d])
        fail($sformatf("die %0d state %0d, expected %0d", d, state[d], exp_state[d]));
      if (exp_state[d] != KVR_ST_RUN || state[d] != KVR_ST_RUN) continue;
      if (index[d] != exp_index[d])
        fail($sformatf("die %0d index %0d, expected %0d", d, index[d], exp_index[d]));
      if (first_phase[d] != exp_first[d])
        fail($sformatf("die %0d first phase %0d, expected %0d", d, first_phase[d], exp_first[d]));
      if (dies[d] != exp_dies) fail($sformatf("die %0d D %0d, expected %0d", d, dies[d], exp_dies));
      if (phases[d] != exp_phases)
        fail($sformatf("die %0d N %0d, expected %0d", d, phases[d], exp_phases));
    end
  endtask

  function automatic bit settled();
    for (int d = 0; d < DUTS; d++) begin
      if (!rst_n[d] || (state[d] != KVR_ST_RUN && state[d] != KVR_ST_JOIN)) return 1'b0;
    end
    return !(|tx_req) && bus_idle;
  endfunction

  task automatic wait_settled();
    int cycles = 0;
    while (!settled() && cycles < LIMIT_CYCLES) begin
      @(posedge bus_clk);
      cycles++;
    end
    if (!settled()) fail("start-up did not finish");
    // let the frame counters run, then sample them mid-frame
    repeat (20 * DPWM_PERIOD + DPWM_PERIOD / 2) @(posedge bus_clk);
  endtask

  task automatic release_all(input int gap_cycles, input int first);
    rst_n[first] = 1'b1;
    repeat (gap_cycles) @(posedge bus_clk);
    for (int d = 0; d < DUTS; d++) rst_n[d] = 1'b1;
  endtask

  task automatic pulse_reset(input int d, input int cycles);
    $display("%0t: reset die %0d", $time, d);
    rst_n[d] = 1'b0;
    repeat (cycles) @(posedge bus_clk);
    rst_n[d] = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    int ppm;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n = '0;
    enable = '1;
    rin_stuck = '0;
    rin_stuck_level = '0;
    lose = '0;
    isense_noise = 1'b0;
    for (int d = 0; d < DUTS; d++) begin
      ppm = (d * 97 + 31) % 381 - 190;
      period[d] = PERIOD_NS * (1.0 + ppm * 1.0e-6);
      offset[d] = PERIOD_NS * $urandom_range(0, 999) / 1000.0;
      seq_delay[d] = 3000 + $urandom_range(0, 4000);
      phase_en[d] = '1;
      share_absent[d] = '0;
      phase_fault[d] = '0;
      token_sent[d] = 0;
      token_id[d] = '0;
      token_payload[d] = '0;
      if (TEST == TEST_COMMON && d > 0) begin
        phase_en[d] = P'($urandom_range(1, (1 << P) - 1));
        if ($urandom_range(0, 3) == 0) share_absent[d][$urandom_range(0, P-1)] = 1'b1;
        if ($urandom_range(0, 3) == 0) phase_fault[d][$urandom_range(0, P-1)] = 1'b1;
      end
      $display("die %0d: %0d ppm, phase_en %b absent %b fault %b", d, ppm, phase_en[d],
               share_absent[d], phase_fault[d]);
    end
    repeat (20) @(posedge bus_clk);

    case (TEST)
      TEST_SINGLE, TEST_SINGLE_STUCK: begin
        if (TEST == TEST_SINGLE_STUCK) rin_stuck[0] = 1'b1;
        release_all(0, 0);
        wait_settled();
        check_invariants();
        check_reference(0);
      end
      TEST_COMMON: begin
        release_all(0, 0);
        wait_settled();
        check_invariants();
        check_reference(first_claim_sender);
      end
      TEST_STUCK_STARTER, TEST_STUCK_OTHER: begin
        // die 0 leaves reset early and starts the stack
        if (TEST == TEST_STUCK_STARTER) begin
          rin_stuck[0] = 1'b1;
          rin_stuck_level[0] = 1'b1;
        end else begin
          rin_stuck[2] = 1'b1;
        end
        release_all(6000, 0);
        wait_settled();
        check_invariants();
        if (first_claim_sender != 0) fail("die 0 did not claim first");
        check_reference(0);
      end
      TEST_RESET_MID: begin
        release_all(6000, 0);
        wait (ring_req[1]);
        repeat (200) @(posedge bus_clk);
        pulse_reset(1, 100);
        wait_settled();
        check_invariants();
        if (state[1] != KVR_ST_JOIN) fail("reset die 1 did not join");
        for (int d = 0; d < DUTS; d++)
        $display(
            "die %0d: state %0d index %0d D %0d N %0d", d, state[d], index[d], dies[d], phases[d]
        );
      end
      TEST_P1: begin
        // reset the starter while its token is on the way back, then hold
        // the RIN of its neighbour
        release_all(6000, 0);
        wait (ring_req[DUTS-1]);
        pulse_reset(0, 50);
        rin_stuck[1] = 1'b1;
        wait_settled();
        check_invariants();
        for (int d = 0; d < DUTS; d++)
        $display(
            "die %0d: state %0d index %0d D %0d N %0d", d, state[d], index[d], dies[d], phases[d]
        );
      end
      TEST_P2: begin
        // die 2 hears nothing of die 0 during contention and contends late
        lose[0][2] = 1'b1;
        rst_n[0]   = 1'b1;
        rst_n[1]   = 1'b1;
        wait (state[0] == KVR_ST_RING);
        rst_n[2] = 1'b1;
        repeat (60000) @(posedge bus_clk);
        lose = '0;
        wait_settled();
        check_invariants();
        for (int d = 0; d < DUTS; d++)
        $display(
            "die %0d: state %0d index %0d D %0d N %0d", d, state[d], index[d], dies[d], phases[d]
        );
      end
      default: fail("unknown test");
    endcase

    $display("frames on the bus: %0d", frames_sent);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // An index at or above MAX_DIES is never taken, in any state.
  always @(posedge bus_clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (rst_n[d] && index_valid[d] && index[d] >= MAX_DIES)
        fail($sformatf("die %0d took index %0d", d, index[d]));
    end
  end

  // WATCHDOG
  initial begin
    repeat (20_000_000) @(posedge bus_clk);
    $display("TEST FAILED: watchdog at 20,000,000 cycles");
    $finish;
  end

endmodule

bind tb_enum kvr_enum_props #(
    .DIES(DUTS)
) u_enum_props (
    .clk        (bus_clk),
    .rst_n      (&rst_n),
    .state      (state),
    .index      (index),
    .index_valid(index_valid),
    .leader     (leader),
    .dies       (dies),
    .phases     (phases),
    .run        (run)
);
