module kvr_vloop_checker #(
    parameter int TIME_W  = 18,
    parameter int INTEG_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic enum_run_i,
    input logic integ_hold_i,
    input logic vloop_preload_i,
    input logic [TIME_W-1:0] period_i,
    input logic [TIME_W-1:0] vloop_ontime_s4_o,
    input logic vloop_force_on_o,
    input logic vloop_skip_o,
    input logic alert_pull_o,
    input logic vloop_step_event_o,
    input logic vloop_release_event_o,
    input logic vloop_regulating_o,
    input logic vloop_local_q,
    input logic vloop_valid_s3,
    input logic signed [INTEG_W-1:0] vloop_integ_q
);

  localparam int IntegBound = 2 ** 26;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ON-TIME
  ontime_within_period :
  assert property (vloop_valid_s3 && enum_run_i |=> vloop_ontime_s4_o <= $past(period_i))
  else $error("on-time %0d above the period", vloop_ontime_s4_o);

  ontime_held_between_samples :
  assert property (!vloop_valid_s3 && !vloop_preload_i && enum_run_i |=> $stable(vloop_ontime_s4_o))
  else $error("on-time changed without a sample at edge 4");

  ontime_preload_within_period :
  assert property (vloop_preload_i && enum_run_i |=> vloop_ontime_s4_o <= $past(period_i))
  else $error("preloaded on-time %0d above the period", vloop_ontime_s4_o);

  ontime_zero_when_stopped :
  assert property (!enum_run_i |=> vloop_ontime_s4_o == '0)
  else $error("on-time not cleared while stopped");

  // ALL-ON, ALERT AND SKIP
  force_on_only_running :
  assert property (vloop_force_on_o |-> enum_run_i)
  else $error("all-on requested while not running");

  skip_only_running :
  assert property (vloop_skip_o |-> enum_run_i && !vloop_force_on_o)
  else $error("skip while stopped or during all-on");

  alert_only_local :
  assert property (alert_pull_o |-> vloop_local_q && vloop_force_on_o)
  else $error("ALERT pulled without a local all-on");

  step_event_starts_all_on :
  assert property (vloop_step_event_o |-> vloop_local_q && !$past(vloop_local_q))
  else $error("step event without an all-on start");

  detectors_need_regulation :
  assert property (vloop_step_event_o || vloop_release_event_o |-> $past(vloop_regulating_o))
  else $error("detector fired outside regulation");

  // INTEGRATOR
  integ_frozen_on_hold :
  assert property (integ_hold_i && !vloop_preload_i && enum_run_i |=> $stable(vloop_integ_q))
  else $error("integrator moved under hold");

  integ_zero_when_stopped :
  assert property (!enum_run_i |=> vloop_integ_q == '0)
  else $error("integrator not cleared while stopped");

  integ_bounded :
  assert property (vloop_integ_q < IntegBound && vloop_integ_q > -IntegBound)
  else $error("integrator %0d outside its bound", vloop_integ_q);

  // COVERAGE
  cover_step :
  cover property (vloop_step_event_o);
  cover_release :
  cover property (vloop_release_event_o);
  cover_hold_during_sample :
  cover property (vloop_valid_s3 && integ_hold_i);
  cover_preload_under_hold :
  cover property (vloop_preload_i && integ_hold_i && enum_run_i);
  cover_full_on_time :
  cover property (vloop_valid_s3 ##1 vloop_ontime_s4_o == period_i);

endmodule

bind kvr_vloop kvr_vloop_checker #(
    .TIME_W (KVR_TIME_W),
    .INTEG_W(KVR_INTEG_W)
) u_vloop_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .enum_run_i           (enum_run_i),
    .integ_hold_i         (integ_hold_i),
    .vloop_preload_i      (vloop_preload_i),
    .period_i             (period_i),
    .vloop_ontime_s4_o    (vloop_ontime_s4_o),
    .vloop_force_on_o     (vloop_force_on_o),
    .vloop_skip_o         (vloop_skip_o),
    .alert_pull_o         (alert_pull_o),
    .vloop_step_event_o   (vloop_step_event_o),
    .vloop_release_event_o(vloop_release_event_o),
    .vloop_regulating_o   (vloop_regulating_o),
    .vloop_local_q        (vloop_local_q),
    .vloop_valid_s3       (vloop_valid_s3),
    .vloop_integ_q        (vloop_integ_q)
);
