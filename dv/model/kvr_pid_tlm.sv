package kvr_pid_tlm_pkg;

  localparam int ERR_MIN = -256;
  localparam int ERR_MAX = 255;
  localparam int INTEG_SHIFT = 4;
  localparam longint INTEG_MAX = 64'sd2147483647;
  localparam longint INTEG_MIN = -64'sd2147483648;

  // PROGRAMMED VALUES
  typedef struct {
    longint kp;
    longint ki;
    longint kd;
    longint step_window;     // error LSB
    longint release_window;  // error LSB, magnitude
    longint step_limit;      // cycles
    longint step_bump;       // on-time LSB
    longint softstart_step;  // 2^-8 error LSB
    longint period;          // 10.8 counts
  } kvr_pid_cfg_t;

  // PORT INPUTS OF ONE CYCLE
  typedef struct {
    bit     rst_n;
    bit     valid;
    int     verr;
    bit     run;
    bit     softstart;
    longint share_err;
    bit     integ_hold;
    bit     alert_sync;
  } kvr_pid_in_t;

  // ONE SAMPLE THROUGH THE ARITHMETIC
  typedef struct {
    int     e;
    longint p;
    longint i;
    longint d;
    longint step;
    longint sum;
    longint u;
    longint ontime;  // 10.8 counts
    bit     frozen;
  } kvr_pid_result_t;

  typedef struct {
    longint integ;           // 2^-12 count
    int     e_prev;
    int     ss;              // 2^-8 error LSB
    bit     ss_pending;
    bit     above_prev;
    bit     below_prev;
    bit     allon_local;
    longint allon_cycles;
    bit     allon_remote;
    bit     skip;
    bit     step_event;
    bit     release_event;
    longint ontime;
    bit     integ_overflow;

    // pipeline of the sample in flight, stage is the last edge it passed
    int     stage;
    int     verr_s0;
    int     e_s1;
    longint p_s2;
    longint i_s2;
    longint d_s2;
    longint share_s2;
    longint step_s3;
    longint sum_s3;
    bit     sample_busy;
  } kvr_pid_state_t;

  // HELPERS
  function automatic int sat9(longint value);
    if (value > ERR_MAX) return ERR_MAX;
    if (value < ERR_MIN) return ERR_MIN;
    return int'(value);
  endfunction

  function automatic longint wrap_integ(inout kvr_pid_state_t st, input longint value);
    if (value > INTEG_MAX || value < INTEG_MIN) begin
      st.integ_overflow = 1'b1;
      return longint'(signed'(value[31:0]));
    end
    return value;
  endfunction

  function automatic bit regulating(kvr_pid_state_t st, bit run);
    return run && st.ss == 0;
  endfunction

  function automatic bit force_on(kvr_pid_state_t st);
    return st.allon_local || st.allon_remote;
  endfunction

  function automatic void kvr_pid_reset(inout kvr_pid_state_t st);
    st = '{default: 0};
    st.stage = -1;
  endfunction

  // STAGE 1, SOFT-START AND ERROR
  function automatic int kvr_pid_error(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                       input int verr);
    int e;
    e = sat9(longint'(verr) - longint'(st.ss >>> 8));
    if (st.ss_pending) begin
      st.ss = verr * 256;
      st.ss_pending = 1'b0;
    end else if (st.ss > 0) begin
      st.ss = (longint'(st.ss) > cfg.softstart_step) ? int'(st.ss - cfg.softstart_step) : 0;
    end else if (st.ss < 0) begin
      st.ss = (-longint'(st.ss) > cfg.softstart_step) ? int'(st.ss + cfg.softstart_step) : 0;
    end
    return e;
  endfunction

  // STAGE 1, LOAD-STEP AND LOAD-RELEASE DETECTORS
  function automatic void kvr_pid_detect(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                         input int verr, input bit seen);
    bit above;
    bit below;
    above = seen && longint'(verr) > cfg.step_window;
    below = seen && longint'(verr) < -cfg.release_window;
    if (!seen) begin
      st.allon_local = 1'b0;
      st.skip = 1'b0;
    end

    if (above && st.above_prev && !st.allon_local) begin
      st.allon_local  = 1'b1;
      st.allon_cycles = 0;
      st.step_event   = 1'b1;
    end else if (seen && !above && st.allon_local) begin
      st.allon_local = 1'b0;
    end

    if (below && st.below_prev && !st.skip) begin
      st.skip = 1'b1;
      st.release_event = 1'b1;
    end else if (seen && !below && st.skip) begin
      st.skip = 1'b0;
    end

    st.above_prev = above;
    st.below_prev = below;
  endfunction

  // STAGE 2, PRODUCTS
  function automatic void kvr_pid_products(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                           input int e, input bit run,
                                           output kvr_pid_result_t result);
    result.e  = e;
    result.p  = longint'(e) * cfg.kp;
    result.i  = longint'(e) * cfg.ki;
    result.d  = (longint'(e) - longint'(st.e_prev)) * cfg.kd;
    st.e_prev = run ? e : 0;
  endfunction

  // STAGE 3, SUMS
  function automatic void kvr_pid_sums(input longint share_err, inout kvr_pid_result_t result);
    result.step = result.i + share_err;
    result.sum  = result.step + result.p + result.d;
  endfunction

  // STAGE 4, INTEGRATOR AND CLAMP
  function automatic void kvr_pid_integrate(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                            input bit run, input bit hold, input bit allon,
                                            inout kvr_pid_result_t result);
    longint limit;
    limit = cfg.period <<< INTEG_SHIFT;
    result.u = st.integ + result.sum;
    if (result.u < 0) result.ontime = 0;
    else if (result.u > limit) result.ontime = cfg.period;
    else result.ontime = result.u >>> INTEG_SHIFT;
    result.frozen = hold || allon || (result.u > limit && result.step > 0) ||
        (result.u < 0 && result.step < 0);
    if (!run) begin
      result.ontime = 0;
      st.integ = 0;
    end else if (!result.frozen) begin
      st.integ = wrap_integ(st, st.integ + result.step);
    end
    st.ontime = result.ontime;
  endfunction

  // ONE SAMPLE AS A TRANSACTION
  // The caller gives the all-on state at the integrator edge, so the
  // arithmetic can be run apart from the detectors and the cycle timing.
  function automatic kvr_pid_result_t kvr_pid_sample(
      inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg, input int verr, input longint share_err,
      input bit run, input bit hold, input bit allon);
    kvr_pid_result_t result;
    int e;
    e = kvr_pid_error(st, cfg, verr);
    kvr_pid_products(st, cfg, e, run, result);
    kvr_pid_sums(share_err, result);
    kvr_pid_integrate(st, cfg, run, hold, allon, result);
    return result;
  endfunction

  // ONE CLOCK EDGE
  // Models every register of the loop at one rising edge from the inputs
  // held just before it. Gains and share_err are taken at edge 2, period and
  // integ_hold at edge 4, as the stages use them.
  function automatic void kvr_pid_edge(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                       input kvr_pid_in_t in);
    kvr_pid_state_t old;
    kvr_pid_result_t result;
    bit allon_before;
    bit allon_after;
    bit seen;

    if (!in.rst_n) begin
      kvr_pid_reset(st);
      return;
    end

    old = st;
    allon_before = force_on(old);
    seen = regulating(old, in.run);
    st.step_event = 1'b0;
    st.release_event = 1'b0;

    // pipeline
    if (old.sample_busy) begin
      case (old.stage)
        0: begin
          st.e_s1 = kvr_pid_error(st, cfg, old.verr_s0);
          kvr_pid_detect(st, cfg, old.verr_s0, seen);
          st.stage = 1;
        end
        1: begin
          kvr_pid_products(st, cfg, old.e_s1, in.run, result);
          st.p_s2 = result.p;
          st.i_s2 = result.i;
          st.d_s2 = result.d;
          st.share_s2 = in.share_err;
          st.stage = 2;
        end
        2: begin
          result.p = old.p_s2;
          result.i = old.i_s2;
          result.d = old.d_s2;
          kvr_pid_sums(old.share_s2, result);
          st.step_s3 = result.step;
          st.sum_s3  = result.sum;
          st.stage   = 3;
        end
        3: begin
          result.step = old.step_s3;
          result.sum  = old.sum_s3;
          kvr_pid_integrate(st, cfg, in.run, in.integ_hold, allon_before, result);
          st.stage = 4;
          st.sample_busy = 1'b0;
        end
        default: st.sample_busy = 1'b0;
      endcase
    end
    if (in.valid) begin
      st.verr_s0 = in.verr;
      st.stage = 0;
      st.sample_busy = 1'b1;
    end

    // soft-start request waits for the next sample
    if (in.softstart) st.ss_pending = 1'b1;

    // all-on limit
    if (old.allon_local && st.allon_local) begin
      st.allon_cycles = old.allon_cycles + 1;
      if (st.allon_cycles >= cfg.step_limit) st.allon_local = 1'b0;
    end

    // remote all-on from the ALERT line
    st.allon_remote = seen && !in.alert_sync;

    // a die that stops regulating drops every request
    if (!in.run) begin
      st.allon_local = 1'b0;
      st.allon_remote = 1'b0;
      st.skip = 1'b0;
      st.above_prev = 1'b0;
      st.below_prev = 1'b0;
      st.integ = 0;
      st.e_prev = 0;
      st.ontime = 0;
    end

    // integrator preload as all-on ends
    allon_after = force_on(st);
    if (allon_before && !allon_after && in.run)
      st.integ = wrap_integ(st, st.integ + (cfg.step_bump <<< INTEG_SHIFT));
  endfunction

  // OUTPUTS AFTER AN EDGE
  function automatic bit kvr_pid_alert_pull(kvr_pid_state_t st);
    return st.allon_local;
  endfunction

  function automatic bit kvr_pid_force_on(kvr_pid_state_t st);
    return force_on(st);
  endfunction

  function automatic bit kvr_pid_regulating(kvr_pid_state_t st, bit run);
    return regulating(st, run);
  endfunction

endpackage
