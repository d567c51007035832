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
    if (ontime < low) return low;
    if (ontime > high) return high;
    return ontime;
  endfunction

  // PULSE TRACKING
  logic [1:0] pin_last;
  longint pulse_start;
  longint pulse_width_expected;
  bit pulse_open;
  bit pulse_usable;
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
      pulse_width_expected <= 0;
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
      if (kvr_pid_force_on(model) || model.skip || !run_i || !check_en_i) override_seen <= cycle;

      // pin history, pwm_i holds the value of the last edge
      pin_last <= pwm_i;
      if (pwm_i == PIN_HIGH && pin_last == PIN_LOW) begin
        pulse_open <= 1'b1;
        pulse_start <= cycle;
        pulse_width_expected <= width;
        pulse_usable <= cycle - width_changed > MARGIN && cycle - override_seen > MARGIN + 4;
      end else if (pwm_i == PIN_HIGH && pin_last == PIN_HIGH && pulse_open) begin
        if (width != pulse_width_expected || cycle - override_seen <= MARGIN + 4)
          pulse_usable <= 1'b0;
      end else if (pulse_open && pin_last == PIN_HIGH) begin
        pulse_open <= 1'b0;
        if (pulse_usable && pwm_i == PIN_LOW && width == pulse_width_expected) begin
          pulses_checked_o <= pulses_checked_o + 1;
          if (cycle - pulse_start != pulse_width_expected) begin
            errors_o <= errors_o + 1;
            if (errors_o < MAX_REPORTS)
              $display(
                  "ERROR kvr_pid_monitor cycle %0d: pulse width %0d, expected %0d (on-time %0d/256, period %0d/256)",
                  cycle,
                  cycle - pulse_start,
                  pulse_width_expected,
                  trimmed,
                  cfg.period
              );
            if (!failed_once) $display("TEST FAILED: compensator pulse width");
            failed_once <= 1'b1;
          end
        end else begin
          pulses_skipped_o <= pulses_skipped_o + 1;
        end
      end
    end
  end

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
