module tb_vloop;
  `include "kvr_widths.vh"

  localparam int ClockHalf = 10;  // time units, no timescale is set
  localparam int LineDelay = 3;  // pull flop to synchronizer output, cycles
  localparam int PeriodDefault = 136000;  // 531.25 counts
  localparam int PeriodMin = 72533;  // 1.5 MHz
  localparam int PeriodMax = 181333;  // 600 kHz
  localparam int RandomSamples = 300;
  localparam int Cases = 12;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic signed [KVR_VERR_W-1:0] verr_i;
  logic verr_valid_i;
  logic [KVR_GAIN_W-1:0] kp_i;
  logic [KVR_GAIN_W-1:0] ki_i;
  logic [KVR_GAIN_W-1:0] kd_i;
  logic [7:0] step_window_i;
  logic [7:0] release_window_i;
  logic [15:0] step_limit_i;
  logic [15:0] step_bump_i;
  logic [15:0] softstart_step_i;
  logic [KVR_TIME_W-1:0] period_i;
  logic enum_run_i;
  logic enum_softstart_i;
  logic signed [KVR_SHARE_ERR_W-1:0] share_err_i;
  logic integ_hold_i;
  logic vloop_preload_i;
  logic [KVR_TIME_W-1:0] vloop_preload_value_i;
  logic alert_sync_i;
  logic alert_pull_o;
  logic [KVR_TIME_W-1:0] vloop_ontime_s4_o;
  logic vloop_force_on_o;
  logic vloop_skip_o;
  logic vloop_regulating_o;
  logic vloop_step_event_o;
  logic vloop_release_event_o;

  kvr_vloop u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .verr_i               (verr_i),
      .verr_valid_i         (verr_valid_i),
      .kp_i                 (kp_i),
      .ki_i                 (ki_i),
      .kd_i                 (kd_i),
      .step_window_i        (step_window_i),
      .release_window_i     (release_window_i),
      .step_limit_i         (step_limit_i),
      .step_bump_i          (step_bump_i),
      .softstart_step_i     (softstart_step_i),
      .period_i             (period_i),
      .enum_run_i           (enum_run_i),
      .enum_softstart_i     (enum_softstart_i),
      .share_err_i          (share_err_i),
      .integ_hold_i         (integ_hold_i),
      .vloop_preload_i      (vloop_preload_i),
      .vloop_preload_value_i(vloop_preload_value_i),
      .alert_sync_i         (alert_sync_i),
      .alert_pull_o         (alert_pull_o),
      .vloop_ontime_s4_o    (vloop_ontime_s4_o),
      .vloop_force_on_o     (vloop_force_on_o),
      .vloop_skip_o         (vloop_skip_o),
      .vloop_regulating_o   (vloop_regulating_o),
      .vloop_step_event_o   (vloop_step_event_o),
      .vloop_release_event_o(vloop_release_event_o)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ALERT LINE
  // The die's own pull comes back after the line delay unless line_cut is
  // set, which isolates the local all-on for exact limit timing.
  logic [LineDelay-1:0] line_q;
  logic line_cut;
  logic remote_pull;  // another die pulls

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[LineDelay-2:0], alert_pull_o};
    end
  end

  assign alert_sync_i = ~((line_q[LineDelay-1] & ~line_cut) | remote_pull);

  // OUTPUT MONITOR
  // Edges are recorded as the number of the clock edge that changed the output.
  int   force_rise;
  int   force_fall;
  int   pull_rise;
  int   pull_fall;
  int   skip_rise;
  int   skip_fall;
  int   step_events;
  int   step_event_at;
  int   release_events;
  int   release_event_at;
  int   monitor_errors;
  logic force_last;
  logic pull_last;
  logic skip_last;

  always @(negedge clk) begin
    force_last <= vloop_force_on_o;
    pull_last  <= alert_pull_o;
    skip_last  <= vloop_skip_o;
    if (vloop_force_on_o === 1'b1 && force_last !== 1'b1) force_rise <= cycle;
    if (vloop_force_on_o === 1'b0 && force_last === 1'b1) force_fall <= cycle;
    if (alert_pull_o === 1'b1 && pull_last !== 1'b1) pull_rise <= cycle;
    if (alert_pull_o === 1'b0 && pull_last === 1'b1) pull_fall <= cycle;
    if (vloop_skip_o === 1'b1 && skip_last !== 1'b1) skip_rise <= cycle;
    if (vloop_skip_o === 1'b0 && skip_last === 1'b1) skip_fall <= cycle;
    if (vloop_step_event_o === 1'b1) begin
      step_events   <= step_events + 1;
      step_event_at <= cycle;
    end
    if (vloop_release_event_o === 1'b1) begin
      release_events   <= release_events + 1;
      release_event_at <= cycle;
    end
    if (rst_n === 1'b1 && $isunknown(
            {
              alert_pull_o,
              vloop_ontime_s4_o,
              vloop_force_on_o,
              vloop_skip_o,
              vloop_regulating_o,
              vloop_step_event_o,
              vloop_release_event_o
            }
        )) begin
      monitor_errors <= monitor_errors + 1;
      $display("ERROR %0t: unknown value on an output", $time);
    end
  end

  // REFERENCE ARITHMETIC
  longint m_ss;
  bit m_pending;
  longint m_e_prev;
  longint m_integ;
  int windup_high;
  int windup_low;

  function automatic longint sat9(longint x);
    if (x > 255) return 255;
    if (x < -256) return -256;
    return x;
  endfunction

  function automatic longint toward_zero(longint value, longint amount);
    if (value > 0) return (value - amount < 0) ? 0 : value - amount;
    if (value < 0) return (value + amount > 0) ? 0 : value + amount;
    return 0;
  endfunction

  function automatic longint integ_limit();
    return longint'(period_i) * 16;
  endfunction

  task automatic model_reset();
    m_ss = 0;
    m_pending = 0;
    m_e_prev = 0;
    m_integ = 0;
  endtask

  task automatic model_stop();
    m_ss = 0;
    m_e_prev = 0;
    m_integ = 0;
  endtask

  task automatic model_take(input int verr, input bit frozen, output longint ontime);
    longint e;
    longint p;
    longint i;
    longint d;
    longint step;
    longint sum;
    longint u;
    if (m_pending) begin
      e = 0;
      m_ss = longint'(verr) * 256;
      m_pending = 0;
    end else begin
      e = sat9(verr - (m_ss >>> 8));
      m_ss = toward_zero(m_ss, longint'(softstart_step_i));
    end
    p = e * longint'(kp_i);
    i = e * longint'(ki_i);
    d = (e - m_e_prev) * longint'(kd_i);
    m_e_prev = e;
    step = i + longint'(share_err_i);
    sum = step + p + d;
    u = m_integ + sum;
    if (u < 0) ontime = 0;
    else if (u > integ_limit()) ontime = longint'(period_i);
    else ontime = u >>> 4;
    if (frozen) begin
    end else if (u > integ_limit() && step > 0) begin
      windup_high++;
    end else if (u < 0 && step < 0) begin
      windup_low++;
    end else begin
      m_integ = m_integ + step;
    end
  endtask

  task automatic model_preload();
    longint value;
    value   = m_integ + longint'(step_bump_i) * 16;
    m_integ = (value > integ_limit()) ? integ_limit() : value;
  endtask

  task automatic model_load(input longint value);
    longint clamped;
    clamped = (value > longint'(period_i)) ? longint'(period_i) : value;
    m_integ = clamped * 16;
  endtask

  // CHECKS
  int errors;
  int checks;

  task automatic expect_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      errors++;
      $display("ERROR %0t: %s is %0d, expected %0d", $time, what, got, want);
    end
  endtask

  task automatic expect_true(input string what, input bit condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic expect_integ(input string what);
    expect_eq(what, longint'(u_dut.vloop_integ_q), m_integ);
  endtask

  // STIMULUS
  int edge0;  // edge 0 of the last sample

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic defaults();
    verr_i = '0;
    verr_valid_i = 1'b0;
    kp_i = 16'd600;
    ki_i = 16'd300;
    kd_i = 16'd200;
    step_window_i = 8'd255;
    release_window_i = 8'd255;
    step_limit_i = 16'd1000;
    step_bump_i = 16'd0;
    softstart_step_i = 16'd0;
    period_i = PeriodDefault;
    enum_softstart_i = 1'b0;
    share_err_i = '0;
    integ_hold_i = 1'b0;
    vloop_preload_i = 1'b0;
    vloop_preload_value_i = '0;
    line_cut = 1'b0;
    remote_pull = 1'b0;
  endtask

  task automatic reset_dut(input bit run);
    @(negedge clk);
    rst_n = 1'b0;
    defaults();
    enum_run_i = run;
    model_reset();
    idle(4);
    rst_n = 1'b1;
  endtask

  // One sample, with valid high for one cycle. Returns in the cycle after edge 0.
  task automatic send(input int verr, input bit release_reset = 1'b0);
    @(negedge clk);
    if (release_reset) rst_n = 1'b1;
    verr_i = verr[KVR_VERR_W-1:0];
    verr_valid_i = 1'b1;
    edge0 = cycle + 1;
    @(negedge clk);
    verr_valid_i = 1'b0;
    verr_i = KVR_VERR_W'($urandom);
  endtask

  // A sample whose on-time must hold at edges 1 to 3 and change to the
  // reference at edge 4. frozen says that all-on or hold covers edge 4.
  task automatic sample_check(input int verr, input bit frozen, input bit release_reset = 1'b0);
    longint expected;
    longint previous;
    previous = longint'(vloop_ontime_s4_o);
    model_take(verr, frozen, expected);
    send(verr, release_reset);
    for (int k = 1; k <= 3; k++) begin
      @(posedge clk);
      #1;
      if (k == 1) begin
        expect_eq("regulating after edge 1", longint'(vloop_regulating_o),
                  longint'(enum_run_i && !m_pending && m_ss == 0));
      end
      expect_eq($sformatf("on-time at edge %0d", k), longint'(vloop_ontime_s4_o), previous);
    end
    @(posedge clk);
    #1;
    expect_eq("on-time at edge 4", longint'(vloop_ontime_s4_o), expected);
    expect_integ("integrator after edge 4");
  endtask

  task automatic pulse_softstart();
    @(negedge clk);
    enum_softstart_i = 1'b1;
    m_pending = 1'b1;
    @(negedge clk);
    enum_softstart_i = 1'b0;
  endtask

  // CASE 1 PIPELINE LATENCY
  task automatic case_latency();
    int burst[$];
    longint expected[$];
    longint value;
    longint previous;
    $display("case: pipeline latency");
    reset_dut(1'b1);
    share_err_i = -16'sd50;
    sample_check(20, 1'b0);
    expect_true("first sample moved the on-time", vloop_ontime_s4_o != 0);
    sample_check(-7, 1'b0);
    sample_check(100, 1'b0);
    idle(3);

    // back-to-back samples
    burst = '{35, -12, 0, 90, -256, 255, 4};
    previous = longint'(vloop_ontime_s4_o);
    foreach (burst[n]) begin
      model_take(burst[n], 1'b0, value);
      expected.push_back(value);
    end
    for (int k = 0; k <= burst.size() + 4; k++) begin
      @(negedge clk);
      if (k >= 1 && k < 5) begin
        expect_eq($sformatf("burst on-time after edge %0d", k - 1), longint'(vloop_ontime_s4_o),
                  previous);
      end else if (k >= 5) begin
        expect_eq($sformatf("burst on-time after edge %0d", k - 1), longint'(vloop_ontime_s4_o),
                  expected[k-5]);
      end
      verr_valid_i = (k < burst.size());
      verr_i = (k < burst.size()) ? burst[k][KVR_VERR_W-1:0] : '0;
    end
    expect_integ("integrator after the burst");
  endtask

  // CASE 2 SOFT-START
  task automatic case_softstart();
    int events;
    $display("case: soft-start ramp");
    reset_dut(1'b0);
    softstart_step_i = 16'd1000;
    step_window_i = 8'd10;
    release_window_i = 8'd10;
    pulse_softstart();
    idle(2);
    enum_run_i = 1'b1;
    @(negedge clk);
    expect_true("regulating low while a load is pending", !vloop_regulating_o);
    events = step_events;

    // 60 << 8 over steps of 1000 needs 16 samples after the load
    for (int n = 0; n < 17; n++) begin
      sample_check(60, 1'b0);
      expect_eq("regulating during the ramp", longint'(vloop_regulating_o), longint'(n == 16));
      idle(11);
    end
    expect_eq("step events during soft-start", step_events, events);
    expect_true("offset ramped to zero", m_ss == 0);

    // negative start, request in the cycle that raises run
    @(negedge clk);
    enum_run_i = 1'b0;
    model_stop();
    idle(2);
    expect_eq("on-time while stopped", longint'(vloop_ontime_s4_o), 0);
    @(negedge clk);
    enum_run_i = 1'b1;
    enum_softstart_i = 1'b1;
    m_pending = 1'b1;
    @(negedge clk);
    enum_softstart_i = 1'b0;
    softstart_step_i = 16'd2500;
    events = release_events;

    // the load and five steps, then one regulating sample
    for (int n = 0; n < 7; n++) begin
      sample_check(-45 + n, 1'b0);
      idle(5);
    end
    expect_true("negative offset ramped to zero", m_ss == 0 && vloop_regulating_o);
    expect_eq("release events during soft-start", release_events, events);
  endtask

  // CASE 3 ANTI-WINDUP
  task automatic case_windup();
    $display("case: anti-windup at both clamps");
    reset_dut(1'b1);
    kp_i = 16'd200;
    ki_i = 16'd20000;
    kd_i = 16'd0;
    for (int n = 0; n < 6; n++) begin
      sample_check(100, 1'b0);
      idle(8);
    end
    expect_eq("on-time at the upper clamp", longint'(vloop_ontime_s4_o), PeriodDefault);
    expect_true("upper clamp froze the integrator", windup_high > 0);
    sample_check(-30, 1'b0);
    expect_true("on-time leaves the upper clamp at once", vloop_ontime_s4_o < PeriodDefault);
    for (int n = 0; n < 8; n++) begin
      sample_check(-100, 1'b0);
      idle(8);
    end
    expect_eq("on-time at the lower clamp", longint'(vloop_ontime_s4_o), 0);
    expect_true("lower clamp froze the integrator", windup_low > 0);
    sample_check(30, 1'b0);
    expect_true("on-time leaves the lower clamp at once", vloop_ontime_s4_o > 0);

    // a lower period clamps the next sample
    period_i = PeriodMin;
    ki_i = 16'd300;
    sample_check(30, 1'b0);
    sample_check(120, 1'b0);
    expect_true("on-time within the new period", vloop_ontime_s4_o <= PeriodMin);
  endtask

  // CASE 4 LOAD STEP, END BY WINDOW
  task automatic case_step_window();
    int events;
    int start;
    int reentry;
    $display("case: load step after two samples, end by window");
    reset_dut(1'b1);
    step_window_i = 8'd30;
    step_bump_i = 16'd200;
    events = step_events;
    sample_check(10, 1'b0);
    sample_check(50, 1'b0);
    sample_check(10, 1'b0);
    sample_check(50, 1'b0);
    expect_eq("step events after single samples", step_events, events);
    expect_true("no all-on after single samples", !vloop_force_on_o && !alert_pull_o);

    sample_check(60, 1'b1);
    start = edge0 + 1;
    expect_eq("all-on rise", force_rise, start);
    expect_eq("ALERT pull rise", pull_rise, start);
    expect_eq("step event edge", step_event_at, start);
    expect_eq("step event length", step_events, events + 1);
    sample_check(70, 1'b1);
    sample_check(40, 1'b1);
    expect_true("all-on held beyond the window", vloop_force_on_o && alert_pull_o);

    // own pull returns through the line, so the sample's edge 4 is still frozen
    sample_check(20, 1'b1);
    reentry = edge0 + 1;
    expect_eq("ALERT pull fall", pull_fall, reentry);
    model_preload();
    idle(8);
    expect_eq("all-on fall after the line delay", force_fall, reentry + LineDelay + 1);
    expect_integ("integrator after the preload");
    sample_check(25, 1'b0);
    expect_eq("step events at the end", step_events, events + 1);
  endtask

  // CASE 5 LOAD STEP, END BY LIMIT
  task automatic case_step_limit();
    int start;
    int rise;
    $display("case: all-on end by limit, re-arm, end by window");
    reset_dut(1'b1);
    line_cut = 1'b1;
    step_window_i = 8'd30;
    step_limit_i = 16'd20;
    step_bump_i = 16'd300;
    sample_check(50, 1'b0);
    sample_check(60, 1'b1);
    start = edge0 + 1;
    idle(30);
    model_preload();
    expect_eq("all-on rise", force_rise, start);
    expect_eq("all-on fall by limit", force_fall, start + 20);
    expect_eq("ALERT pull fall by limit", pull_fall, start + 20);
    expect_integ("integrator after the limit preload");

    // not re-armed until a sample inside the window
    sample_check(60, 1'b0);
    sample_check(60, 1'b0);
    sample_check(60, 1'b0);
    expect_eq("no all-on before re-arm", force_rise, start);
    sample_check(10, 1'b0);
    sample_check(60, 1'b0);
    sample_check(60, 1'b1);
    rise = edge0 + 1;
    expect_eq("all-on after re-arm", force_rise, rise);
    model_preload();
    sample_check(10, 1'b0);
    expect_eq("all-on fall by window", force_fall, edge0 + 1);
    expect_eq("ALERT pull fall by window", pull_fall, edge0 + 1);

    // a limit of 0 gives one cycle, which ends before the sample's edge 4
    step_limit_i = 16'd0;
    sample_check(60, 1'b0);
    model_preload();
    sample_check(60, 1'b0);
    idle(2);
    expect_eq("one-cycle all-on rise", force_rise, edge0 + 1);
    expect_eq("one-cycle all-on fall", force_fall, edge0 + 2);
  endtask

  // CASE 6 PRELOAD
  task automatic remote_alert(input int cycles);
    @(negedge clk);
    remote_pull = 1'b1;
    idle(cycles);
    remote_pull = 1'b0;
    idle(3);
  endtask

  task automatic case_preload();
    longint held;
    $display("case: integrator preload and its clamp");
    reset_dut(1'b1);
    kp_i = 16'd0;
    ki_i = 16'd20000;
    kd_i = 16'd0;
    sample_check(30, 1'b0);
    sample_check(30, 1'b0);
    sample_check(30, 1'b0);
    step_bump_i = 16'hffff;
    remote_alert(6);
    model_preload();
    expect_integ("clamped preload");
    expect_eq("preload clamp at the period", longint'(u_dut.vloop_integ_q),
              longint'(PeriodDefault) * 16);

    sample_check(-30, 1'b0);
    sample_check(-30, 1'b0);
    step_bump_i = 16'd1000;
    remote_alert(6);
    model_preload();
    expect_integ("unclamped preload");

    // hold blocks the preload
    held = m_integ;
    integ_hold_i = 1'b1;
    remote_alert(6);
    idle(2);
    integ_hold_i = 1'b0;
    expect_eq("no preload under hold", longint'(u_dut.vloop_integ_q), held);
  endtask

  // CASE 7 REMOTE ALERT
  task automatic case_remote();
    int pulled;
    int low;
    $display("case: remote ALERT");
    reset_dut(1'b1);
    step_bump_i = 16'd500;
    sample_check(40, 1'b0);
    pulled = pull_rise;
    @(negedge clk);
    remote_pull = 1'b1;
    low = cycle;
    idle(2);
    expect_eq("all-on one cycle after ALERT low", force_rise, low + 1);
    sample_check(40, 1'b1);
    sample_check(-20, 1'b1);
    expect_true("all-on while ALERT low", vloop_force_on_o && !alert_pull_o);
    @(negedge clk);
    remote_pull = 1'b0;
    low = cycle;
    idle(3);
    expect_eq("all-on ends one cycle after ALERT high", force_fall, low + 1);
    model_preload();
    expect_integ("integrator after the remote preload");
    expect_eq("no local pull", pull_rise, pulled);

    // ignored during soft-start and while stopped
    softstart_step_i = 16'hffff;
    pulse_softstart();
    low = force_rise;
    remote_pull = 1'b1;
    idle(10);
    remote_pull = 1'b0;
    expect_eq("no all-on while a soft-start load is pending", force_rise, low);
    sample_check(0, 1'b0);
    expect_true("regulating after a zero load", vloop_regulating_o);
    enum_run_i = 1'b0;
    model_stop();
    remote_pull = 1'b1;
    idle(10);
    remote_pull = 1'b0;
    expect_eq("no all-on while stopped", force_rise, low);
    enum_run_i = 1'b1;
    sample_check(12, 1'b0);
  endtask

  // CASE 8 LOAD RELEASE
  task automatic case_release();
    int events;
    int low;
    $display("case: load release pulse skipping");
    reset_dut(1'b1);
    release_window_i = 8'd40;
    events = release_events;
    sample_check(-10, 1'b0);
    sample_check(-50, 1'b0);
    sample_check(-10, 1'b0);
    sample_check(-50, 1'b0);
    expect_true("no skip after single samples", !vloop_skip_o);
    sample_check(-60, 1'b0);
    expect_eq("skip rise", skip_rise, edge0 + 1);
    expect_eq("release event edge", release_event_at, edge0 + 1);
    expect_eq("release event length", release_events, events + 1);
    sample_check(-70, 1'b0);
    sample_check(-41, 1'b0);
    expect_true("skip held below the window", vloop_skip_o);
    sample_check(-40, 1'b0);
    expect_eq("skip fall at the window", skip_fall, edge0 + 1);

    // all-on masks skipping
    sample_check(-50, 1'b0);
    sample_check(-60, 1'b0);
    expect_true("skip again", vloop_skip_o);
    @(negedge clk);
    remote_pull = 1'b1;
    low = cycle;
    idle(2);
    expect_eq("skip masked by all-on", skip_fall, low + 1);
    sample_check(-60, 1'b1);
    @(negedge clk);
    remote_pull = 1'b0;
    low = cycle;
    idle(3);
    model_preload();
    expect_eq("skip back after all-on", skip_rise, low + 1);
    sample_check(-10, 1'b0);
    expect_eq("skip fall", skip_fall, edge0 + 1);
    expect_eq("release events", release_events, events + 2);
  endtask

  // CASE 9 INTEGRATOR HOLD
  task automatic case_hold();
    longint held;
    $display("case: integrator hold");
    reset_dut(1'b1);
    sample_check(50, 1'b0);
    held = m_integ;
    integ_hold_i = 1'b1;
    sample_check(50, 1'b1);
    sample_check(-20, 1'b1);
    sample_check(80, 1'b1);
    expect_eq("integrator under hold", longint'(u_dut.vloop_integ_q), held);
    integ_hold_i = 1'b0;
    sample_check(50, 1'b0);
    expect_true("integrator moves after hold", m_integ != held);
  endtask

  // CASE 10 RESET AND STOP IN MID-OPERATION
  task automatic case_reset();
    $display("case: reset and stop in mid-operation");
    reset_dut(1'b1);
    step_window_i = 8'd30;
    release_window_i = 8'd30;
    sample_check(50, 1'b0);
    sample_check(60, 1'b1);
    send(70);
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    #1;
    expect_true("outputs cleared by reset",
                vloop_ontime_s4_o == 0 && !vloop_force_on_o &&
                !alert_pull_o && !vloop_skip_o && !vloop_step_event_o &&
                !vloop_release_event_o);
    expect_eq("integrator in reset", longint'(u_dut.vloop_integ_q), 0);
    model_reset();
    idle(10);

    // a sample in the first cycle after reset
    sample_check(33, 1'b0, 1'b1);
    expect_true("no all-on after reset", !vloop_force_on_o);
    sample_check(-12, 1'b0);

    // run drops with a sample in flight
    send(90);
    enum_run_i = 1'b0;
    model_stop();
    idle(6);
    expect_eq("on-time after stop", longint'(vloop_ontime_s4_o), 0);
    expect_integ("integrator after stop");
    enum_run_i = 1'b1;
    sample_check(45, 1'b0);
    sample_check(-5, 1'b0);

    // run low for one cycle before each of edges 1 to 4 drops the sample
    for (int stage = 1; stage <= 4; stage++) begin
      send(90);
      idle(stage - 1);
      enum_run_i = 1'b0;
      model_stop();
      @(negedge clk);
      enum_run_i = 1'b1;
      idle(6);
      expect_eq($sformatf("on-time after a stop before edge %0d", stage),
                longint'(vloop_ontime_s4_o), 0);
      expect_integ($sformatf("integrator after a stop before edge %0d", stage));
    end
    sample_check(45, 1'b0);
  endtask

  // CASE 12 ON-TIME PRELOAD
  // One-cycle pulse sampled at the next rising edge; the on-time and the
  // integrator must show the clamped value after it.
  task automatic pulse_load(input longint value, input bit running);
    longint want;
    @(negedge clk);
    vloop_preload_i = 1'b1;
    vloop_preload_value_i = KVR_TIME_W'(value);
    @(negedge clk);
    vloop_preload_i = 1'b0;
    vloop_preload_value_i = KVR_TIME_W'($urandom);
    if (running) begin
      model_load(value);
      want = m_integ / 16;
    end else begin
      want = 0;
    end
    expect_eq("on-time after the preload", longint'(vloop_ontime_s4_o), want);
    expect_integ("integrator after the preload");
  endtask

  task automatic case_ontime_load();
    longint value;
    $display("case: on-time preload");
    reset_dut(1'b1);
    sample_check(40, 1'b0);
    sample_check(-10, 1'b0);

    // loads through the hold of a die with no active phase
    integ_hold_i = 1'b1;
    sample_check(30, 1'b1);
    pulse_load(60000, 1'b1);
    sample_check(30, 1'b1);
    expect_eq("integrator held after the preload", longint'(u_dut.vloop_integ_q), 60000 * 16);
    integ_hold_i = 1'b0;
    sample_check(5, 1'b0);
    sample_check(-5, 1'b0);

    // clamped at the period
    pulse_load(200000, 1'b1);
    expect_eq("preload clamp", longint'(vloop_ontime_s4_o), PeriodDefault);
    sample_check(-20, 1'b0);
    period_i = PeriodMin;
    pulse_load(PeriodMin + 1, 1'b1);
    expect_eq("preload clamp at a new period", longint'(vloop_ontime_s4_o), PeriodMin);
    period_i = PeriodDefault;
    sample_check(0, 1'b0);

    // a preload at edge 4 of a sample wins over the sample
    for (int n = 0; n < 8; n++) begin
      longint ignored;
      int verr;
      value = $urandom_range(PeriodDefault);
      verr  = int'($urandom_range(200)) - 100;
      model_take(verr, 1'b0, ignored);
      send(verr);
      idle(2);
      pulse_load(value, 1'b1);
      sample_check(int'($urandom_range(100)) - 50, 1'b0);
    end

    // ignored while stopped
    enum_run_i = 1'b0;
    model_stop();
    idle(2);
    pulse_load(50000, 1'b0);
    enum_run_i = 1'b1;
    sample_check(20, 1'b0);
  endtask

  // CASE 11 RANDOM INITIAL STATE AND RANDOM SAMPLES
  task automatic case_random();
    int verr;
    bit hold;
    $display("case: random initial state and %0d random samples", RandomSamples);
    reset_dut(1'b1);
    for (int n = 0; n < RandomSamples; n++) begin
      if ($urandom_range(7) == 0) begin
        kp_i = 16'($urandom);
        ki_i = 16'($urandom);
        kd_i = 16'($urandom);
        share_err_i = 16'($urandom);
      end else begin
        kp_i = 16'($urandom_range(4000));
        ki_i = 16'($urandom_range(3000));
        kd_i = 16'($urandom_range(4000));
        share_err_i = 16'($urandom_range(2000) - 1000);
      end
      period_i = KVR_TIME_W'($urandom_range(PeriodMax, PeriodMin));
      hold = ($urandom_range(7) == 0);
      integ_hold_i = hold;
      verr = int'($urandom_range(510)) - 255;
      sample_check(verr, hold);
      idle($urandom_range(12));
    end
    expect_true("both clamps reached", windup_high > 0 && windup_low > 0);
  endtask

  // MAIN
  int seed;
  string scenario;
  int selected;  // case number, 0 for every case

  // The case is named by +scenario=NAME so that every case shares one build
  function automatic int case_number(input string name);
    case (name)
      "all": return 0;
      "latency": return 1;
      "softstart": return 2;
      "windup": return 3;
      "step_window": return 4;
      "step_limit": return 5;
      "preload": return 6;
      "remote": return 7;
      "release": return 8;
      "hold": return 9;
      "reset": return 10;
      "random": return 11;
      "ontime_preload": return 12;
      default: return -1;
    endcase
  endfunction

  initial begin
    rst_n = 1'b0;
    enum_run_i = 1'b0;
    defaults();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    selected = case_number(scenario);
    process::self().srandom(seed);
    $display("tb_vloop scenario %s seed %0d", scenario, seed);
    if (scenario == "") expect_true("no +scenario=NAME plusarg", 1'b0);
    else if (selected < 0) expect_true($sformatf("no scenario named %s", scenario), 1'b0);
    else
      for (int c = 1; c <= Cases; c++) begin
        if (selected == 0 || selected == c) begin
          case (c)
            1: case_latency();
            2: case_softstart();
            3: case_windup();
            4: case_step_window();
            5: case_step_limit();
            6: case_preload();
            7: case_remote();
            8: case_release();
            9: case_hold();
            10: case_reset();
            11: case_random();
            default: case_ontime_load();
          endcase
        end
      end
    idle(4);
    $display("%0d checks in %0d cycles", checks, cycle);
    if (errors == 0 && monitor_errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors + monitor_errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(ClockHalf * 2 * 400000);
    $display("TEST FAILED: time-out");
    $fatal(1);
  end

  // WATCHDOG
  initial begin
    repeat (20_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog at 20,000,000 cycles");
    $finish;
  end

endmodule
