`timescale 1ns / 1fs

module tb_lock_tlm #(
    parameter int PHASES_PER_DIE = 4
);
  import kvr_lock_tlm_pkg::*;

  localparam int P = PHASES_PER_DIE;
  localparam real CLK_NS = 2.353;
  localparam real LINE_NS = 10.0;
  localparam int FRAMES = 2000;

  // SETTINGS, the register reset values
  localparam logic [17:0] PERIOD = 18'h21340;  // 531.25 counts
  localparam int SYNC_WIDTH = 16;
  localparam int LINE_DELAY = 5;
  localparam int CAPTURE = 32;
  localparam int MAX_SLEW = 8;
  localparam int LOG2_M = 4;
  localparam int LOSS_COUNT = 2;
  localparam int ZERO_BIN = 1;
  localparam int FALLBACK_BIN = 2;
  localparam int BLACKOUT = 8;
  localparam int E = 3 + LINE_DELAY;  // leader frame start to the fall seen
  localparam int PHASE_LIMIT = 3;

  // CLOCKS AND RESET
  // The leader's clock is faster than the die's by ppm parts per million
  // (slower when negative). A 1 fs step resolves 50 ppm of a 2.353 ns cycle.
  int   ppm;
  real  leader_half_ns;
  logic clk = 1'b0;
  logic leader_clk = 1'b0;
  logic rst_n = 1'b0;

  initial forever #(CLK_NS / 2.0) clk = ~clk;

  initial begin
    wait (leader_half_ns > 0.0);
    forever #(leader_half_ns) leader_clk = ~leader_clk;
  end

  // STAND-IN LEADER
  // Frames of the period setting with the 8-bit fraction accumulator of the
  // timebase, and a flop that pulls SYNC from the cycle after each frame
  // start for the pulse width.
  int leader_count;
  int leader_last;
  logic [7:0] leader_acc;
  int leader_pull_left;
  logic leader_pull;
  longint leader_frames;
  logic leader_stop = 1'b0;  // SYNC dead from the next frame start
  logic sync_line = 1'b1;

  always @(posedge leader_clk or negedge rst_n)
    if (!rst_n) begin
      leader_count <= 0;
      leader_last <= PERIOD[17:8] - 1;
      leader_acc <= 8'd0;
      leader_pull <= 1'b0;
      leader_pull_left <= 0;
      leader_frames <= 0;
    end else begin
      if (leader_count == 0) begin
        logic [8:0] sum;
        sum = leader_acc + PERIOD[7:0];
        leader_acc <= sum[7:0];
        leader_last <= PERIOD[17:8] + sum[8] - 1;
        leader_pull <= !leader_stop;
        leader_pull_left <= SYNC_WIDTH - 1;
        leader_frames <= leader_frames + 1;
      end else if (leader_pull_left > 0) begin
        leader_pull_left <= leader_pull_left - 1;
      end else begin
        leader_pull <= 1'b0;
      end
      leader_count <= (leader_count != 0 && leader_count >= leader_last) ? 0 : leader_count + 1;
    end

  // transport delay of the line, released while the pull is unknown
  always @(leader_pull) sync_line <= #(LINE_NS) (leader_pull !== 1'b1);

  // LINE SYNCHRONIZER
  logic sync_meta;
  logic sync_sync;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      sync_meta <= 1'b1;
      sync_sync <= 1'b1;
    end else begin
      sync_meta <= sync_line;
      sync_sync <= sync_meta;
    end

  // STAND-IN TIMEBASE
  // The die's timebase as the DPWM specification gives it: the period is
  // taken from lock_period_o at each frame start, and an adjustment moves
  // the end of the frame in progress, or of the next one when it comes in
  // the closing cycle.
  int frame_count;
  int frame_last;
  int pending_adjust;
  logic [7:0] frame_acc;
  wire frame_start = (frame_count == 0);

  wire [17:0] lock_period;
  wire signed [9:0] lock_adjust;
  wire lock_adjust_valid;
  wire [18*P-1:0] lock_offset;
  wire lock_locked;
  wire lock_fallback;
  wire signed [17:0] lock_trim;
  wire sync_pull;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      frame_count <= 0;
      frame_last <= 1;
      frame_acc <= 8'd0;
      pending_adjust <= 0;
    end else begin
      int last;
      bit closing;
      last = frame_last;
      if (frame_count == 0) begin
        logic [8:0] sum;
        sum = frame_acc + lock_period[7:0];
        frame_acc <= sum[7:0];
        last = lock_period[17:8] + sum[8] - 1 + pending_adjust;
        pending_adjust <= 0;
      end
      closing = frame_count != 0 && frame_count >= last;
      if (lock_adjust_valid) begin
        if (closing) pending_adjust <= pending_adjust + lock_adjust;
        else begin
          last = last + lock_adjust;
          if (last <= frame_count) last = frame_count + 1;
        end
      end
      if (last > 1023) last = 1023;
      if (last < 1) last = 1;
      frame_last  <= last;
      frame_count <= closing ? 0 : frame_count + 1;
    end

  // UNIT UNDER TEST
  logic [5*P-1:0] slots;
  always_comb for (int n = 0; n < P; n++) slots[5*n+:5] = 5'(n);

  kvr_lock #(
      .PHASES_PER_DIE(P)
  ) u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .period_i(PERIOD),
      .sync_width_i(8'(SYNC_WIDTH)),
      .line_delay_i(8'(LINE_DELAY)),
      .capture_window_i(8'(CAPTURE)),
      .max_slew_i(8'(MAX_SLEW)),
      .log2_m_i(4'(LOG2_M)),
      .loss_count_i(4'(LOSS_COUNT)),
      .zero_bin_i(8'(ZERO_BIN)),
      .fallback_bin_i(8'(FALLBACK_BIN)),
      .blackout_i(8'(BLACKOUT)),
      .enum_leader_i(1'b0),
      .enum_sync_en_i(1'b1),
      .enum_phases_i(6'(P)),
      .enum_cfg_switch_i(1'b0),
      .enum_acquire_i(1'b0),
      .enum_leader_index_i(3'd0),
      .seq_slot_i(slots),
      .seq_slot_valid_i({P{1'b1}}),
      .seq_next_phases_i(6'd0),
      .seq_next_slot_i({5 * P{1'b0}}),
      .seq_next_slot_valid_i({P{1'b0}}),
      .seq_next_ready_i(1'b0),
      .seq_move_i(1'b0),
      .seq_full_phases_i('0),
      .seq_full_slot_i('0),
      .seq_full_slot_valid_i('0),
      .seq_full_held_i(1'b0),
      .share_full_i(1'b0),
      .enum_exchange_i(1'b0),
      .enum_shed_held_i(1'b0),
      .dpwm_frame_start_i(frame_start),
      .dpwm_frame_count_i(10'(frame_count)),
      .sync_sync_i(sync_sync),
      .sync_pull_o(sync_pull),
      .link_rx_sync_i(1'b0),
      .link_rx_quiet_i(1'b0),
      .rx_valid_i(1'b0),
      .rx_type_i(4'd0),
      .rx_timed_i(1'b0),
      .rx_own_i(1'b0),
      .lock_period_o(lock_period),
      .lock_adjust_o(lock_adjust),
      .lock_adjust_valid_o(lock_adjust_valid),
      .lock_offset_o(lock_offset),
      .lock_slot_valid_o(),
      .lock_load_o(),
      .lock_load_count_o(),
      .lock_locked_o(lock_locked),
      .lock_fallback_o(lock_fallback),
      .lock_trim_o(lock_trim),
      .lock_timed_o(),
      .lock_mark_ready_o(),
      .lock_full_switch_o()
  );

  // RESULTS
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string name, input string detail = "");
    checks++;
    if (ok) begin
      $display("CHECK PASS %s %s", name, detail);
    end else begin
      errors++;
      $display("CHECK FAIL %s %s", name, detail);
    end
  endtask

  // WATCHDOG
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(CLK_NS * 545.0 * (FRAMES + 40));
    $display("CHECK FAIL watchdog cycle limit reached at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

  // CAPTURE WINDOWS AND EXPECTED OUTPUTS
  // Every cycle is judged at the falling clock edge, where cycle c holds
  // the values that the rising edge c launched. Falls, windows, phase
  // errors and adjustments follow the lock specification, and each closing
  // fall gives the model's trim from cycle Y + 8 (S + 8 for a fall of the
  // early part) and the period from one cycle later.
  typedef struct {
    longint at;
    longint value;
  } timed_t;

  kvr_lock_comp_t comp;
  timed_t trim_updates[$];
  timed_t adjusts[$];
  longint trim_expected;
  longint trim_previous;
  longint last_fall;
  longint early_fall;
  longint frame_begin;
  bit accepted;
  bit frame_seen;
  bit sync_last;
  int windows, first_windows, missed, trim_errors, period_errors, adjust_errors, pull_errors;
  int accepted_falls, late_windows, worst_phase;
  int misses_in_row;
  bit lost;
  longint trim_before_loss;

  task automatic accept(input longint y, input longint effect_at);
    kvr_lock_window_t window;
    longint e;
    e = y - (frame_begin + E);
    accepted = 1'b1;
    accepted_falls++;
    misses_in_row = 0;
    adjusts.push_back('{effect_at + 3, (e > MAX_SLEW) ? MAX_SLEW : (e < -MAX_SLEW) ? -MAX_SLEW : e
                      });
    if (windows >= 2) begin
      if ((e < 0 ? -e : e) > worst_phase) worst_phase = int'(e < 0 ? -e : e);
    end
    if (comp_fall(comp, y, longint'(PERIOD), LOG2_M, ZERO_BIN, window)) begin
      windows++;
      if (window.first) first_windows++;
      trim_updates.push_back('{effect_at + 8, window.trim_after});
      $display("window %0d closed by the fall at %0d: C %0d, D %0d, trim %0d to %0d%s", windows, y,
               window.count, window.difference, window.trim_before, window.trim_after,
               window.first ? " (first)" : "");
    end
  endtask

  initial begin
    comp_reset(comp);
    trim_expected = 0;
    trim_previous = 0;
    last_fall = -1000;
    early_fall = -1;
    frame_begin = -1;
    accepted = 1'b0;
    frame_seen = 1'b0;
    sync_last = 1'b1;
    windows = 0;
    first_windows = 0;
    missed = 0;
    trim_errors = 0;
    period_errors = 0;
    adjust_errors = 0;
    pull_errors = 0;
    accepted_falls = 0;
    late_windows = 0;
    worst_phase = 0;
    misses_in_row = 0;
    lost = 1'b0;
    trim_before_loss = 0;
    forever begin
      bit fall;
      @(negedge clk);
      if (rst_n !== 1'b1) continue;

      // counted falls
      fall = sync_last && !sync_sync && (cycle - last_fall > BLACKOUT);
      if (sync_last && !sync_sync && !fall)
        $display("fall at %0d inside the blackout after %0d", cycle, last_fall);
      sync_last = sync_sync;
      if (fall) last_fall = cycle;

      // frame start: close the last window, then the early part of the new one
      if (frame_start) begin
        if (frame_seen && !accepted) begin
          missed++;
          misses_in_row++;
          comp_discard(comp, 1'b0);
          $display("capture window of the frame from %0d missed", frame_begin);
          // SYNC loss: the held estimate is the trim from fallback on
          if (!lost && misses_in_row == LOSS_COUNT) begin
            lost = 1'b1;
            trim_before_loss = comp.trim;
            if (comp_loss(comp)) trim_updates.push_back('{cycle + 2, comp.trim});
            $display("SYNC lost at %0d, trim %0d held as %0d", cycle, trim_before_loss, comp.trim);
          end
        end
        frame_seen  = 1'b1;
        frame_begin = cycle;
        accepted    = 1'b0;
        if (early_fall >= 0 && cycle - early_fall <= CAPTURE - E) accept(early_fall, cycle);
        early_fall = -1;
      end

      // late part, or a candidate for the next frame's early part
      if (fall && frame_seen) begin
        if (frame_count >= E - CAPTURE && frame_count <= E + CAPTURE) begin
          if (!accepted) begin
            accept(cycle, cycle);
            late_windows++;
          end
        end else if (frame_count > E + CAPTURE) begin
          early_fall = cycle;
        end
      end

      // expected outputs in this cycle
      trim_previous = trim_expected;
      while (trim_updates.size() > 0 && trim_updates[0].at <= cycle) begin
        timed_t update;
        update = trim_updates.pop_front();
        trim_expected = update.value;
      end
      if (longint'(lock_trim) !== trim_expected) begin
        trim_errors++;
        if (trim_errors <= 10)
          $display("cycle %0d: lock_trim_o %0d, model %0d", cycle, lock_trim, trim_expected);
      end
      if (lock_period !== 18'(longint'(PERIOD) + trim_previous)) begin
        period_errors++;
        if (period_errors <= 10)
          $display(
              "cycle %0d: lock_period_o 0x%05h, expected 0x%05h",
              cycle,
              lock_period,
              18'(longint'(PERIOD) + trim_previous)
          );
      end
      if (adjusts.size() > 0 && adjusts[0].at == cycle) begin
        timed_t adjust;
        adjust = adjusts.pop_front();
        if (lock_adjust_valid !== 1'b1 || longint'(lock_adjust) != adjust.value) begin
          adjust_errors++;
          if (adjust_errors <= 10)
            $display(
                "cycle %0d: adjust valid %b value %0d, expected %0d",
                cycle,
                lock_adjust_valid,
                lock_adjust,
                adjust.value
            );
        end
      end else if (lock_adjust_valid !== 1'b0) begin
        adjust_errors++;
        if (adjust_errors <= 10)
          $display(
              "cycle %0d: adjust valid %b value %0d, none expected",
              cycle,
              lock_adjust_valid,
              lock_adjust
          );
      end
      if (sync_pull !== 1'b0 && !leader_stop) pull_errors++;
    end
  end

  // SEQUENCE
  initial begin
    real ideal;
    bit  named;
    named = $value$plusargs("ppm=%d", ppm);
    $display("tb_lock_tlm: leader %0d ppm, PHASES_PER_DIE %0d", ppm, P);
    leader_half_ns = CLK_NS / 2.0 * (1.0 - ppm * 1.0e-6);
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    if (!named) begin
      check(1'b0, "ppm", "no +ppm=N plusarg");
    end else begin
      wait (leader_frames >= FRAMES);
      ideal = -1.0e-6 * ppm * PERIOD;
      check(windows >= FRAMES / (1 << LOG2_M) - 3 && first_windows == 1, "windows", $sformatf(
            "%0d windows closed, %0d of them first windows, %0d capture windows missed",
            windows,
            first_windows,
            missed
            ));
      check(missed == 0, "no_missed_window", $sformatf("%0d missed", missed));
      check(trim_errors == 0, "trim_every_cycle", $sformatf(
            "%0d cycles with lock_trim_o off the model", trim_errors));
      check(period_errors == 0, "period_every_cycle", $sformatf(
            "%0d cycles with lock_period_o not the period plus the trim", period_errors));
      check(adjust_errors == 0, "phase_adjustments", $sformatf(
            "%0d adjustments off the phase loop rule over %0d accepted falls",
            adjust_errors,
            accepted_falls
            ));
      check(pull_errors == 0 && lock_fallback === 1'b0, "follower_releases_sync", $sformatf(
            "%0d cycles pulled, fallback %b", pull_errors, lock_fallback));
      check(lock_locked === 1'b1, "locked", $sformatf("lock_locked_o %b", lock_locked));
      $display("MEASURE trim_final %0d -", trim_expected);
      $display("MEASURE trim_ideal %0.1f -", ideal);
      $display("MEASURE phase_error_counts %0d %0d", worst_phase, PHASE_LIMIT);
      check(worst_phase <= PHASE_LIMIT, "target_phase_error_counts", $sformatf(
            "%0d <= %0d, from window 3 on", worst_phase, PHASE_LIMIT));

      // SYNC dies, and the held estimate over 256 periods becomes the trim
      leader_stop = 1'b1;
      repeat (LOSS_COUNT + 3) @(posedge frame_start);
      @(negedge clk);
      check(lost && lock_fallback === 1'b1, "fallback_after_loss", $sformatf(
            "loss seen by the model %b, lock_fallback_o %b", lost, lock_fallback));
      check(comp.hold_valid && comp.hold_log2 == 8, "hold_span", $sformatf(
            "held estimate valid %b over 2^%0d periods", comp.hold_valid, comp.hold_log2));
      check(trim_errors == 0 && period_errors == 0, "held_trim", $sformatf(
            "lock_trim_o %0d, model %0d, %0d trim and %0d period cycles off the model",
            lock_trim,
            trim_expected,
            trim_errors,
            period_errors
            ));
      $display("MEASURE trim_before_loss %0d -", trim_before_loss);
      $display("MEASURE trim_held %0d -", trim_expected);
      $display("MEASURE trim_held_error_lsb %0.1f -", real'(trim_expected) - ideal);
    end
    $display("RESULT checks %0d failed %0d at cycle %0d", checks, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
