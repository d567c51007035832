module tb_dpwm #(
    parameter int PHASES_PER_DIE = 4,
    parameter int DITHER_BITS = 4
);
  `include "kvr_widths.vh"

  localparam int P = PHASES_PER_DIE;
  localparam int DITHER_STEPS = 1 << DITHER_BITS;
  localparam int RANDOM_CYCLES = 80000;
  localparam int CLOCK_HALF = 5;  // time units, no timescale is set
  localparam logic [KVR_TIME_W-1:0] PERIOD_DEFAULT = 18'h21340;  // 531.25
  localparam logic [1:0] PIN_TRI = 2'b00;
  localparam logic [1:0] PIN_LOW = 2'b01;
  localparam logic [1:0] PIN_HIGH = 2'b10;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic [KVR_TIME_W-1:0] lock_period;
  logic signed [KVR_COUNT_W-1:0] lock_adjust;
  logic lock_adjust_valid;
  logic enum_frame_align;
  logic lock_load;
  logic [KVR_COUNT_W-1:0] lock_load_count;
  logic [P*KVR_TIME_W-1:0] lock_offset;
  logic [KVR_TIME_W-1:0] vloop_ontime_s4;
  logic [P*KVR_TRIM_W-1:0] share_trim;
  logic [KVR_TIME_W-1:0] charge_ontime;
  logic [KVR_MIN_TIME_W-1:0] min_on;
  logic [KVR_MIN_TIME_W-1:0] min_off;
  logic [P-1:0] ch_enable;
  logic [P-1:0] ch_charge;
  logic [P-1:0] ch_force_on;
  logic [P-1:0] ch_force_low;
  logic [P-1:0] ch_force_tri;
  logic [P-1:0] ch_cut;
  wire frame_start;
  wire [KVR_COUNT_W-1:0] frame_count;
  wire [2*P-1:0] pwm;
  wire [P-1:0] high;
  wire [P*KVR_TIME_W-1:0] ontime_s5;

  // MODEL OUTPUTS
  wire expect_frame_start;
  wire [KVR_COUNT_W-1:0] expect_frame_count;
  wire [2*P-1:0] expect_pwm;
  wire [P*KVR_TIME_W-1:0] expect_ontime_s5;

  kvr_dpwm #(
      .PHASES_PER_DIE(P),
      .DITHER_BITS   (DITHER_BITS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lock_period_i      (lock_period),
      .lock_adjust_i      (lock_adjust),
      .lock_adjust_valid_i(lock_adjust_valid),
      .enum_frame_align_i (enum_frame_align),
      .lock_load_i        (lock_load),
      .lock_load_count_i  (lock_load_count),
      .dpwm_frame_start_o (frame_start),
      .dpwm_frame_count_o (frame_count),
      .lock_offset_i      (lock_offset),
      .vloop_ontime_s4_i  (vloop_ontime_s4),
      .share_trim_i       (share_trim),
      .charge_ontime_i    (charge_ontime),
      .min_on_i           (min_on),
      .min_off_i          (min_off),
      .ch_enable_i        (ch_enable),
      .ch_charge_i        (ch_charge),
      .ch_force_on_i      (ch_force_on),
      .ch_force_low_i     (ch_force_low),
      .ch_force_tri_i     (ch_force_tri),
      .ch_cut_i           (ch_cut),
      .pwm_o              (pwm),
      .dpwm_high_o        (high),
      .dpwm_ontime_s5_o   (ontime_s5)
  );

  tb_dpwm_model #(
      .PHASES(P),
      .DITHER(DITHER_BITS)
  ) u_model (
      .clk          (clk),
      .rst_n        (rst_n),
      .period       (lock_period),
      .adjust       (lock_adjust),
      .adjust_valid (lock_adjust_valid),
      .align        (enum_frame_align),
      .load         (lock_load),
      .load_count   (lock_load_count),
      .offset       (lock_offset),
      .ontime_s4    (vloop_ontime_s4),
      .trim         (share_trim),
      .charge_ontime(charge_ontime),
      .min_on       (min_on),
      .min_off      (min_off),
      .enable       (ch_enable),
      .charge       (ch_charge),
      .force_on     (ch_force_on),
      .force_low    (ch_force_low),
      .force_tri    (ch_force_tri),
      .cut          (ch_cut),
      .frame_start  (expect_frame_start),
      .count        (expect_frame_count),
      .pwm          (expect_pwm),
      .ontime_s5    (expect_ontime_s5)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // MODEL COMPARE
  bit checking;
  int model_errors;
  int compared_cycles;

  always @(posedge clk) begin
    if (checking && rst_n) begin
      compared_cycles++;
      if ((frame_start !== expect_frame_start) || (frame_count !== expect_frame_count) ||
          (pwm !== expect_pwm) || (ontime_s5 !== expect_ontime_s5) ||
          (high !== pin_high_mask(
              expect_pwm
          ))) begin
        model_errors++;
        if (model_errors <= 20) begin
          $display("ERROR %0t model mismatch: start %b/%b count %0d/%0d pwm %b/%b s5 %h/%h", $time,
                   frame_start, expect_frame_start, frame_count, expect_frame_count, pwm,
                   expect_pwm, ontime_s5, expect_ontime_s5);
        end
      end
    end
  end

  function automatic logic [P-1:0] pin_high_mask(logic [2*P-1:0] pins);
    for (int ch = 0; ch < P; ch++) pin_high_mask[ch] = (pins[2*ch+:2] == PIN_HIGH);
  endfunction

  // PIN MONITOR
  longint mon_cycle;
  int mon_frames;
  longint mon_frame_sum;
  int mon_last_length;
  longint mon_frame_begin;
  bit mon_high_before[P];
  int mon_rises[P];
  int mon_pulses[P];
  longint mon_rise_cycle[P];
  longint mon_fall_cycle[P];
  longint mon_rise_pos_sum[P];
  longint mon_width_sum[P];
  int mon_last_width[P];
  int mon_last_off[P];
  int mon_last_rise_pos[P];

  always @(posedge clk) begin
    mon_cycle++;
    if (frame_start) begin
      mon_last_length = int'(mon_cycle - mon_frame_begin);
      mon_frame_sum += mon_last_length;
      mon_frames++;
      mon_frame_begin = mon_cycle;
    end
    for (int ch = 0; ch < P; ch++) begin
      bit is_high;
      is_high = (pwm[2*ch+:2] == PIN_HIGH);
      if (is_high && !mon_high_before[ch]) begin
        mon_rises[ch]++;
        mon_last_off[ch] = int'(mon_cycle - mon_fall_cycle[ch]);
        mon_last_rise_pos[ch] = int'(frame_count);
        mon_rise_pos_sum[ch] += frame_count;
        mon_rise_cycle[ch] = mon_cycle;
      end
      if (!is_high && mon_high_before[ch]) begin
        mon_pulses[ch]++;
        mon_last_width[ch] = int'(mon_cycle - mon_rise_cycle[ch]);
        mon_width_sum[ch] += mon_last_width[ch];
        mon_fall_cycle[ch] = mon_cycle;
      end
      mon_high_before[ch] = is_high;
    end
  end

  // RESET PINS
  // Flops start in a random state and see reset only at its first edge, so
  // pins are checked once a clock edge has passed in reset.
  int reset_errors;
  bit reset_edge_seen;

  always @(posedge clk) reset_edge_seen <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_edge_seen && (pwm !== '0)) begin
      reset_errors++;
      $display("ERROR %0t pins %b in reset", $time, pwm);
    end
  end

  // CHECKS
  int check_errors;

  task automatic check(bit ok, string what);
    if (!ok) begin
      check_errors++;
      $display("ERROR %0t %s", $time, what);
    end
  endtask

  function automatic int pick(int low, int top);
    return low + int'($urandom % (top - low + 1));
  endfunction

  function automatic logic [KVR_TIME_W-1:0] slot_offset(int ch, logic [KVR_TIME_W-1:0] period);
    return KVR_TIME_W'((ch * int'(period)) / P + 8'h5b);
  endfunction

  function automatic int top_bits(int value);
    return DITHER_BITS == 0 ? 0 : ((value & 255) >> (KVR_FRAC_W - DITHER_BITS));
  endfunction

  // WAITS
  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_frame_start();
    do @(negedge clk); while (!frame_start);
  endtask

  task automatic wait_count(int value);
    do @(negedge clk); while (frame_count != value);
  endtask

  task automatic wait_rise(int ch);
    int seen;
    seen = mon_rises[ch];
    while (mon_rises[ch] == seen) @(negedge clk);
  endtask

  task automatic wait_fall(int ch);
    int seen;
    seen = mon_pulses[ch];
    while (mon_pulses[ch] == seen) @(negedge clk);
  endtask

  // Length of the frame in progress, called after its count 0.
  task automatic frame_length(output int length);
    int seen;
    seen = mon_frames;
    while (mon_frames == seen) @(negedge clk);
    length = mon_last_length;
  endtask

  task automatic measure_frames(int n, output longint total);
    int first;
    longint base;
    wait_frame_start();
    @(negedge clk);
    first = mon_frames;
    base  = mon_frame_sum;
    while (mon_frames < first + n) @(negedge clk);
    total = mon_frame_sum - base;
  endtask

  // SETTINGS
  task automatic set_defaults();
    lock_period = PERIOD_DEFAULT;
    lock_adjust = '0;
    lock_adjust_valid = 1'b0;
    enum_frame_align = 1'b0;
    lock_load = 1'b0;
    lock_load_count = '0;
    for (int ch = 0; ch < P; ch++) begin
      lock_offset[ch*KVR_TIME_W+:KVR_TIME_W] = slot_offset(ch, PERIOD_DEFAULT);
    end
    vloop_ontime_s4 = 18'h09600;  // 150.0
    share_trim = '0;
    charge_ontime = 18'h06400;  // 100.0
    min_on = 8'd20;
    min_off = 8'd10;
    ch_enable = '1;
    ch_charge = '0;
    ch_force_on = '0;
    ch_force_low = '0;
    ch_force_tri = '0;
    ch_cut = '0;
  endtask

  task automatic randomize_inputs();
    lock_period = KVR_TIME_W'($urandom);
    lock_adjust = KVR_COUNT_W'($urandom);
    lock_adjust_valid = 1'($urandom);
    enum_frame_align = 1'($urandom);
    lock_load = 1'($urandom);
    lock_load_count = KVR_COUNT_W'($urandom);
    lock_offset = {P{KVR_TIME_W'($urandom)}};
    vloop_ontime_s4 = KVR_TIME_W'($urandom);
    share_trim = {P{KVR_TRIM_W'($urandom)}};
    charge_ontime = KVR_TIME_W'($urandom);
    min_on = 8'($urandom);
    min_off = 8'($urandom);
    ch_enable = P'($urandom);
    ch_charge = P'($urandom);
    ch_force_on = P'($urandom);
    ch_force_low = P'($urandom);
    ch_force_tri = P'($urandom);
    ch_cut = P'($urandom);
  endtask

  // TIMEBASE
  task automatic test_frames();
    longint total;
    $display("frames");
    lock_period = PERIOD_DEFAULT;
    measure_frames(2, total);
    measure_frames(16, total);
    $display("  531.25: 16 frames %0d counts, average %0.4f", total, real'(total) / 16.0);
    check(total == 8500, "16 frames at 531.25 are not 8500 counts");

    lock_period = 18'h11b55;  // 283.33
    measure_frames(2, total);
    measure_frames(256, total);
    $display("  283.33: 256 frames %0d counts, average %0.4f", total, real'(total) / 256.0);
    check(total == 256 * 283 + 8'h55, "256 frames at 283.33 are not 72533 counts");

    lock_period = 18'h2c455;  // 708.33
    measure_frames(2, total);
    measure_frames(32, total);
    $display("  708.33: 32 frames %0d counts, average %0.4f", total, real'(total) / 32.0);
    check(total == 32 * 708 + 10 || total == 32 * 708 + 11, "32 frames at 708.33 out of range");
    lock_period = PERIOD_DEFAULT;
  endtask

  task automatic pulse_adjust(int counts);
    lock_adjust = KVR_COUNT_W'(counts);
    lock_adjust_valid = 1'b1;
    @(negedge clk);
    lock_adjust_valid = 1'b0;
    lock_adjust = '0;
  endtask

  task automatic pulse_load(int value);
    lock_load_count = KVR_COUNT_W'(value);
    lock_load = 1'b1;
    @(negedge clk);
    lock_load = 1'b0;
    lock_load_count = '0;
  endtask

  task automatic test_adjust();
    longint total;
    int length;
    int next_length;
    $display("adjust and align");
    lock_period = 18'h21300;  // 531.00
    measure_frames(2, total);

    wait_count(100);
    pulse_adjust(7);
    frame_length(length);
    check(length == 538, $sformatf("adjust +7 gave %0d counts", length));

    // a positive adjust holds the count, so the rest of the frame moves too
    wait_frame_start();
    begin
      longint start;
      start = mon_cycle;
      wait_count(100);
      pulse_adjust(3);
      wait_count(400);
      check(
          mon_cycle - start == 403, $sformatf(
          "count 400 came %0d cycles after the frame start with +3 at count 100", mon_cycle - start
          ));
    end
    frame_length(length);
    check(length == 534, $sformatf("adjust +3 gave %0d counts", length));

    wait_count(100);
    pulse_adjust(-12);
    frame_length(length);
    check(length == 519, $sformatf("adjust -12 gave %0d counts", length));

    wait_count(530);
    pulse_adjust(5);
    frame_length(length);
    frame_length(next_length);
    check(length == 531 && next_length == 536, $sformatf(
          "adjust in the last cycle gave %0d then %0d counts", length, next_length));

    wait_count(300);
    pulse_adjust(-400);
    frame_length(length);
    check(length == 302, $sformatf("adjust below the count gave %0d counts", length));

    wait_count(200);
    enum_frame_align = 1'b1;
    @(negedge clk);
    enum_frame_align = 1'b0;
    check(frame_start && frame_count == 0, "align did not restart the frame");
    wait_count(1);
    frame_length(length);
    check(length == 531, $sformatf("frame after align has %0d counts", length));

    // a load keeps the frame end, so the count runs on from the loaded value
    measure_frames(2, total);
    wait_count(300);
    pulse_load(10);
    check(!frame_start && frame_count == 10, "load did not move the count");
    frame_length(length);
    check(length == 301 + 521, $sformatf("frame with a load at 300 has %0d counts", length));
    wait_count(520);
    pulse_load(500);
    frame_length(length);
    check(length == 521 + 31, $sformatf("frame with a load at 520 has %0d counts", length));
    wait_count(530);
    pulse_load(7);
    check(!frame_start && frame_count == 7, "load in the closing cycle gave a frame start");
    frame_length(length);
    check(length == 531 + 524, $sformatf("frame with a load at its end has %0d counts", length));
    measure_frames(2, total);
    check(total == 1062, $sformatf("frames after a load have %0d counts", total));

    lock_period = 18'h2c400;  // 708.00
    measure_frames(2, total);
    wait_count(100);
    pulse_adjust(511);
    frame_length(length);
    check(length == 708 + 511, $sformatf("adjust +511 gave %0d cycles", length));
    wait_count(707);
    pulse_adjust(400);
    frame_length(length);
    frame_length(next_length);
    check(length == 708 && next_length == 1024, $sformatf(
          "adjust past count 1023 in the last cycle gave %0d then %0d counts", length, next_length
          ));
    lock_period = PERIOD_DEFAULT;
    measure_frames(2, total);
  endtask

  // OFFSETS AND DITHER
  task automatic test_offsets();
    longint sum_before[P];
    int rises_before[P];
    $display("offsets");
    set_defaults();
    for (int frame = 0; frame < 3; frame++) wait_frame_start();
    for (int ch = 0; ch < P; ch++) begin
      sum_before[ch]   = mon_rise_pos_sum[ch];
      rises_before[ch] = mon_rises[ch];
    end
    for (int frame = 0; frame < 32; frame++) wait_frame_start();
    for (int ch = 0; ch < P; ch++) begin
      int offset_value;
      longint expected;
      longint total;
      offset_value = int'(lock_offset[ch*KVR_TIME_W+:KVR_TIME_W]);
      total = mon_rise_pos_sum[ch] - sum_before[ch];
      expected = 32 * ((offset_value >> 8) + 1) + (32 * top_bits(offset_value)) / DITHER_STEPS;
      $display("  channel %0d offset %0.4f: first high count averages %0.4f", ch,
               real'(offset_value) / 256.0, real'(total) / 32.0);
      check(mon_rises[ch] - rises_before[ch] == 32, $sformatf("channel %0d missed a turn-on", ch));
      check(total == expected, $sformatf(
            "channel %0d offset sum %0d, expected %0d", ch, total, expected));
    end
  endtask

  // Offsets and enables that change in a frame start cycle, as the lock
  // presents a new set, are in force for that frame's turn-on.
  task automatic test_frame_start_change();
    logic [KVR_TIME_W-1:0] offset_before[4] = '{18'h0, 18'h06400, 18'h0, 18'h0};
    logic [KVR_TIME_W-1:0] offset_after[4] = '{18'h06400, 18'h0, 18'h0, 18'h0};
    bit enable_before[4] = '{1, 1, 1, 0};
    bit enable_after[4] = '{1, 1, 0, 1};
    int rise_after[4] = '{101, 1, -1, 1};
    int rises_before[P];
    $display("offsets changed at a frame start");
    set_defaults();
    lock_period = 18'h21300;  // 531.00
    vloop_ontime_s4 = 18'h01400;  // 20.0
    min_on = 8'd2;
    min_off = 8'd2;

    // whole offsets leave no dither carry behind
    lock_offset = '0;
    for (int frame = 0; frame < 3; frame++) wait_frame_start();

    for (int round = 0; round < 4; round++) begin
      wait_count(200);
      for (int ch = 0; ch < P; ch++) begin
        lock_offset[ch*KVR_TIME_W+:KVR_TIME_W] = offset_before[(ch+round)%4];
        ch_enable[ch] = enable_before[(ch+round)%4];
      end
      wait_frame_start();
      wait_frame_start();
      for (int ch = 0; ch < P; ch++) begin
        lock_offset[ch*KVR_TIME_W+:KVR_TIME_W] = offset_after[(ch+round)%4];
        ch_enable[ch] = enable_after[(ch+round)%4];
        rises_before[ch] = mon_rises[ch];
      end
      wait_frame_start();
      for (int ch = 0; ch < P; ch++) begin
        int kind;
        kind = (ch + round) % 4;
        if (rise_after[kind] < 0) begin
          check(mon_rises[ch] == rises_before[ch], $sformatf(
                "channel %0d turned on after losing its enable at a frame start", ch));
        end else begin
          check(mon_rises[ch] == rises_before[ch] + 1 && mon_last_rise_pos[ch] == rise_after[kind],
                $sformatf(
                "channel %0d: %0d turn-ons, first high at %0d, expected one at %0d",
                ch,
                mon_rises[ch] - rises_before[ch],
                mon_last_rise_pos[ch],
                rise_after[kind]
                ));
        end
      end
    end
    set_defaults();
  endtask

  task automatic measure_widths(int n);
    longint sum_before[P];
    int pulses_before[P];
    for (int frame = 0; frame < 3; frame++) wait_frame_start();
    for (int ch = 0; ch < P; ch++) begin
      sum_before[ch] = mon_width_sum[ch];
      pulses_before[ch] = mon_pulses[ch];
    end
    for (int frame = 0; frame < n; frame++) wait_frame_start();
    for (int ch = 0; ch < P; ch++) begin
      int ontime;
      longint total;
      longint expected;
      real average;
      ontime = int'(vloop_ontime_s4) + int'($signed(share_trim[ch*KVR_TRIM_W+:KVR_TRIM_W]));
      total = mon_width_sum[ch] - sum_before[ch];
      expected = n * (ontime >> 8) + (n * top_bits(ontime)) / DITHER_STEPS;
      average = real'(total) / real'(n);
      $display("  channel %0d on-time %0.4f: width averages %0.4f", ch, real'(ontime) / 256.0,
               average);
      check(mon_pulses[ch] - pulses_before[ch] == n, $sformatf("channel %0d missed a pulse", ch));
      check(total == expected, $sformatf(
            "channel %0d width sum %0d, expected %0d", ch, total, expected));
      check(
          average <= real'(ontime) / 256.0 && real'(ontime) / 256.0 - average < 1.0 / DITHER_STEPS,
          $sformatf("channel %0d average width beyond the dropped bits", ch));
    end
  endtask

  task automatic test_ontime_dither();
    $display("on-time dither");
    set_defaults();
    vloop_ontime_s4 = 18'h0c8b3;  // 200.699
    measure_widths(32);
    for (int ch = 0; ch < P; ch++) begin
      share_trim[ch*KVR_TRIM_W+:KVR_TRIM_W] = KVR_TRIM_W'(-300 + 170 * ch);
    end
    measure_widths(32);
    share_trim = '0;
  endtask

  task automatic check_trim(int ontime, int trim, int expected);
    vloop_ontime_s4 = KVR_TIME_W'(ontime);
    share_trim = {P{KVR_TRIM_W'(trim)}};
    cycles(2);
    for (int ch = 0; ch < P; ch++) begin
      check(int'(ontime_s5[ch*KVR_TIME_W+:KVR_TIME_W]) == expected, $sformatf(
            "trim %0d on %h gave %h, expected %h",
            trim,
            ontime,
            ontime_s5[ch*KVR_TIME_W+:KVR_TIME_W],
            expected
            ));
    end
  endtask

  task automatic test_trim_clamp();
    $display("trim and clamp");
    set_defaults();
    wait_count(10);
    check_trim(18'h00500, 0, 18'h01400);
    check_trim(18'h25800, 0, 18'h20940);
    check_trim(18'h06480, -2048, 18'h05c80);
    check_trim(18'h06480, 2047, 18'h06c7f);
    check_trim(18'h01500, -2048, 18'h01400);
    check_trim(18'h20900, 2047, 18'h20940);
    set_defaults();
  endtask

  // LIVE ON-TIME
  task automatic test_live_ontime();
    int latency;
    $display("live on-time");
    set_defaults();
    vloop_ontime_s4 = 18'h12c00;  // 300.0
    wait_frame_start();
    wait_rise(0);
    cycles(100);
    vloop_ontime_s4 = 18'h03200;  // 50.0
    latency = 0;
    for (int step = 1; step <= 6 && latency == 0; step++) begin
      @(negedge clk);
      if (pwm[1:0] != PIN_HIGH) latency = step;
    end
    $display("  new on-time ended the pulse %0d cycles after it changed", latency);
    check(latency >= 1 && latency <= 2, $sformatf("new on-time took %0d cycles", latency));

    vloop_ontime_s4 = 18'h06400;  // 100.0
    wait_rise(0);
    cycles(80);
    vloop_ontime_s4 = 18'h0c800;  // 200.0
    wait_fall(0);
    check(mon_last_width[0] == 200, $sformatf("extended pulse is %0d cycles", mon_last_width[0]));

    vloop_ontime_s4 = 18'h09600;
    wait_rise(0);
    cycles(2);
    vloop_ontime_s4 = 18'h00000;
    wait_fall(0);
    check(mon_last_width[0] == int'(min_on), $sformatf(
          "zero on-time gave %0d cycles", mon_last_width[0]));
    set_defaults();
  endtask

  // OVERRIDES
  task automatic settle_pin(int ch, logic [1:0] expected, string what);
    cycles(2 * 40 + 4);
    check(pwm[2*ch+:2] == expected, $sformatf("%s: channel %0d pin %b", what, ch, pwm[2*ch+:2]));
  endtask

  task automatic test_overrides();
    $display("overrides");
    set_defaults();
    wait_rise(0);
    ch_force_low[0] = 1'b1;
    wait_fall(0);
    check(mon_last_width[0] == int'(min_on), $sformatf(
          "force low cut the pulse at %0d cycles", mon_last_width[0]));
    cycles(1);
    check(pwm[1:0] == PIN_LOW, "force low did not give low");
    ch_force_low[0] = 1'b0;

    wait_fall(0);
    ch_force_on[0] = 1'b1;
    wait_rise(0);
    check(mon_last_off[0] == int'(min_off), $sformatf(
          "force on came %0d cycles after the fall", mon_last_off[0]));
    ch_force_on[0]  = 1'b0;

    ch_force_tri[0] = 1'b1;
    ch_force_low[0] = 1'b1;
    ch_force_on[0]  = 1'b1;
    settle_pin(0, PIN_TRI, "tri over low and on");
    ch_force_tri[0] = 1'b0;
    settle_pin(0, PIN_LOW, "low over on");
    ch_force_low[0] = 1'b0;
    ch_charge[0] = 1'b1;
    settle_pin(0, PIN_HIGH, "on over charge");
    ch_force_on[0] = 1'b0;
    ch_enable[0]   = 1'b0;
    ch_charge[0]   = 1'b0;
    settle_pin(0, PIN_TRI, "idle");

    // charge mode
    ch_charge[0] = 1'b1;
    ch_enable[0] = 1'b1;
    wait_frame_start();
    wait_fall(0);
    wait_fall(0);
    check(mon_last_rise_pos[0] == 1, $sformatf("charge pulse rose at %0d", mon_last_rise_pos[0]));
    check(mon_last_width[0] == 100, $sformatf("charge pulse is %0d cycles", mon_last_width[0]));
    ch_charge[0] = 1'b0;

    // min on and off against every override
    min_on = 8'd30;
    min_off = 8'd25;
    for (int round = 0; round < 200; round++) begin
      ch_force_on[0] = 1'($urandom);
      ch_force_low[0] = 1'($urandom);
      ch_force_tri[0] = ($urandom % 4) == 0;
      ch_cut[0] = 1'($urandom);
      cycles(pick(1, 40));
    end
    set_defaults();
  endtask

  task automatic test_cut();
    $display("cut");
    set_defaults();
    vloop_ontime_s4 = 18'h12c00;  // 300.0
    wait_rise(0);
    cycles(50);
    ch_cut[0] = 1'b1;
    @(negedge clk);
    ch_cut[0] = 1'b0;
    wait_fall(0);
    check(mon_last_width[0] == 52, $sformatf("cut pulse is %0d cycles", mon_last_width[0]));

    wait_rise(0);
    ch_cut[0] = 1'b1;
    @(negedge clk);
    ch_cut[0] = 1'b0;
    wait_fall(0);
    check(mon_last_width[0] == int'(min_on), $sformatf(
          "early cut pulse is %0d cycles", mon_last_width[0]));

    ch_cut[0] = 1'b1;
    wait_fall(0);
    wait_fall(0);
    check(mon_last_width[0] == int'(min_on), $sformatf(
          "held cut pulse is %0d cycles", mon_last_width[0]));
    ch_cut[0] = 1'b0;
    set_defaults();
  endtask

  // CUT IN FORCE ON
  // Waits until every pin has been high for at least the minimum on time.
  task automatic wait_all_on();
    int run;
    run = 0;
    while (run <= int'(min_on)) begin
      @(negedge clk);
      run = (high == '1) ? run + 1 : 0;
    end
  endtask

  // Follows a cut pin from its fall: it stays low until a frame start finds
  // it low, then goes high once it has been low for the minimum off time.
  task automatic follow_release(int ch, int cut_cycles, int others_from, string what);
    int off_run;
    bit released;
    bit rose;
    off_run = 0;
    released = 1'b0;
    rose = 1'b0;
    for (int step = 0; step < 3000 && !rose; step++) begin
      bit want_high;
      off_run++;
      if (frame_start) released = 1'b1;
      want_high = released && off_run >= int'(min_off);
      if (step + 1 >= cut_cycles) ch_cut[ch] = 1'b0;
      for (int other = 0; other < P; other++) begin
        if (other != ch && other >= others_from) begin
          check(pwm[2*other+:2] == PIN_HIGH, $sformatf(
                "%s: channel %0d left high after a cut on channel %0d", what, other, ch));
        end
      end
      @(negedge clk);
      if (pwm[2*ch+:2] == PIN_HIGH) begin
        check(want_high, $sformatf(
              "%s: channel %0d back on after %0d cycles, before its release", what, ch, off_run));
        rose = 1'b1;
      end else begin
        check(pwm[2*ch+:2] == PIN_LOW, $sformatf("%s: channel %0d not low while cut", what, ch));
        check(!want_high, $sformatf(
              "%s: channel %0d still off %0d cycles after its release", what, ch, off_run));
      end
    end
    check(rose, $sformatf("%s: channel %0d never came back on", what, ch));
  endtask

  task automatic wait_pin_high(int ch);
    do @(negedge clk); while (pwm[2*ch+:2] != PIN_HIGH);
  endtask

  // Cuts a pin in the cycle after it rose and returns its width. The cut is
  // held while the pin is high, or given for one cycle.
  task automatic cut_early(int ch, bit held, output int width);
    wait_pin_high(ch);
    ch_cut[ch] = 1'b1;
    width = 1;
    do begin
      @(negedge clk);
      if (!held) ch_cut[ch] = 1'b0;
      width++;
    end while (pwm[2*ch+:2] == PIN_HIGH && width < 1000);
    width--;
  endtask

  task automatic test_force_cut();
    int ch;
    int hold;
    int width;
    $display("cut in force on");
    set_defaults();
    ch_enable = '0;

    // at random points, with the pin past its minimum on time
    for (int round = 0; round < 24; round++) begin
      ch = pick(0, P - 1);
      min_on = 8'(pick(0, 40));
      min_off = 8'(pick(0, 40));
      ch_force_on = '1;
      wait_all_on();
      cycles(pick(0, 600));
      hold = pick(1, 3);
      ch_cut[ch] = 1'b1;
      @(negedge clk);
      check(pwm[2*ch+:2] == PIN_LOW, $sformatf(
            "cut on channel %0d in force on took more than 1 cycle", ch));
      follow_release(ch, hold, 0, "random cut");
    end

    // early in the pulse, ended at the minimum on time
    min_on  = 8'd20;
    min_off = 8'd10;
    for (ch = 0; ch < P; ch++) begin
      ch_force_on = '0;
      wait_count(100);
      ch_force_on = '1;
      cut_early(ch, 1'b1, width);
      check(width == int'(min_on), $sformatf("early cut on channel %0d gave %0d cycles", ch, width
            ));
      follow_release(ch, 2, 0, "early cut");
    end

    // a frame start inside the minimum on time does not release the hold
    ch_force_on = '0;
    wait_frame_start();
    wait_count(int'(PERIOD_DEFAULT >> KVR_FRAC_W) - 8);
    ch_force_on[0] = 1'b1;
    cut_early(0, 1'b0, width);
    check(width == int'(min_on), $sformatf("cut across the frame start gave %0d cycles", width));
    check(frame_count < 30, "cut across the frame start ended in the wrong frame");
    follow_release(0, 1, P, "cut across the frame start");
    check(mon_last_off[0] > 400, $sformatf(
          "cut across the frame start came back on after %0d cycles", mon_last_off[0]));

    // the hold ends with force on
    ch_force_on = '1;
    wait_all_on();
    wait_count(100);
    ch_cut[0] = 1'b1;
    @(negedge clk);
    ch_cut[0] = 1'b0;
    ch_force_on[0] = 1'b0;
    ch_force_low[0] = 1'b1;
    cycles(int'(min_off) + 2);
    ch_force_low[0] = 1'b0;
    ch_force_on[0]  = 1'b1;
    do @(negedge clk); while (pwm[1:0] != PIN_HIGH && !frame_start);
    check(!frame_start, "hold outlived force on");
    set_defaults();
  endtask

  task automatic test_force_cut_random();
    int one_shot;
    $display("random cuts in force on");
    set_defaults();
    ch_force_on = '1;
    for (int cycle = 0; cycle < RANDOM_CYCLES / 2; cycle++) begin
      @(negedge clk);
      lock_adjust_valid = 1'b0;
      if (pick(0, 1999) == 0) lock_period = KVR_TIME_W'(pick(18'h11b55, 18'h2c455));
      if (pick(0, 1999) == 0) begin
        lock_adjust = KVR_COUNT_W'(pick(-40, 40));
        lock_adjust_valid = 1'b1;
      end
      if (pick(0, 2999) == 0) min_on = 8'(pick(0, 40));
      if (pick(0, 2999) == 0) min_off = 8'(pick(0, 40));
      for (int ch = 0; ch < P; ch++) begin
        if (ch_cut[ch] ? pick(0, 3) == 0 : pick(0, 149) == 0) ch_cut[ch] = ~ch_cut[ch];
      end
      one_shot = pick(0, 1999);
      if (one_shot < 3 * P) begin
        case (one_shot % 3)
          0: ch_force_on[one_shot/3] = ~ch_force_on[one_shot/3];
          1: ch_force_low[one_shot/3] = ~ch_force_low[one_shot/3];
          default: ch_enable[one_shot/3] = ~ch_enable[one_shot/3];
        endcase
      end
      if (pick(0, 39999) == 0) reset_now(pick(1, 4));
    end
    set_defaults();
  endtask

  // RESET
  task automatic reset_now(int hold);
    #2 rst_n = 1'b0;
    #1 check(pwm == '0, "pins not tri-stated at reset");
    cycles(hold);
    rst_n = 1'b1;
  endtask

  task automatic test_reset();
    $display("reset in operation");
    set_defaults();
    wait_rise(0);
    cycles(10);
    reset_now(3);
    check(frame_start && frame_count == 0, "no frame start after reset");
    wait_rise(0);
    check(mon_last_off[0] >= int'(min_off), "first pulse after reset broke min off");
    set_defaults();
    wait_count(300);
    ch_force_on = '1;
    cycles(5);
    reset_now(1);
    ch_force_on = '0;
    wait_frame_start();
  endtask

  // RANDOM
  task automatic test_random();
    int one_shot;
    $display("random");
    set_defaults();
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      @(negedge clk);
      lock_adjust_valid = 1'b0;
      enum_frame_align = 1'b0;
      lock_load = 1'b0;
      ch_cut = '0;
      if (pick(0, 2999) == 0) lock_period = KVR_TIME_W'(pick(18'h11b55, 18'h2c455));
      if (pick(0, 1999) == 0) begin
        lock_adjust = KVR_COUNT_W'(pick(0, 9) == 0 ? pick(-512, 511) : pick(-40, 40));
        lock_adjust_valid = 1'b1;
      end
      if (pick(0, 7999) == 0) enum_frame_align = 1'b1;
      if (pick(0, 7999) == 0) begin
        lock_load = 1'b1;
        lock_load_count = KVR_COUNT_W'(pick(1, 1023));
      end
      if (pick(0, 499) == 0) begin
        lock_offset[pick(0, P-1)*KVR_TIME_W+:KVR_TIME_W] = KVR_TIME_W'(pick(0, 18'h11800));
      end
      if (pick(0, 49) == 0) vloop_ontime_s4 = KVR_TIME_W'(pick(0, 18'h2d000));
      if (pick(0, 399) == 0)
        share_trim[pick(0, P-1)*KVR_TRIM_W+:KVR_TRIM_W] = KVR_TRIM_W'($urandom);
      if (pick(0, 1999) == 0) min_on = 8'(pick(0, 40));
      if (pick(0, 1999) == 0) min_off = 8'(pick(0, 40));
      if (pick(0, 2999) == 0) charge_ontime = KVR_TIME_W'(pick(0, 18'h2d000));
      one_shot = pick(0, 299);
      if (one_shot < 6 * P) begin
        case (one_shot % 6)
          0: ch_enable[one_shot/6] = ~ch_enable[one_shot/6];
          1: ch_charge[one_shot/6] = ~ch_charge[one_shot/6];
          2: ch_force_on[one_shot/6] = ~ch_force_on[one_shot/6];
          3: ch_force_low[one_shot/6] = ~ch_force_low[one_shot/6];
          4: ch_force_tri[one_shot/6] = ~ch_force_tri[one_shot/6];
          default: ch_cut[one_shot/6] = 1'b1;
        endcase
      end
      if (pick(0, 19999) == 0) reset_now(pick(1, 4));
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dpwm PHASES_PER_DIE=%0d DITHER_BITS=%0d seed=%0d", P, DITHER_BITS, seed);

    // random inputs into a random start state, then reset
    rst_n = 1'b0;
    randomize_inputs();
    cycles(4);
    set_defaults();
    cycles(2);
    rst_n = 1'b1;
    checking = 1'b1;

    test_frames();
    test_adjust();
    test_offsets();
    test_frame_start_change();
    test_ontime_dither();
    test_trim_clamp();
    test_live_ontime();
    test_overrides();
    test_cut();
    test_force_cut();
    test_force_cut_random();
    test_reset();
    test_random();
    cycles(10);

    $display("compared %0d cycles with the model, %0d mismatches, %0d check errors",
             compared_cycles, model_errors, check_errors + reset_errors);
    if (model_errors == 0 && check_errors == 0 && reset_errors == 0 && compared_cycles > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (20_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog at 20,000,000 cycles");
    $finish;
  end

endmodule
