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
    longint integ;             // 2^-12 count
    int     e_prev;
    int     ss;                // 2^-8 error LSB
    bit     ss_pending;
    bit     above_prev;
    bit     below_prev;
    bit     disarmed;          // all-on ended by the limit
    bit     allon_local;
    longint allon_cycles;
    longint allon_limit;
    bit     allon_remote;
    bit     skip;
    bit     step_event;
    bit     release_event;
    bit     ended_by_limit;    // last edge ended all-on by the limit
    bit     ended_by_sample;
    bit     preloaded;
    bit     softstart_loaded;
    longint ontime;
    bit     integ_overflow;

    // one register set per stage, each with its valid bit
    bit     valid_s0;
    int     verr_s0;
    bit     valid_s1;
    int     e_s1;
    bit     valid_s2;
    longint p_s2;
    longint i_s2;
    longint d_s2;
    longint share_s2;
    bit     valid_s3;
    longint step_s3;
    longint sum_s3;
    bit     valid_s4;  // the edge just taken was edge 4 of a sample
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
    return run && !st.ss_pending && st.ss == 0;
  endfunction

  function automatic bit force_on(kvr_pid_state_t st);
    return st.allon_local || st.allon_remote;
  endfunction

  function automatic void kvr_pid_reset(inout kvr_pid_state_t st);
    st = '{default: 0};
  endfunction

  // STAGE 1, SOFT-START AND ERROR
  function automatic int kvr_pid_error(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                       input int verr);
    int e;
    e = sat9(longint'(verr) - longint'(st.ss >>> 8));
    if (st.ss_pending) begin
      st.ss = verr * 256;
      st.ss_pending = 1'b0;
      st.softstart_loaded = 1'b1;
      e = 0;
    end else if (st.ss > 0) begin
      st.ss = (longint'(st.ss) > cfg.softstart_step) ? int'(st.ss - cfg.softstart_step) : 0;
    end else if (st.ss < 0) begin
      st.ss = (-longint'(st.ss) > cfg.softstart_step) ? int'(st.ss + cfg.softstart_step) : 0;
    end
    return e;
  endfunction

  // STAGE 1, LOAD-STEP AND LOAD-RELEASE DETECTORS
  // Runs only while the die regulates. The limit is counted before the
  // sample is looked at, so a limit end at the same edge disarms the detector
  // unless that sample lies inside the window.
  function automatic void kvr_pid_detect(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                         input bit sample, input int verr);
    bit above;
    bit below;
    bit was_on;

    was_on = st.allon_local;
    if (st.allon_local) begin
      st.allon_cycles++;
      if (st.allon_cycles >= ((st.allon_limit == 0) ? 1 : st.allon_limit)) begin
        st.allon_local = 1'b0;
        st.disarmed = 1'b1;
        st.ended_by_limit = 1'b1;
      end
    end
    if (!sample) return;

    above = longint'(verr) > cfg.step_window;
    below = longint'(verr) < -cfg.release_window;

    if (!above) begin
      st.disarmed = 1'b0;
      if (st.allon_local) begin
        st.allon_local = 1'b0;
        st.ended_by_sample = 1'b1;
      end
    end
    if (above && st.above_prev && !was_on && !st.disarmed) begin
      st.allon_local  = 1'b1;
      st.allon_cycles = 0;
      st.allon_limit  = cfg.step_limit;
      st.step_event   = 1'b1;
    end

    if (below && st.below_prev && !st.skip) begin
      st.skip = 1'b1;
      st.release_event = 1'b1;
    end else if (!below && st.skip) begin
      st.skip = 1'b0;
    end

    st.above_prev = above;
    st.below_prev = below;
  endfunction

  // STAGE 2, PRODUCTS
  function automatic void kvr_pid_products(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                           input int e, output kvr_pid_result_t result);
    result.e  = e;
    result.p  = longint'(e) * cfg.kp;
    result.i  = longint'(e) * cfg.ki;
    result.d  = (longint'(e) - longint'(st.e_prev)) * cfg.kd;
    st.e_prev = e;
  endfunction

  // STAGE 3, SUMS
  function automatic void kvr_pid_sums(input longint share_err, inout kvr_pid_result_t result);
    result.step = result.i + share_err;
    result.sum  = result.step + result.p + result.d;
  endfunction

  // STAGE 4, INTEGRATOR AND CLAMP
  function automatic void kvr_pid_integrate(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                            input bit hold, input bit allon,
                                            inout kvr_pid_result_t result);
    longint limit;
    limit = cfg.period <<< INTEG_SHIFT;
    result.u = st.integ + result.sum;
    if (result.u < 0) result.ontime = 0;
    else if (result.u > limit) result.ontime = cfg.period;
    else result.ontime = result.u >>> INTEG_SHIFT;
    result.frozen = hold || allon || (result.u > limit && result.step > 0) ||
        (result.u < 0 && result.step < 0);
    if (!result.frozen) st.integ = wrap_integ(st, st.integ + result.step);
    st.ontime = result.ontime;
  endfunction

  // ONE SAMPLE AS A TRANSACTION
  // The caller gives the all-on state at the integrator edge, so the
  // arithmetic can be run apart from the detectors and the cycle timing. A
  // sample with run low is not taken and stands for the cleared loop.
  function automatic kvr_pid_result_t kvr_pid_sample(
      inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg, input int verr, input longint share_err,
      input bit run, input bit hold, input bit allon);
    kvr_pid_result_t result;
    int e;
    if (!run) begin
      st.integ = 0;
      st.e_prev = 0;
      st.ss = 0;
      st.ontime = 0;
      result = '{default: 0};
      return result;
    end
    e = kvr_pid_error(st, cfg, verr);
    kvr_pid_products(st, cfg, e, result);
    kvr_pid_sums(share_err, result);
    kvr_pid_integrate(st, cfg, hold, allon, result);
    return result;
  endfunction

  // ONE CLOCK EDGE
  // Models every register of the loop at one rising edge from the inputs
  // held just before it.
  function automatic void kvr_pid_edge(inout kvr_pid_state_t st, input kvr_pid_cfg_t cfg,
                                       input kvr_pid_in_t in);
    kvr_pid_state_t old;
    kvr_pid_result_t result;
    bit allon_before;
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
    st.ended_by_limit = 1'b0;
    st.ended_by_sample = 1'b0;
    st.preloaded = 1'b0;
    st.softstart_loaded = 1'b0;
    st.valid_s4 = 1'b0;

    // a die that is not running clears the loop and drops its samples
    if (!in.run) begin
      st.integ = 0;
      st.e_prev = 0;
      st.ss = 0;
      st.ontime = 0;
      st.above_prev = 1'b0;
      st.below_prev = 1'b0;
      st.disarmed = 1'b0;
      st.allon_local = 1'b0;
      st.allon_remote = 1'b0;
      st.skip = 1'b0;
      st.valid_s0 = 1'b0;
      st.valid_s1 = 1'b0;
      st.valid_s2 = 1'b0;
      st.valid_s3 = 1'b0;
      if (in.softstart) st.ss_pending = 1'b1;
      return;
    end

    // edge 4
    st.valid_s4 = old.valid_s3;
    if (old.valid_s3) begin
      result.step = old.step_s3;
      result.sum  = old.sum_s3;
      kvr_pid_integrate(st, cfg, in.integ_hold, allon_before, result);
    end

    // edge 3
    st.valid_s3 = old.valid_s2;
    if (old.valid_s2) begin
      result.p = old.p_s2;
      result.i = old.i_s2;
      result.d = old.d_s2;
      kvr_pid_sums(old.share_s2, result);
      st.step_s3 = result.step;
      st.sum_s3  = result.sum;
    end

    // edge 2
    st.valid_s2 = old.valid_s1;
    if (old.valid_s1) begin
      kvr_pid_products(st, cfg, old.e_s1, result);
      st.p_s2 = result.p;
      st.i_s2 = result.i;
      st.d_s2 = result.d;
      st.share_s2 = in.share_err;
    end

    // edge 1, soft-start, then the detectors
    st.valid_s1 = old.valid_s0;
    if (old.valid_s0) st.e_s1 = kvr_pid_error(st, cfg, old.verr_s0);
    if (seen) kvr_pid_detect(st, cfg, old.valid_s0, old.verr_s0);
    else begin
      st.above_prev = 1'b0;
      st.below_prev = 1'b0;
      st.disarmed = 1'b0;
      st.allon_local = 1'b0;
      st.skip = 1'b0;
    end

    // edge 0
    st.valid_s0 = in.valid;
    if (in.valid) st.verr_s0 = in.verr;

    // a request at the loading edge stays pending
    if (in.softstart) st.ss_pending = 1'b1;

    // remote all-on from the ALERT line
    st.allon_remote = seen && !in.alert_sync;

    // integrator preload as all-on ends
    if (allon_before && !force_on(st) && !in.integ_hold) begin
      longint bumped;
      bumped = old.integ + (cfg.step_bump <<< INTEG_SHIFT);
      if (bumped > (cfg.period <<< INTEG_SHIFT)) bumped = cfg.period <<< INTEG_SHIFT;
      st.integ = wrap_integ(st, bumped);
      st.preloaded = 1'b1;
    end
  endfunction

  // OUTPUTS IN THE CYCLE AFTER AN EDGE
  function automatic bit kvr_pid_alert_pull(kvr_pid_state_t st, bit run);
    return run && st.allon_local;
  endfunction

  function automatic bit kvr_pid_force_on(kvr_pid_state_t st, bit run);
    return run && force_on(st);
  endfunction

  function automatic bit kvr_pid_skip(kvr_pid_state_t st, bit run);
    return run && st.skip && !force_on(st);
  endfunction

  function automatic bit kvr_pid_regulating(kvr_pid_state_t st, bit run);
    return regulating(st, run);
  endfunction

endpackage
