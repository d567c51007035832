// Unit testbench of the lock unit on the leader path.
module tb_lock;
  parameter PHASES_PER_DIE = 4;

  localparam TIME_W = 18;
  localparam SLOT_W = 5;
  localparam NPHASE_W = 6;
  localparam SETTLE = 32;  // cycles from a change to a ready offset set
  localparam [TIME_W-1:0] PERIOD_DEFAULT = 18'h21340;  // 531.25
  localparam [TIME_W-1:0] PERIOD_MIN = 18'h11b55;  // 283.33
  localparam [TIME_W-1:0] PERIOD_MAX = 18'h2c455;  // 708.33

  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] period;
  logic [7:0] sync_width;
  logic leader;
  logic sync_en;
  logic [NPHASE_W-1:0] phases;
  logic [PHASES_PER_DIE*SLOT_W-1:0] slots;
  logic [PHASES_PER_DIE-1:0] slot_valid;
  logic frame_start;
  logic [9:0] frame_count;
  logic sync_line;
  wire sync_pull;
  wire [TIME_W-1:0] lock_period;
  wire signed [9:0] lock_adjust;
  wire lock_adjust_valid;
  wire [PHASES_PER_DIE*TIME_W-1:0] lock_offset;
  wire lock_locked;
  wire lock_fallback;
  wire signed [TIME_W-1:0] lock_trim;

  int errors;
  int checks;
  longint edge_count;

  kvr_lock #(
      .PHASES_PER_DIE(PHASES_PER_DIE)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .period_i           (period),
      .sync_width_i       (sync_width),
      .line_delay_i       (8'd5),
      .capture_window_i   (8'd32),
      .max_slew_i         (8'd8),
      .log2_m_i           (4'd4),
      .loss_count_i       (4'd2),
      .zero_bin_i         (8'd1),
      .fallback_bin_i     (8'd2),
      .blackout_i         (8'd8),
      .enum_leader_i      (leader),
      .enum_sync_en_i     (sync_en),
      .enum_phases_i      (phases),
      .seq_slot_i         (slots),
      .seq_slot_valid_i   (slot_valid),
      .dpwm_frame_start_i (frame_start),
      .dpwm_frame_count_i (frame_count),
      .sync_sync_i        (sync_line),
      .sync_pull_o        (sync_pull),
      .lock_period_o      (lock_period),
      .lock_adjust_o      (lock_adjust),
      .lock_adjust_valid_o(lock_adjust_valid),
      .lock_offset_o      (lock_offset),
      .lock_locked_o      (lock_locked),
      .lock_fallback_o    (lock_fallback),
      .lock_trim_o        (lock_trim)
  );

  always begin
    clk = 1'b0;
    #1;
    clk = 1'b1;
    #1;
  end

  // TIMEBASE STAND-IN
  // Frames last the integer part of the period, which is all the lock unit sees.
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (frame_count + 10'd1 >= period[TIME_W-1:8]) frame_count <= 10'd0;
    else frame_count <= frame_count + 10'd1;
  end

  assign frame_start = (frame_count == 10'd0);
  assign sync_line   = !sync_pull;

  // REFERENCE MODEL
  function automatic logic [TIME_W-1:0] expected_offset(input logic [TIME_W-1:0] t, input int n,
                                                        input int slot, input bit valid);
    if (!valid || n == 0 || slot >= n) return '0;
    return TIME_W'(slot * (t / n));
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
  endtask

  // SYNC PULSE MODEL
  longint pulse_edge;
  bit pulse_valid;
  int pulse_width;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_valid <= 1'b0;
    end else if (!(leader && sync_en)) begin
      pulse_valid <= 1'b0;
    end else if (frame_start) begin
      pulse_valid <= 1'b1;
      pulse_edge  <= edge_count;
      pulse_width <= sync_width;
    end
  end

  // CYCLE CHECKS
  logic [PHASES_PER_DIE*TIME_W-1:0] offset_seen;
  bit frame_edge;
  bit reset_edge;
  bit reset_seen;

  always @(posedge clk) begin
    frame_edge <= frame_start;
    reset_edge <= !rst_n;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      bit pull_expected;
      pull_expected = pulse_valid && (edge_count - 1 - pulse_edge) < pulse_width;
      checks++;
      if (sync_pull !== pull_expected)
        fail($sformatf("SYNC pull %b, expected %b", sync_pull, pull_expected));
      if (lock_period !== period) fail("lock period differs from the period setting");
      if (lock_adjust_valid !== 1'b0) fail("adjust valid on the leader path");
      if (lock_locked !== (leader && sync_en)) fail("locked does not follow the leader");
      if (lock_fallback !== 1'b0 || lock_trim !== '0) fail("fallback or trim without a follower");
      if (!reset_edge && lock_offset !== offset_seen && !frame_edge)
        fail("offsets changed away from a frame start");
    end else if (reset_seen && (lock_offset !== '0 || sync_pull !== 1'b0)) begin
      fail("outputs not cleared in reset");
    end
    offset_seen = lock_offset;
    reset_seen  = !rst_n;
  end

  // STIMULUS
  task automatic configure(input logic [TIME_W-1:0] t, input int n,
                           input logic [PHASES_PER_DIE*SLOT_W-1:0] s,
                           input logic [PHASES_PER_DIE-1:0] v);
    @(negedge clk);
    period = t;
    phases = NPHASE_W'(n);
    slots = s;
    slot_valid = v;
  endtask

  // first frame start at least SETTLE cycles on, then every offset is checked
  task automatic check_applied();
    longint start;
    start = edge_count;
    do @(posedge clk); while (!(frame_start && edge_count - start >= SETTLE));
    @(negedge clk);
    for (int phase = 0; phase < PHASES_PER_DIE; phase++) begin
      logic [TIME_W-1:0] want;
      want = expected_offset(period, phases, slots[phase*SLOT_W+:SLOT_W], slot_valid[phase]);
      checks++;
      if (lock_offset[phase*TIME_W+:TIME_W] !== want)
        fail($sformatf(
             "N=%0d period=%h phase %0d slot %0d: offset %h, expected %h",
             phases,
             period,
             phase,
             slots[phase*SLOT_W+:SLOT_W],
             lock_offset[phase*TIME_W+:TIME_W],
             want
             ));
    end
  endtask

  function automatic logic [PHASES_PER_DIE*SLOT_W-1:0] spread_slots(input int n, input int first);
    logic [PHASES_PER_DIE*SLOT_W-1:0] s;
    for (int phase = 0; phase < PHASES_PER_DIE; phase++)
    s[phase*SLOT_W+:SLOT_W] = SLOT_W'((first + phase * ((n + 3) / 4)) % (n == 0 ? 1 : n));
    return s;
  endfunction

  task automatic wait_frames(input int count);
    repeat (count) begin
      @(posedge clk);
      while (!frame_start) @(posedge clk);
    end
  endtask

  int seed;
  int directed_n[5] = '{1, 3, 4, 31, 32};
  logic [TIME_W-1:0] directed_t[3] = '{PERIOD_DEFAULT, PERIOD_MIN, PERIOD_MAX};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    period = PERIOD_DEFAULT;
    sync_width = 8'd16;
    leader = 1'b1;
    sync_en = 1'b0;
    phases = '0;
    slots = '0;
    slot_valid = '0;
    frame_count = 10'd0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // offsets stay zero until a set is valid
    repeat (3) @(negedge clk);
    if (lock_offset !== '0) fail("offsets not zero before the first set");

    // leader SYNC at each frame start
    @(negedge clk);
    sync_en = 1'b1;
    wait_frames(3);
    foreach (directed_n[i]) begin
      foreach (directed_t[j]) begin
        configure(directed_t[j], directed_n[i], spread_slots(directed_n[i], j), '1);
        check_applied();
      end
    end

    // slots at or beyond N and invalid slots
    configure(PERIOD_DEFAULT, 3, {SLOT_W'(31), SLOT_W'(3), SLOT_W'(2), SLOT_W'(1)}, 4'b0111);
    check_applied();
    configure(PERIOD_DEFAULT, 32, {SLOT_W'(31), SLOT_W'(30), SLOT_W'(16), SLOT_W'(1)}, 4'b1010);
    check_applied();

    // N changes together with the slots, offsets move at a frame start only
    configure(PERIOD_DEFAULT, 16, spread_slots(16, 0), '1);
    check_applied();
    configure(PERIOD_DEFAULT, 32, spread_slots(32, 1), '1);
    check_applied();
    configure(PERIOD_DEFAULT, 16, spread_slots(16, 2), '1);
    check_applied();

    // SYNC width, follower and sync enable
    for (int round = 0; round < 12; round++) begin
      @(negedge clk);
      sync_width = 8'($urandom_range(0, 255));
      wait_frames(2);
      @(negedge clk);
      case ($urandom_range(
          0, 3
      ))
        0: leader = 1'b0;
        1: sync_en = 1'b0;
        default: ;
      endcase
      wait_frames(1);
      repeat ($urandom_range(0, 300)) @(negedge clk);
      leader  = 1'b1;
      sync_en = 1'b1;
    end
    sync_width = 8'd16;

    // random settings, some changed again before the set is ready
    for (int round = 0; round < 60; round++) begin
      logic [TIME_W-1:0] t;
      int n;
      logic [PHASES_PER_DIE*SLOT_W-1:0] s;
      t = TIME_W'($urandom_range(PERIOD_MIN, PERIOD_MAX));
      n = $urandom_range(1, 32);
      for (int phase = 0; phase < PHASES_PER_DIE; phase++)
      s[phase*SLOT_W+:SLOT_W] =
          SLOT_W'($urandom_range(0, ($urandom_range(0, 7) == 0) ? 31 : n - 1));
      configure(t, n, s, PHASES_PER_DIE'($urandom));
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 40)) @(negedge clk);
        configure(t, $urandom_range(1, 32), s, PHASES_PER_DIE'($urandom));
      end
      check_applied();
    end

    // reset in the middle of a divide and of a pulse
    for (int round = 0; round < 4; round++) begin
      configure(PERIOD_MIN + 18'(round * 1000), 31 - round, spread_slots(31 - round, round), '1);
      repeat ($urandom_range(1, 30)) @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 10)) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      if (lock_offset !== '0) fail("offsets not zero after reset");
      check_applied();
    end

    wait_frames(2);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
