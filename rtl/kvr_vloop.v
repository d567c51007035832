// Voltage loop: PID, soft-start and load-step handling.
module kvr_vloop (
    clk,
    rst_n,
    verr_i,
    verr_valid_i,
    kp_i,
    ki_i,
    kd_i,
    step_window_i,
    release_window_i,
    step_limit_i,
    step_bump_i,
    softstart_step_i,
    period_i,
    enum_run_i,
    enum_softstart_i,
    share_err_i,
    integ_hold_i,
    alert_sync_i,
    alert_pull_o,
    vloop_ontime_s4_o,
    vloop_force_on_o,
    vloop_skip_o,
    vloop_regulating_o,
    vloop_step_event_o,
    vloop_release_event_o
);
  `include "kvr_widths.vh"

  input wire clk;
  input wire rst_n;

  // ERROR SAMPLES
  input wire signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // SETTINGS
  input wire [KVR_GAIN_W-1:0] kp_i;
  input wire [KVR_GAIN_W-1:0] ki_i;
  input wire [KVR_GAIN_W-1:0] kd_i;
  input wire [7:0] step_window_i;  // error LSB
  input wire [7:0] release_window_i;  // error LSB, magnitude
  input wire [15:0] step_limit_i;  // all-on limit, cycles
  input wire [15:0] step_bump_i;  // on-time LSB
  input wire [15:0] softstart_step_i;  // 2^-8 error LSB per sample
  input wire [KVR_TIME_W-1:0] period_i;

  // DIE STATE
  input wire enum_run_i;  // regulate
  input wire enum_softstart_i;  // start soft-start
  input wire signed [KVR_SHARE_ERR_W-1:0] share_err_i;  // integrator units per sample
  input wire integ_hold_i;  // freeze the integrator

  // ALERT LINE
  input wire alert_sync_i;  // low while any die pulls
  output wire alert_pull_o;

  // OUTPUTS
  output wire [KVR_TIME_W-1:0] vloop_ontime_s4_o;
  output wire vloop_force_on_o;  // all-on, local or remote
  output wire vloop_skip_o;  // load release, skip pulses
  output wire vloop_regulating_o;  // soft-start done
  output wire vloop_step_event_o;
  output wire vloop_release_event_o;

endmodule
