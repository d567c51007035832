`timescale 1ns / 1ps

module tb_vloop_tlm;
  import kvr_pid_tlm_pkg::*;

  `include "kvr_widths.vh"
  `include "kvr_regmap.vh"

  localparam string VECTOR_FILE = "dv/tests/cases/vloop_vectors.txt";
  localparam int RANDOM_SAMPLES = 30000;
  localparam int MAX_REPORTS = 20;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT PORTS
  logic rst_n;
  logic signed [KVR_VERR_W-1:0] verr;
  logic verr_valid;
  logic [KVR_GAIN_W-1:0] kp;
  logic [KVR_GAIN_W-1:0] ki;
  logic [KVR_GAIN_W-1:0] kd;
  logic [7:0] step_window;
  logic [7:0] release_window;
  logic [15:0] step_limit;
  logic [15:0] step_bump;
  logic [15:0] softstart_step;
  logic [KVR_TIME_W-1:0] period;
  logic run;
  logic softstart;
  logic signed [KVR_SHARE_ERR_W-1:0] share_err;
  logic integ_hold;
  logic alert_sync;
  wire alert_pull;
  wire [KVR_TIME_W-1:0] ontime;
  wire force_on;
  wire skip;
  wire regulating;
  wire step_event;
  wire release_event;

  kvr_vloop dut (
      .clk(clk),
      .rst_n(rst_n),
      .verr_i(verr),
      .verr_valid_i(verr_valid),
      .kp_i(kp),
      .ki_i(ki),
      .kd_i(kd),
      .step_window_i(step_window),
      .release_window_i(release_window),
      .step_limit_i(step_limit),
      .step_bump_i(step_bump),
      .softstart_step_i(softstart_step),
      .period_i(period),
      .enum_run_i(run),
      .enum_softstart_i(softstart),
      .share_err_i(share_err),
      .integ_hold_i(integ_hold),
      .vloop_preload_i(1'b0),
      .vloop_preload_value_i('0),
      .alert_sync_i(alert_sync),
      .alert_pull_o(alert_pull),
      .vloop_ontime_s4_o(ontime),
      .vloop_force_on_o(force_on),
      .vloop_skip_o(skip),
      .vloop_regulating_o(regulating),
      .vloop_step_event_o(step_event),
      .vloop_release_event_o(release_event)
  );

  // MODEL, ONE CALL PER EDGE
  kvr_pid_state_t model;
  kvr_pid_state_t model_before;
  longint cycle = 0;
  longint samples_done;
  longint cover_step = 0;
  longint cover_release = 0;
  longint cover_limit_end = 0;
  longint cover_sample_end = 0;
  longint cover_remote = 0;
  longint cover_preload = 0;
  longint cover_clamp_high = 0;
  longint cover_clamp_low = 0;
  longint cover_softstart_done = 0;
  longint cover_rearm = 0;
  longint cover_skip_masked = 0;

  function automatic kvr_pid_cfg_t port_cfg();
    kvr_pid_cfg_t cfg;
    cfg.kp = longint'(kp);
    cfg.ki = longint'(ki);
    cfg.kd = longint'(kd);
    cfg.step_window = longint'(step_window);
    cfg.release_window = longint'(release_window);
    cfg.step_limit = longint'(step_limit);
    cfg.step_bump = longint'(step_bump);
    cfg.softstart_step = longint'(softstart_step);
    cfg.period = longint'(period);
    return cfg;
  endfunction

  always @(posedge clk) begin
    kvr_pid_in_t  inputs;
    kvr_pid_cfg_t cfg;
    inputs.rst_n = rst_n;
    inputs.valid = verr_valid;
    inputs.verr = int'(verr);
    inputs.run = run;
    inputs.softstart = softstart;
    inputs.share_err = longint'(share_err);
    inputs.integ_hold = integ_hold;
    inputs.alert_sync = alert_sync;
    cfg = port_cfg();
    model_before = model;
    kvr_pid_edge(model, cfg, inputs);
    cycle <= cycle + 1;
    if (rst_n) begin
      if (model.step_event) cover_step <= cover_step + 1;
      if (model.release_event) cover_release <= cover_release + 1;
      if (model.ended_by_sample) cover_sample_end <= cover_sample_end + 1;
      if (model.ended_by_limit) cover_limit_end <= cover_limit_end + 1;
      if (model.allon_remote && !model.allon_local) cover_remote <= cover_remote + 1;
      if (model.preloaded) cover_preload <= cover_preload + 1;
      if (model.valid_s4) begin
        if (model.ontime == cfg.period) cover_clamp_high <= cover_clamp_high + 1;
        if (model.ontime == 0) cover_clamp_low <= cover_clamp_low + 1;
      end
      if (run && model_before.ss != 0 && model.ss == 0)
        cover_softstart_done <= cover_softstart_done + 1;
      if (run && model_before.disarmed && !model.disarmed && model.valid_s1)
        cover_rearm <= cover_rearm + 1;
      if (model.skip && (model.allon_local || model.allon_remote))
        cover_skip_masked <= cover_skip_masked + 1;
    end
  end

  // COMPARE EVERY CYCLE
  longint check_errors = 0;
  longint checked_cycles = 0;

  task automatic report(string what, longint expected, longint seen);
    if (check_errors < MAX_REPORTS)
      $display(
          "ERROR cycle %0d sample %0d: %s expected %0d seen %0d (last verr %0d, run %0b)",
          cycle,
          samples_done,
          what,
          expected,
          seen,
          model.verr_s0,
          run
      );
  endtask

  always @(negedge clk) begin
    if (cycle == 0) begin
      // outputs are unknown until the first reset
    end else if (!rst_n) begin
      if (alert_pull !== 1'b0 || force_on !== 1'b0 || ontime !== '0) begin
        if (check_errors < MAX_REPORTS)
          $display(
              "ERROR cycle %0d: in reset alert_pull_o %b vloop_force_on_o %b on-time %h",
              cycle,
              alert_pull,
              force_on,
              ontime
          );
        check_errors <= check_errors + 1;
      end
    end else begin
      checked_cycles <= checked_cycles + 1;
      if (ontime !== KVR_TIME_W'(model.ontime)) begin
        report("on-time", model.ontime, longint'(ontime));
        check_errors <= check_errors + 1;
      end
      if (alert_pull !== kvr_pid_alert_pull(model, run)) begin
        report("alert_pull_o", kvr_pid_alert_pull(model, run), longint'(alert_pull));
        check_errors <= check_errors + 1;
      end
      if (force_on !== kvr_pid_force_on(model, run)) begin
        report("vloop_force_on_o", kvr_pid_force_on(model, run), longint'(force_on));
        check_errors <= check_errors + 1;
      end
      if (skip !== kvr_pid_skip(model, run)) begin
        report("vloop_skip_o", kvr_pid_skip(model, run), longint'(skip));
        check_errors <= check_errors + 1;
      end
      if (regulating !== kvr_pid_regulating(model, run)) begin
        report("vloop_regulating_o", kvr_pid_regulating(model, run), longint'(regulating));
        check_errors <= check_errors + 1;
      end
      if (step_event !== model.step_event) begin
        report("vloop_step_event_o", model.step_event, longint'(step_event));
        check_errors <= check_errors + 1;
      end
      if (release_event !== model.release_event) begin
        report("vloop_release_event_o", model.release_event, longint'(release_event));
        check_errors <= check_errors + 1;
      end
      if (model.integ_overflow) begin
        report("stimulus drove the integrator past 32 bits", 0, 1);
        check_errors <= check_errors + 1;
      end
    end
  end

  // STIMULUS STATE
  int seed;
  longint stim_errors;
  int line_delay;
  bit [15:0] line_pipe;
  int other_pull_left;
  int other_pull_gap;
  int share_mode;  // 0 held, 1 new value every cycle
  int share_range;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // one cycle: share error, ALERT line from the modelled pull and other dies
  task automatic tick(int count = 1);
    repeat (count) begin
      @(negedge clk);
      if (share_mode == 1) share_err = KVR_SHARE_ERR_W'(rand_range(-share_range, share_range));
      line_pipe = {line_pipe[14:0], kvr_pid_alert_pull(model, run)};
      if (other_pull_left > 0) other_pull_left--;
      else if (other_pull_gap > 0 && chance(1) && ($urandom % other_pull_gap) == 0)
        other_pull_left = rand_range(1, 120);
      alert_sync = !(line_pipe[line_delay-1] || other_pull_left > 0);
    end
  endtask

  task automatic set_run(bit value);
    run = value;
  endtask

  // one sample, then the gap to the next
  task automatic send_sample(int value, int gap);
    @(negedge clk);
    verr = KVR_VERR_W'(value);
    verr_valid = 1'b1;
    tick(1);
    verr_valid = 1'b0;
    verr = KVR_VERR_W'($urandom);
    tick(gap - 2);
    samples_done++;
  endtask

  // sample with the mid-gap check, gap of 16 cycles or more
  task automatic sample (int value, int gap = 16);
    @(negedge clk);
    verr = KVR_VERR_W'(value);
    verr_valid = 1'b1;
    tick(1);
    verr_valid = 1'b0;
    verr = KVR_VERR_W'($urandom);
    tick(gap - 2);
    samples_done++;
  endtask

  task automatic pulse_softstart();
    softstart = 1'b1;
    tick(1);
    softstart = 1'b0;
  endtask

  // Reset falls between clock edges, so the outputs are checked before any
  // clock edge sees it.
  task automatic apply_reset(int cycles);
    #0.25 rst_n = 1'b0;
    #0.25;
    if (alert_pull !== 1'b0 || force_on !== 1'b0 || ontime !== '0) begin
      $display(
          "ERROR cycle %0d: asynchronous reset left alert_pull_o %b vloop_force_on_o %b on-time %h",
          cycle, alert_pull, force_on, ontime);
      stim_errors++;
    end
    tick(cycles);
  endtask

  task automatic defaults();
    kp = KVR_KP_RESET[15:0];
    ki = KVR_KI_RESET[15:0];
    kd = KVR_KD_RESET[15:0];
    step_window = KVR_STEP_WINDOW_RESET[7:0];
    release_window = KVR_STEP_WINDOW_RESET[23:16];
    step_limit = KVR_STEP_CTRL_RESET[15:0];
    step_bump = KVR_STEP_CTRL_RESET[31:16];
    softstart_step = KVR_SOFTSTART_RESET[15:0];
    period = KVR_PERIOD_RESET[KVR_TIME_W-1:0];
    integ_hold = 1'b0;
    share_err = '0;
    share_mode = 0;
  endtask

  // MODEL SELF-CHECK
  // Runs the transaction function on hand-worked samples and on the vector
  // file written by the Python model before any DUT cycle.
  task automatic model_self_check();
    kvr_pid_state_t st;
    kvr_pid_cfg_t cfg;
    kvr_pid_result_t result;
    int fd;
    int rows;
    int fields;
    string line;
    longint v_kp, v_ki, v_kd, v_period, v_ss_step, v_ss, v_run, v_hold, v_verr, v_share;
    longint v_ontime, v_integ;

    kvr_pid_reset(st);
    cfg = '{default: 0};
    cfg.kp = 'h800;
    cfg.ki = 'h40;
    cfg.kd = 'h400;
    cfg.period = 'h21340;
    result = kvr_pid_sample(st, cfg, 10, 0, 1, 0, 0);
    if (result.ontime != 1960 || st.integ != 640) begin
      $display("ERROR model: first sample on-time %0d integ %0d, want 1960 and 640", result.ontime,
               st.integ);
      stim_errors++;
    end
    result = kvr_pid_sample(st, cfg, 4, 0, 1, 0, 0);
    if (result.ontime != 184 || st.integ != 896) begin
      $display("ERROR model: second sample on-time %0d integ %0d, want 184 and 896", result.ontime,
               st.integ);
      stim_errors++;
    end
    result = kvr_pid_sample(st, cfg, 4, 0, 1, 0, 1);
    if (result.ontime != 584 || st.integ != 896) begin
      $display("ERROR model: all-on sample on-time %0d integ %0d, want 584 and 896", result.ontime,
               st.integ);
      stim_errors++;
    end

    fd = $fopen(VECTOR_FILE, "r");
    if (fd == 0) begin
      $display("ERROR model: cannot open %s", VECTOR_FILE);
      stim_errors++;
      return;
    end
    kvr_pid_reset(st);
    rows = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d",
          v_kp,
          v_ki,
          v_kd,
          v_period,
          v_ss_step,
          v_ss,
          v_run,
          v_hold,
          v_verr,
          v_share,
          v_ontime,
          v_integ
      );
      if (fields != 12) continue;
      cfg.kp = v_kp;
      cfg.ki = v_ki;
      cfg.kd = v_kd;
      cfg.period = v_period;
      cfg.softstart_step = v_ss_step;
      if (v_ss != 0) st.ss_pending = 1'b1;
      result = kvr_pid_sample(st, cfg, int'(v_verr), v_share, v_run != 0, v_hold != 0, 0);
      if (result.ontime != v_ontime || st.integ != v_integ) begin
        if (stim_errors < MAX_REPORTS)
          $display(
              "ERROR model: vector %0d on-time %0d integ %0d, file %0d and %0d",
              rows,
              result.ontime,
              st.integ,
              v_ontime,
              v_integ
          );
        stim_errors++;
      end
      rows++;
    end
    $fclose(fd);
    $display("model self-check: %0d vectors", rows);
    if (rows < 1000) begin
      $display("ERROR model: only %0d vectors read", rows);
      stim_errors++;
    end
  endtask

  // VECTORS THROUGH THE DUT
  // Detectors are parked (window 255) so that only the arithmetic acts.
  task automatic vector_phase();
    int fd;
    string line;
    int fields;
    longint v_kp, v_ki, v_kd, v_period, v_ss_step, v_ss, v_run, v_hold, v_verr, v_share;
    longint v_ontime, v_integ;

    fd = $fopen(VECTOR_FILE, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", VECTOR_FILE);
      stim_errors++;
      return;
    end
    step_window = 8'd255;
    release_window = 8'd255;
    share_mode = 0;
    apply_reset(2);
    @(negedge clk);
    rst_n = 1'b1;
    tick(2);
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d",
          v_kp,
          v_ki,
          v_kd,
          v_period,
          v_ss_step,
          v_ss,
          v_run,
          v_hold,
          v_verr,
          v_share,
          v_ontime,
          v_integ
      );
      if (fields != 12) continue;
      kp = KVR_GAIN_W'(v_kp);
      ki = KVR_GAIN_W'(v_ki);
      kd = KVR_GAIN_W'(v_kd);
      period = KVR_TIME_W'(v_period);
      softstart_step = 16'(v_ss_step);
      integ_hold = v_hold != 0;
      share_err = KVR_SHARE_ERR_W'(v_share);
      set_run(v_run != 0);
      if (v_ss != 0) pulse_softstart();
      tick(2);
      sample (int'(v_verr), 16);
      if (model.ontime != v_ontime && stim_errors < MAX_REPORTS) begin
        $display("ERROR edge model left the vector file at sample %0d: on-time %0d, file %0d",
                 samples_done, model.ontime, v_ontime);
        stim_errors++;
      end
    end
    $fclose(fd);
    set_run(1'b1);
  endtask

  // DIRECTED CASES
  task automatic directed_phase();
    defaults();
    set_run(1'b1);
    tick(8);

    // soft-start from a large error down to regulation
    softstart_step = 16'd2048;
    pulse_softstart();
    tick(3);
    for (int n = 0; n < 40; n++) sample (120 - 3 * n);
    softstart_step = KVR_SOFTSTART_RESET[15:0];

    // load step ended by a sample back in the window
    for (int n = 0; n < 10; n++) sample (rand_range(-5, 5));
    sample (41);
    sample (41);
    sample (60);
    sample (40);
    for (int n = 0; n < 10; n++) sample (0);

    // load step ended by the all-on limit, with its own ALERT fed back
    step_limit = 16'd23;
    line_delay = 5;
    for (int n = 0; n < 8; n++) sample (90);
    for (int n = 0; n < 10; n++) sample (0);

    // re-armed only by a sample inside the window
    for (int n = 0; n < 5; n++) sample (90);
    sample (41);
    sample (90);
    sample (90);
    sample (0);

    // limit read as all-on starts, 0 acting as 1
    sample (90);
    sample (90);
    step_limit = 16'd0;
    sample (90);
    sample (0);
    sample (90);
    sample (90);
    sample (0);
    step_limit = KVR_STEP_CTRL_RESET[15:0];

    // one sample beyond the window is no step
    sample (100);
    sample (0);
    sample (100);
    sample (40);

    // release under another die's ALERT, skip masked
    other_pull_left = 60;
    sample (-90);
    sample (-90);
    sample (-90);
    sample (0);

    // load release and its end
    for (int n = 0; n < 4; n++) sample (-41);
    sample (-40);
    sample (-41);
    sample (-200);
    sample (-256);
    sample (5);

    // remote ALERT from another die
    other_pull_left = 50;
    for (int n = 0; n < 6; n++) sample (rand_range(-3, 3));

    // integrator hold, both clamps
    integ_hold = 1'b1;
    for (int n = 0; n < 5; n++) sample (20);
    integ_hold = 1'b0;
    kp = 16'hffff;
    for (int n = 0; n < 8; n++) sample (30);
    for (int n = 0; n < 8; n++) sample (-30);
    kp = KVR_KP_RESET[15:0];

    // share error taken at edge 2, new value every cycle
    share_mode = 1;
    share_range = 30000;
    for (int n = 0; n < 40; n++) sample (rand_range(-10, 10));
    share_mode = 0;
    share_err  = '0;

    // reset in mid-stream, sample in the first cycle after it
    for (int n = 0; n < 3; n++) sample (7);
    @(negedge clk);
    verr_valid = 1'b1;
    verr = 9'sd33;
    tick(1);
    verr_valid = 1'b0;
    tick(1);
    apply_reset(3);
    @(negedge clk);
    rst_n = 1'b1;
    verr = 9'sd17;
    verr_valid = 1'b1;
    tick(1);
    verr_valid = 1'b0;
    tick(14);
    for (int n = 0; n < 10; n++) sample (rand_range(-8, 8));

    // run dropped and raised, soft-start request kept while stopped
    set_run(1'b0);
    for (int n = 0; n < 3; n++) sample (20);
    softstart_step = 16'h1000;
    pulse_softstart();
    set_run(1'b1);
    for (int n = 0; n < 6; n++) sample (20);
    softstart_step = KVR_SOFTSTART_RESET[15:0];

    // run dropped in mid-sample and during all-on
    sample (90);
    @(negedge clk);
    verr = 9'sd90;
    verr_valid = 1'b1;
    tick(1);
    verr_valid = 1'b0;
    tick(2);
    set_run(1'b0);
    tick(1);
    set_run(1'b1);
    for (int n = 0; n < 4; n++) sample (0);

    // soft-start request at the loading edge stays pending
    @(negedge clk);
    softstart = 1'b1;
    verr = 9'sd30;
    verr_valid = 1'b1;
    tick(1);
    verr_valid = 1'b0;
    tick(1);
    softstart = 1'b0;
    tick(14);
    softstart_step = 16'h0400;
    for (int n = 0; n < 30; n++) sample (rand_range(-4, 4));
    softstart_step = KVR_SOFTSTART_RESET[15:0];

    // samples on every cycle
    for (int n = 0; n < 200; n++) begin
      @(negedge clk);
      verr = KVR_VERR_W'(rand_range(-20, 20));
      verr_valid = chance(80);
      tick(1);
    end
    verr_valid = 1'b0;
    tick(8);
  endtask

  // RANDOM PHASE
  task automatic random_gains();
    if (chance(60)) begin
      kp = KVR_GAIN_W'(rand_range(0, 'h2000));
      ki = KVR_GAIN_W'(rand_range(0, 'h200));
      kd = KVR_GAIN_W'(rand_range(0, 'h1000));
    end else begin
      kp = KVR_GAIN_W'($urandom);
      ki = KVR_GAIN_W'($urandom);
      kd = KVR_GAIN_W'($urandom);
    end
  endtask

  task automatic random_between();
    if (chance(2)) random_gains();
    if (chance(2)) period = KVR_TIME_W'(rand_range('h11b55, 'h2c455));
    if (chance(3)) integ_hold = !integ_hold;
    if (chance(1)) begin
      share_mode  = chance(50);
      share_range = chance(80) ? 2048 : 32767;
      if (share_mode == 0) share_err = KVR_SHARE_ERR_W'(rand_range(-share_range, share_range));
    end
    if (chance(4)) begin
      step_window = 8'(rand_range(0, 90));
      release_window = 8'(rand_range(0, 90));
      step_limit = 16'(chance(50) ? rand_range(0, 60) : rand_range(61, 600));
      step_bump = 16'(chance(80) ? rand_range(0, 'hfff) : $urandom);
      line_delay = rand_range(2, 8);
    end
    if (chance(1) && model.ss == 0) begin
      softstart_step = 16'(chance(50) ? rand_range(1, 512) : rand_range(513, 'hffff));
      pulse_softstart();
    end
    if (chance(1)) set_run(!run || chance(30) ? 1'b1 : 1'b0);
  endtask

  task automatic random_phase(int count);
    int mode;
    int left;
    int level;
    mode  = 0;
    left  = 0;
    level = 0;
    for (int n = 0; n < count; n++) begin
      if (left == 0) begin
        mode  = rand_range(0, 5);
        left  = rand_range(1, 40);
        level = rand_range(0, 255);
      end
      left--;
      case (mode)
        0, 1: sample (rand_range(-12, 12), chance(90) ? 16 : rand_range(17, 40));
        2: sample (int'(step_window) + rand_range(0, 3), 16);
        3: sample (-int'(release_window) - rand_range(0, 3), 16);
        4: sample (rand_range(-256, 255), 16);
        default: sample (chance(50) ? level : -level - 1, 16);
      endcase
      random_between();
      if (($urandom % 3000) == 0) begin
        apply_reset(rand_range(1, 6));
        @(negedge clk);
        rst_n = 1'b1;
        if (chance(30)) set_run(1'b0);
        tick(rand_range(0, 3));
      end
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b1;
    verr = '0;
    verr_valid = 1'b0;
    run = 1'b0;
    softstart = 1'b0;
    alert_sync = 1'b1;
    line_delay = 4;
    line_pipe = '0;
    other_pull_left = 0;
    other_pull_gap = 0;
    share_range = 2048;
    defaults();
    stim_errors  = 0;
    samples_done = 0;

    model_self_check();

    // reset falls after time 0, so the asynchronous reset sees an edge
    apply_reset(0);

    tick(5);
    rst_n = 1'b1;
    tick(3);
    directed_phase();
    vector_phase();
    defaults();
    other_pull_gap = 40;
    random_phase(RANDOM_SAMPLES);
    tick(20);

    $display("samples %0d, cycles compared %0d", samples_done, checked_cycles);
    $display("cover: steps %0d, releases %0d, all-on ended by sample %0d, by limit %0d",
             cover_step, cover_release, cover_sample_end, cover_limit_end);
    $display("cover: remote-only all-on cycles %0d, preloads %0d, clamps high %0d low %0d",
             cover_remote, cover_preload, cover_clamp_high, cover_clamp_low);
    $display("cover: soft-start completions %0d, re-arms %0d, masked skip cycles %0d",
             cover_softstart_done, cover_rearm, cover_skip_masked);
    if (cover_step == 0 || cover_release == 0 || cover_sample_end == 0 || cover_limit_end == 0 ||
        cover_remote == 0 || cover_preload == 0 || cover_clamp_high == 0 || cover_clamp_low == 0 ||
        cover_softstart_done == 0 || cover_rearm == 0 || cover_skip_masked == 0) begin
      $display("ERROR a cover point of the stimulus was never reached");
      stim_errors++;
    end
    if (check_errors == 0 && stim_errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d compare errors, %0d other errors", check_errors, stim_errors);
      $fatal(1);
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
