module kvr_pid_monitor #(
    parameter int PHASES_PER_DIE = 1,
    parameter int DITHER_BITS = 0,
    parameter int MIN_PULSES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic signed [8:0] verr_i,
    input logic verr_valid_i,
    input logic [1:0] pwm_i,
    input logic [15:0] kp_i,
    input logic [15:0] ki_i,
    input logic [15:0] kd_i,
    input logic [7:0] step_window_i,
    input logic [7:0] release_window_i,
    input logic [15:0] step_limit_i,
    input logic [15:0] step_bump_i,
    input logic [15:0] softstart_step_i,
    input logic [17:0] period_i,
    input logic [7:0] min_on_i,
    input logic [7:0] min_off_i,
    input logic run_i,
    input logic softstart_i,
    input logic signed [15:0] share_err_i,
    input logic integ_hold_i,
    input logic alert_sync_i,
    input logic check_en_i,
    output int pulses_checked_o,
    output int pulses_skipped_o,
    output int errors_o
);
  import kvr_pid_tlm_pkg::*;

  localparam logic [1:0] PIN_HIGH = 2'b10;
  localparam logic [1:0] PIN_LOW = 2'b01;
  localparam int MARGIN = 2;  // cycles of stable on-time around a compared pulse
  localparam int MAX_REPORTS = 20;

  // BUILD CHECK
  initial begin
    if (PHASES_PER_DIE != 1 || DITHER_BITS != 0) begin
      $display(
          "TEST FAILED: kvr_pid_monitor needs PHASES_PER_DIE 1 and DITHER_BITS 0, got %0d and %0d",
          PHASES_PER_DIE, DITHER_BITS);
      $fatal(1);
    end
  end

  // MODEL
  kvr_pid_state_t model;
  longint trimmed;  // edge 5 register, 10.8 counts
  longint width;  // whole counts reaching the pin
  longint width_changed;
  longint cycle;
  longint override_seen;

  function automatic longint trim_clamp(longint ontime, longint period, longint min_on,
                                        longint min_off);
    longint low;
    longint high;
    low  = min_on <<< 8;
    high = period - (min_off <<< 8);
    if (ontime >= high) return high;
    if (ontime < low) return low;
    return ontime;
  endfunction

  // PULSE TRACKING
  // The channel ends a pulse at the first edge at which the cycles already
  // high reach the live width, so the check follows every width change
  // inside the pulse.
  logic [1:0] pin_last;
  longint pulse_cycles;
  longint pulse_start;
  bit pulse_open;
  bit pulse_usable;
  bit expect_low;
  bit failed_once;

  always @(posedge clk or negedge rst_n) begin
    kvr_pid_in_t inputs;
    kvr_pid_cfg_t cfg;
    longint next_trimmed;
    longint next_width;
    if (!rst_n) begin
      kvr_pid_reset(model);
      trimmed <= 0;
      width <= 0;
      width_changed <= 0;
      cycle <= 0;
      override_seen <= -1000;
      pin_last <= 2'b00;
      pulse_open <= 1'b0;
      pulse_usable <= 1'b0;
      pulse_start <= 0;
      pulse_cycles = 0;
      expect_low <= 1'b0;
      pulses_checked_o <= 0;
      pulses_skipped_o <= 0;
      errors_o <= 0;
      failed_once <= 1'b0;
    end else begin
      inputs.rst_n = 1'b1;
      inputs.valid = verr_valid_i;
      inputs.verr = int'(verr_i);
      inputs.run = run_i;
      inputs.softstart = softstart_i;
      inputs.share_err = longint'(share_err_i);
      inputs.integ_hold = integ_hold_i;
      inputs.alert_sync = alert_sync_i;
      cfg.kp = longint'(kp_i);
      cfg.ki = longint'(ki_i);
      cfg.kd = longint'(kd_i);
      cfg.step_window = longint'(step_window_i);
      cfg.release_window = longint'(release_window_i);
      cfg.step_limit = longint'(step_limit_i);
      cfg.step_bump = longint'(step_bump_i);
      cfg.softstart_step = longint'(softstart_step_i);
      cfg.period = longint'(period_i);

      // edge 5 takes the edge 4 value held before this edge
      next_trimmed = trim_clamp(model.ontime, cfg.period, longint'(min_on_i), longint'(min_off_i));
      next_width = next_trimmed >>> 8;
      kvr_pid_edge(model, cfg, inputs);
      trimmed <= next_trimmed;
      width   <= next_width;
      if (next_width != width) width_changed <= cycle;
      cycle <= cycle + 1;
      if (kvr_pid_force_on(model, run_i) || kvr_pid_skip(model, run_i) || !run_i || !check_en_i)
        override_seen <= cycle;

      // pin history, pwm_i holds the value of the last edge
      pin_last <= pwm_i;
      if (pwm_i == PIN_HIGH && !pulse_open) begin
        pulse_open  <= pin_last == PIN_LOW;
        pulse_start <= cycle;
        pulse_cycles = 1;
        pulse_usable <= cycle - override_seen > MARGIN + 4;
        expect_low   <= pulse_cycles >= width && pulse_cycles >= longint'(min_on_i);
      end else if (pwm_i == PIN_HIGH && pulse_open) begin
        pulse_cycles = pulse_cycles + 1;
        if (cycle - override_seen <= MARGIN + 4) pulse_usable <= 1'b0;
        else if (pulse_usable && expect_low) begin
          report_width(pulse_cycles - 1, "pulse not ended");
          pulse_usable <= 1'b0;
        end
        expect_low <= pulse_cycles >= width && pulse_cycles >= longint'(min_on_i);
      end else if (pulse_open) begin
        pulse_open <= 1'b0;
        if (pulse_usable && pwm_i == PIN_LOW && cycle - override_seen > MARGIN + 4) begin
          pulses_checked_o <= pulses_checked_o + 1;
          if (!expect_low) report_width(pulse_cycles, "pulse ended early");
        end else begin
          pulses_skipped_o <= pulses_skipped_o + 1;
        end
      end
    end
  end

  task automatic report_width(longint high_cycles, string what);
    errors_o <= errors_o + 1;
    if (errors_o < MAX_REPORTS)
      $display(
          "ERROR kvr_pid_monitor cycle %0d: %s after %0d cycles, width %0d (on-time %0d/256)",
          cycle,
          what,
          high_cycles,
          width,
          trimmed
      );
    if (!failed_once) $display("TEST FAILED: compensator pulse width");
    failed_once <= 1'b1;
  endtask

  final begin
    $display("kvr_pid_monitor: %0d pulses compared, %0d not comparable, %0d errors",
             pulses_checked_o, pulses_skipped_o, errors_o);
    if (pulses_checked_o < MIN_PULSES)
      $display(
          "TEST FAILED: kvr_pid_monitor compared %0d pulses, fewer than %0d",
          pulses_checked_o,
          MIN_PULSES
      );
  end

endmodule
