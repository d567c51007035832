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
    vloop_preload_i,
    vloop_preload_value_i,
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
  input signed [KVR_VERR_W-1:0] verr_i;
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
  input signed [KVR_SHARE_ERR_W-1:0] share_err_i;  // integrator units per sample
  input wire integ_hold_i;  // freeze the integrator
  input wire vloop_preload_i;  // load the on-time below
  input wire [KVR_TIME_W-1:0] vloop_preload_value_i;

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

  // FORMATS
  localparam VLOOP_LIMIT_W = 16;
  localparam VLOOP_BUMP_W = 16;
  localparam VLOOP_SS_FRAC_W = 8;  // soft-start offset below the error LSB
  localparam VLOOP_SS_W = KVR_VERR_W + VLOOP_SS_FRAC_W;
  localparam VLOOP_CMP_W = KVR_VERR_W + 1;  // error compares and differences
  localparam VLOOP_P_W = KVR_VERR_W + KVR_GAIN_W;
  localparam VLOOP_D_W = VLOOP_CMP_W + KVR_GAIN_W;
  localparam VLOOP_STEP_W = VLOOP_P_W + 1;
  localparam VLOOP_SUM_W = VLOOP_STEP_W + 2;
  localparam VLOOP_U_W = KVR_INTEG_W + 1;
  localparam VLOOP_MAX_W = KVR_TIME_W + KVR_INTEG_SHIFT;  // period in integrator LSB

  localparam signed [KVR_VERR_W-1:0] VLOOP_E_MAX = {1'b0, {(KVR_VERR_W - 1) {1'b1}}};
  localparam signed [KVR_VERR_W-1:0] VLOOP_E_MIN = {1'b1, {(KVR_VERR_W - 1) {1'b0}}};

  // DIE STATE
  reg vloop_pending_q;  // soft-start load waits for the next sample
  reg signed [VLOOP_SS_W-1:0] vloop_ss_q;
  wire vloop_regulating = enum_run_i & ~vloop_pending_q & (vloop_ss_q == {VLOOP_SS_W{1'b0}});

  // EDGE 0 RAW SAMPLE
  reg vloop_valid_s0;
  reg signed [KVR_VERR_W-1:0] vloop_verr_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_valid_s0 <= 1'b0;
    end else begin
      vloop_valid_s0 <= verr_valid_i & enum_run_i;
    end
  end

  always @(posedge clk) begin
    if (verr_valid_i) begin
      vloop_verr_s0 <= verr_i;
    end
  end

  // EDGE 1 SOFT-START AND ERROR
  reg vloop_valid_s1;
  reg signed [KVR_VERR_W-1:0] vloop_e_s1;
  reg signed [VLOOP_CMP_W-1:0] vloop_delta_s1;
  reg signed [KVR_VERR_W-1:0] vloop_e_prev_q;

  wire vloop_take = vloop_valid_s0 & enum_run_i;
  wire signed [KVR_VERR_W-1:0] vloop_ss_whole = vloop_ss_q[VLOOP_SS_W-1:VLOOP_SS_FRAC_W];
  wire signed [VLOOP_CMP_W-1:0] vloop_corrected = {vloop_verr_s0[KVR_VERR_W-1], vloop_verr_s0} -
                                                  {vloop_ss_whole[KVR_VERR_W-1], vloop_ss_whole};
  wire vloop_corrected_over = vloop_corrected[VLOOP_CMP_W-1] != vloop_corrected[VLOOP_CMP_W-2];
  wire signed [KVR_VERR_W-1:0] vloop_corrected_sat = !vloop_corrected_over ?
      vloop_corrected[KVR_VERR_W-1:0] : (vloop_corrected[VLOOP_CMP_W-1] ? VLOOP_E_MIN : VLOOP_E_MAX);

  // The loading sample itself sees a zero error, as verr minus its own offset.
  wire signed [KVR_VERR_W-1:0] vloop_e = vloop_pending_q ? {KVR_VERR_W{1'b0}} : vloop_corrected_sat;
  wire signed [VLOOP_CMP_W-1:0] vloop_delta = {vloop_e[KVR_VERR_W-1], vloop_e} -
                                              {vloop_e_prev_q[KVR_VERR_W-1], vloop_e_prev_q};

  // Both directions are formed beside each other and the sign picks the result.
  wire signed [VLOOP_SS_W:0] vloop_ss_down = {vloop_ss_q[VLOOP_SS_W-1], vloop_ss_q} -
                                             {2'b00, softstart_step_i};
  wire signed [VLOOP_SS_W:0] vloop_ss_up = {vloop_ss_q[VLOOP_SS_W-1], vloop_ss_q} +
                                           {2'b00, softstart_step_i};
  wire vloop_ss_negative = vloop_ss_q[VLOOP_SS_W-1];
  wire vloop_ss_zero = vloop_ss_q == {VLOOP_SS_W{1'b0}};
  reg signed [VLOOP_SS_W-1:0] vloop_ss_next;

  always @(*) begin
    if (vloop_pending_q) begin
      vloop_ss_next = {vloop_verr_s0, {VLOOP_SS_FRAC_W{1'b0}}};
    end else if (vloop_ss_zero) begin
      vloop_ss_next = {VLOOP_SS_W{1'b0}};
    end else if (!vloop_ss_negative) begin
      vloop_ss_next = vloop_ss_down[VLOOP_SS_W] ? {VLOOP_SS_W{1'b0}} : vloop_ss_down[VLOOP_SS_W-1:0];
    end else begin
      vloop_ss_next = vloop_ss_up[VLOOP_SS_W] ? vloop_ss_up[VLOOP_SS_W-1:0] : {VLOOP_SS_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_pending_q <= 1'b0;
      vloop_ss_q <= {VLOOP_SS_W{1'b0}};
      vloop_e_prev_q <= {KVR_VERR_W{1'b0}};
      vloop_valid_s1 <= 1'b0;
    end else begin
      if (enum_softstart_i) begin
        vloop_pending_q <= 1'b1;
      end else if (vloop_take) begin
        vloop_pending_q <= 1'b0;
      end

      if (!enum_run_i) begin
        vloop_ss_q <= {VLOOP_SS_W{1'b0}};
        vloop_e_prev_q <= {KVR_VERR_W{1'b0}};
      end else if (vloop_take) begin
        vloop_ss_q <= vloop_ss_next;
        vloop_e_prev_q <= vloop_e;
      end

      vloop_valid_s1 <= vloop_take;
    end
  end

  always @(posedge clk) begin
    if (vloop_take) begin
      vloop_e_s1 <= vloop_e;
      vloop_delta_s1 <= vloop_delta;
    end
  end

  // EDGE 2 PRODUCTS
  reg vloop_valid_s2;
  reg signed [VLOOP_P_W-1:0] vloop_p_s2;
  reg signed [VLOOP_P_W-1:0] vloop_i_s2;
  reg signed [VLOOP_D_W-1:0] vloop_d_s2;
  reg signed [KVR_SHARE_ERR_W-1:0] vloop_share_s2;

  // Operands are widened to the product so that the multiply is exact and
  // the gains stay unsigned.
  wire signed [VLOOP_P_W-1:0] vloop_e_wide = {
    {(VLOOP_P_W - KVR_VERR_W) {vloop_e_s1[KVR_VERR_W-1]}}, vloop_e_s1
  };
  wire signed [VLOOP_P_W-1:0] vloop_kp_wide = {{(VLOOP_P_W - KVR_GAIN_W) {1'b0}}, kp_i};
  wire signed [VLOOP_P_W-1:0] vloop_ki_wide = {{(VLOOP_P_W - KVR_GAIN_W) {1'b0}}, ki_i};
  wire signed [VLOOP_D_W-1:0] vloop_delta_wide = {
    {(VLOOP_D_W - VLOOP_CMP_W) {vloop_delta_s1[VLOOP_CMP_W-1]}}, vloop_delta_s1
  };
  wire signed [VLOOP_D_W-1:0] vloop_kd_wide = {{(VLOOP_D_W - KVR_GAIN_W) {1'b0}}, kd_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_valid_s2 <= 1'b0;
    end else begin
      vloop_valid_s2 <= vloop_valid_s1 & enum_run_i;
    end
  end

  always @(posedge clk) begin
    if (vloop_valid_s1) begin
      vloop_p_s2 <= vloop_e_wide * vloop_kp_wide;
      vloop_i_s2 <= vloop_e_wide * vloop_ki_wide;
      vloop_d_s2 <= vloop_delta_wide * vloop_kd_wide;
      vloop_share_s2 <= share_err_i;
    end
  end

  // EDGE 3 SUMS
  reg vloop_valid_s3;
  reg signed [VLOOP_STEP_W-1:0] vloop_step_s3;
  reg signed [VLOOP_SUM_W-1:0] vloop_sum_s3;

  wire signed [VLOOP_SUM_W-1:0] vloop_p_sum = {
    {(VLOOP_SUM_W - VLOOP_P_W) {vloop_p_s2[VLOOP_P_W-1]}}, vloop_p_s2
  };
  wire signed [VLOOP_SUM_W-1:0] vloop_i_sum = {
    {(VLOOP_SUM_W - VLOOP_P_W) {vloop_i_s2[VLOOP_P_W-1]}}, vloop_i_s2
  };
  wire signed [VLOOP_SUM_W-1:0] vloop_d_sum = {
    {(VLOOP_SUM_W - VLOOP_D_W) {vloop_d_s2[VLOOP_D_W-1]}}, vloop_d_s2
  };
  wire signed [VLOOP_SUM_W-1:0] vloop_share_sum = {
    {(VLOOP_SUM_W - KVR_SHARE_ERR_W) {vloop_share_s2[KVR_SHARE_ERR_W-1]}}, vloop_share_s2
  };
  wire signed [VLOOP_STEP_W-1:0] vloop_step_sum = vloop_i_sum[VLOOP_STEP_W-1:0] +
                                                 vloop_share_sum[VLOOP_STEP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_valid_s3 <= 1'b0;
    end else begin
      vloop_valid_s3 <= vloop_valid_s2 & enum_run_i;
    end
  end

  always @(posedge clk) begin
    if (vloop_valid_s2) begin
      vloop_step_s3 <= vloop_step_sum;
      vloop_sum_s3  <= vloop_i_sum + vloop_share_sum + vloop_p_sum + vloop_d_sum;
    end
  end

  // LOAD STEP DETECTOR
  reg vloop_local_q;  // local all-on, ALERT pulled
  reg vloop_remote_q;  // ALERT seen low
  reg vloop_step_seen_q;  // last sample beyond the window
  reg vloop_step_armed_q;  // cleared by a limit end until a sample is inside
  reg [VLOOP_LIMIT_W-1:0] vloop_limit_q;
  reg vloop_step_event_q;

  wire vloop_detect = vloop_take & vloop_regulating;
  wire signed [VLOOP_CMP_W-1:0] vloop_step_margin = {2'b00, step_window_i} -
                                                    {vloop_verr_s0[KVR_VERR_W-1], vloop_verr_s0};
  wire vloop_beyond = vloop_step_margin[VLOOP_CMP_W-1];
  wire vloop_step_start = ~vloop_local_q & vloop_detect & vloop_beyond & vloop_step_seen_q &
                          vloop_step_armed_q;
  wire vloop_window_end = vloop_local_q & vloop_detect & ~vloop_beyond;
  wire vloop_limit_end = vloop_local_q & (vloop_limit_q[VLOOP_LIMIT_W-1:1] == {(VLOOP_LIMIT_W - 1) {1'b0}});
  wire vloop_local_next = vloop_regulating &
                          (vloop_step_start | (vloop_local_q & ~vloop_window_end & ~vloop_limit_end));
  wire vloop_remote_next = vloop_regulating & ~alert_sync_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_local_q <= 1'b0;
      vloop_remote_q <= 1'b0;
      vloop_step_seen_q <= 1'b0;
      vloop_step_armed_q <= 1'b1;
      vloop_limit_q <= {VLOOP_LIMIT_W{1'b0}};
      vloop_step_event_q <= 1'b0;
    end else begin
      vloop_local_q <= vloop_local_next;
      vloop_remote_q <= vloop_remote_next;
      vloop_step_event_q <= vloop_step_start & vloop_regulating;

      if (!vloop_regulating || vloop_local_next) begin
        vloop_step_seen_q <= 1'b0;
      end else if (vloop_detect) begin
        vloop_step_seen_q <= vloop_beyond;
      end

      if (!vloop_regulating || (vloop_detect && !vloop_beyond)) begin
        vloop_step_armed_q <= 1'b1;
      end else if (vloop_limit_end) begin
        vloop_step_armed_q <= 1'b0;
      end

      if (vloop_step_start) begin
        vloop_limit_q <= step_limit_i;
      end else if (vloop_local_q) begin
        vloop_limit_q <= vloop_limit_q - {{(VLOOP_LIMIT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // LOAD RELEASE DETECTOR
  reg vloop_skip_q;
  reg vloop_release_seen_q;
  reg vloop_release_event_q;

  wire signed [VLOOP_CMP_W-1:0] vloop_release_margin = {vloop_verr_s0[KVR_VERR_W-1], vloop_verr_s0} +
                                                       {2'b00, release_window_i};
  wire vloop_below = vloop_release_margin[VLOOP_CMP_W-1];
  wire vloop_release_start = ~vloop_skip_q & vloop_detect & vloop_below & vloop_release_seen_q;
  wire vloop_skip_end = vloop_skip_q & vloop_detect & ~vloop_below;
  wire vloop_skip_next = vloop_regulating & (vloop_release_start | (vloop_skip_q & ~vloop_skip_end));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_skip_q <= 1'b0;
      vloop_release_seen_q <= 1'b0;
      vloop_release_event_q <= 1'b0;
    end else begin
      vloop_skip_q <= vloop_skip_next;
      vloop_release_event_q <= vloop_release_start & vloop_regulating;

      if (!vloop_regulating || vloop_skip_next) begin
        vloop_release_seen_q <= 1'b0;
      end else if (vloop_detect) begin
        vloop_release_seen_q <= vloop_below;
      end
    end
  end

  // EDGE 4 INTEGRATOR AND ON-TIME
  reg signed [KVR_INTEG_W-1:0] vloop_integ_q;
  reg [KVR_TIME_W-1:0] vloop_ontime_s4;

  wire vloop_all_on = vloop_local_q | vloop_remote_q;
  wire vloop_all_on_end = vloop_all_on & ~(vloop_local_next | vloop_remote_next);

  wire signed [VLOOP_U_W-1:0] vloop_integ_wide = {
    {(VLOOP_U_W - KVR_INTEG_W) {vloop_integ_q[KVR_INTEG_W-1]}}, vloop_integ_q
  };
  wire signed [VLOOP_U_W-1:0] vloop_sum_wide = {
    {(VLOOP_U_W - VLOOP_SUM_W) {vloop_sum_s3[VLOOP_SUM_W-1]}}, vloop_sum_s3
  };
  wire signed [KVR_INTEG_W-1:0] vloop_step_wide = {
    {(KVR_INTEG_W - VLOOP_STEP_W) {vloop_step_s3[VLOOP_STEP_W-1]}}, vloop_step_s3
  };
  wire signed [VLOOP_U_W-1:0] vloop_bump_wide = {
    {(VLOOP_U_W - VLOOP_BUMP_W - KVR_INTEG_SHIFT) {1'b0}}, step_bump_i, {KVR_INTEG_SHIFT{1'b0}}
  };
  wire [VLOOP_MAX_W-1:0] vloop_max = {period_i, {KVR_INTEG_SHIFT{1'b0}}};
  wire [KVR_TIME_W-1:0] vloop_load_time = (vloop_preload_value_i > period_i) ? period_i :
                                                                                vloop_preload_value_i;

  // The inverted limit is minus the limit minus one, so a clear sign bit
  // means strictly above the limit.
  wire signed [VLOOP_U_W-1:0] vloop_max_not = ~{{(VLOOP_U_W - VLOOP_MAX_W) {1'b0}}, vloop_max};

  wire signed [VLOOP_U_W-1:0] vloop_u = vloop_integ_wide + vloop_sum_wide;
  wire signed [VLOOP_U_W-1:0] vloop_u_over = vloop_integ_wide + vloop_sum_wide + vloop_max_not;
  wire signed [KVR_INTEG_W-1:0] vloop_integ_step = vloop_integ_q + vloop_step_wide;
  wire signed [KVR_INTEG_W-1:0] vloop_preload = vloop_integ_q + vloop_bump_wide[KVR_INTEG_W-1:0];
  wire signed [VLOOP_U_W-1:0] vloop_preload_over = vloop_integ_wide + vloop_bump_wide + vloop_max_not;

  wire vloop_u_negative = vloop_u[VLOOP_U_W-1];
  wire vloop_u_above = ~vloop_u_over[VLOOP_U_W-1];
  wire vloop_step_negative = vloop_step_s3[VLOOP_STEP_W-1];
  wire vloop_step_positive = ~vloop_step_negative & (vloop_step_s3 != {VLOOP_STEP_W{1'b0}});
  wire vloop_windup = (vloop_u_above & vloop_step_positive) | (vloop_u_negative & vloop_step_negative);
  wire vloop_integrate = vloop_valid_s3 & ~vloop_all_on & ~vloop_windup;

  reg [KVR_TIME_W-1:0] vloop_ontime_next;

  always @(*) begin
    if (vloop_u_negative) begin
      vloop_ontime_next = {KVR_TIME_W{1'b0}};
    end else if (vloop_u_above) begin
      vloop_ontime_next = period_i;
    end else begin
      vloop_ontime_next = vloop_u[VLOOP_MAX_W-1:KVR_INTEG_SHIFT];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_integ_q   <= {KVR_INTEG_W{1'b0}};
      vloop_ontime_s4 <= {KVR_TIME_W{1'b0}};
    end else begin
      if (!enum_run_i) begin
        vloop_integ_q <= {KVR_INTEG_W{1'b0}};
      end else if (vloop_preload_i) begin
        vloop_integ_q <= {
          {(KVR_INTEG_W - VLOOP_MAX_W) {1'b0}}, vloop_load_time, {KVR_INTEG_SHIFT{1'b0}}
        };
      end else if (integ_hold_i) begin
        vloop_integ_q <= vloop_integ_q;
      end else if (vloop_all_on_end) begin
        vloop_integ_q <= vloop_preload_over[VLOOP_U_W-1] ? vloop_preload :
                                                           {{(KVR_INTEG_W - VLOOP_MAX_W) {1'b0}}, vloop_max};
      end else if (vloop_integrate) begin
        vloop_integ_q <= vloop_integ_step;
      end

      if (!enum_run_i) begin
        vloop_ontime_s4 <= {KVR_TIME_W{1'b0}};
      end else if (vloop_preload_i) begin
        vloop_ontime_s4 <= vloop_load_time;
      end else if (vloop_valid_s3) begin
        vloop_ontime_s4 <= vloop_ontime_next;
      end
    end
  end

  // OUTPUTS
  assign alert_pull_o = vloop_local_q & enum_run_i;
  assign vloop_force_on_o = vloop_all_on & enum_run_i;
  assign vloop_skip_o = vloop_skip_q & ~vloop_all_on & enum_run_i;
  assign vloop_regulating_o = vloop_regulating;
  assign vloop_step_event_o = vloop_step_event_q;
  assign vloop_release_event_o = vloop_release_event_q;
  assign vloop_ontime_s4_o = vloop_ontime_s4;

endmodule
