// Reference model of one die's follower, compensator and fallback, written from the lock page.
module tb_lock_model (
    input logic clk,
    input logic rst_n,
    input logic [7:0] line_delay,
    input logic [7:0] capture_window,
    input logic [7:0] blackout,
    input logic [7:0] max_slew,
    input logic [3:0] log2_m,
    input logic [3:0] loss_count,
    input logic [7:0] zero_bin,
    input logic [7:0] fallback_bin,
    input logic [7:0] sync_width,
    input logic [17:0] period_force,  // P, constant while the model runs
    input logic leader,
    input logic sync_en,
    input logic cfg_switch,
    input logic [2:0] leader_index,  // leader in force
    input logic frame_start,
    input logic [9:0] frame_count,
    input logic sync_sync,
    input logic signed [9:0] lock_adjust,
    input logic lock_adjust_valid,
    input logic signed [17:0] lock_trim,
    input logic [17:0] lock_period,
    input logic lock_fallback,
    input logic lock_locked,
    input logic data_sync,
    input logic data_quiet,
    input logic rx_valid,
    input logic [3:0] rx_type,
    input logic rx_timed,
    input logic rx_own,
    input logic lock_timed
);
  localparam int TRIM_MAX = 2047;
  localparam longint STAMP_MOD = 64'd1 << 26;
  localparam longint HOLD_MOD = 64'd1 << 19;  // cycle stamps of the held estimate
  localparam int TIMED_COUNT = 128;
  localparam int TIMED_LATENCY = 6;
  localparam int SHARE_TYPE = 12;
  localparam int SPAN_MAX = 1023;
  localparam int DATA_TRIM_MAX = 511;

  typedef struct {
    longint cycle;
    int value;
  } event_t;

  int errors;
  int accepts;
  int misses_seen;
  int windows;
  int fallback_steps;
  int first_trim;
  int trim_steps;  // later windows that moved the trim
  int max_error;  // largest |e| of the accepted falls since clear_stats
  bit check_enable;  // compare every cycle
  bit verbose;

  longint cycle;

  // EDGES
  bit line_prev;
  int since;
  bit rise_wait;

  // WINDOWS
  bit cand;
  longint cand_y;
  bit window_valid;
  bit taken;

  // MODES
  bit fallback;
  bit leader_moved;  // leader in force changed since the last frame start
  logic [2:0] leader_index_prev;
  longint fallback_visible_at;
  bit fallback_shown;
  int misses;

  // COMPENSATOR
  // The period in force follows period_force 30 cycles late. The testbench
  // writes the period where no fall is accepted within that time.
  logic [17:0] period_model;
  logic [17:0] period_target;
  longint period_at;
  bit skip;
  bit comp_open;
  longint comp_start;
  int comp_periods;
  bit first;
  bit trimmed;
  int trim;  // model trim after the latest update
  int trim_shown;
  longint trim_at;
  int trim_pending;
  bit trim_change;

  // HOLD ESTIMATE
  bit hold_open;
  longint hold_start;
  int hold_periods;
  bit hold_valid;
  int hold_log2;
  int hold_trim;

  // FALLBACK PAIRING
  bit fb_fall;
  int fb_error;
  longint fb_accept;
  bit fb_rise;
  longint fb_rise_at;
  int fb_rise_time;
  bit fb_done;
  int fb_width;
  bit fb_decision;
  longint fb_decide_at;
  int fb_value;

  // HEARTBEAT STEERING
  bit timed_expected;
  bit dead;
  bit fall_seen;
  int quiet_frames;
  bit counted_before;
  int stamp;
  bit stamp_quiet;
  longint take_at;
  int take_error;
  int span;
  bit span_ok;
  int data_trim;
  int data_trim_shown;
  longint data_trim_at;
  int data_trim_pending;
  bit data_trim_change;
  int data_steps;  // heartbeat steps sent
  int data_ignored;  // timed heartbeats heard in fallback with the line working
  int data_rejected;  // delayed or untimed SHARE frames on a dead line
  int data_worst;  // largest |e| of the heartbeat steps

  event_t adjust_queue[$];

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR %0t model %m: %s", $time, what);
  endtask

  task automatic clear_stats();
    max_error = 0;
    accepts   = 0;
  endtask

  function automatic int clamp(input int value, input int low, input int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Spans of 16 to 256 periods from the fall that opened the run give
  // 256 C / 2^j - P. A shorter span never replaces a longer estimate.
  task automatic hold(input longint y);
    int span_log2;
    if (!hold_open) begin
      hold_open = 1;
      hold_start = y;
      hold_periods = 0;
      return;
    end
    hold_periods++;
    span_log2 = -1;
    for (int j = 4; j <= 8; j++) if (hold_periods == (1 << j)) span_log2 = j;
    if (span_log2 >= 0 && (!hold_valid || span_log2 >= hold_log2)) begin
      longint estimate;
      estimate   = (((y - hold_start) % HOLD_MOD) <<< (8 - span_log2)) - longint'(period_model);
      hold_trim  = clamp(int'(estimate), -TRIM_MAX, TRIM_MAX);
      hold_valid = 1;
      hold_log2  = span_log2;
    end
    if (hold_periods == 256) begin
      hold_start   = y;
      hold_periods = 0;
    end
  endtask

  task automatic compensate(input longint y);
    int last;
    last = (1 << log2_m) - 1;
    if (skip) begin
      skip = 0;
      return;
    end
    hold(y);
    if (verbose)
      $display("%0t %m open %b periods %0d last %0d", $time, comp_open, comp_periods, last);
    if (!comp_open) begin
      comp_open = 1;
      comp_start = y;
      comp_periods = 0;
    end else if (comp_periods == last) begin
      longint count;
      longint trimmed_period;
      longint diff;
      longint bin;
      int next;
      count = (y - comp_start) % STAMP_MOD;
      trimmed_period = longint'(period_model) + trim;
      diff = 256 * count - (trimmed_period <<< log2_m);
      bin = longint'(zero_bin) <<< log2_m;
      if (first) begin
        longint step;
        step = diff >>> log2_m;
        if (step > 100000) step = 100000;
        if (step < -100000) step = -100000;
        next = clamp(trim + int'(step), -TRIM_MAX, TRIM_MAX);
        first_trim = next;
      end else begin
        next = trim;
        if (diff > bin) next = clamp(trim + 1, -TRIM_MAX, TRIM_MAX);
        else if (diff < -bin) next = clamp(trim - 1, -TRIM_MAX, TRIM_MAX);
        if (next != trim) trim_steps++;
      end
      windows++;
      first = 0;
      trimmed = 1;
      trim = next;
      trim_pending = next;
      trim_at = cycle + 8;
      trim_change = 1;
      comp_start = y;
      comp_periods = 0;
    end else begin
      comp_periods++;
    end
  endtask

  initial begin
    verbose = $test$plusargs("lock_verbose");
    errors = 0;
    accepts = 0;
    misses_seen = 0;
    windows = 0;
    fallback_steps = 0;
    first_trim = 0;
    trim_steps = 0;
    max_error = 0;
    check_enable = 0;
    data_steps = 0;
    data_ignored = 0;
    data_rejected = 0;
    data_worst = 0;
  end

  task automatic accept(input longint y, input int e);
    bit tracking;
    tracking = sync_en && !leader && !fallback;
    if (verbose)
      $display("%0t %m accept y %0d e %0d at %0d fallback %b", $time, y, e, cycle, fallback);
    taken = 1;
    accepts++;
    if ((e < 0 ? -e : e) > max_error) max_error = e < 0 ? -e : e;
    if (tracking) begin
      misses = 0;
      adjust_queue.push_back('{cycle + 3, clamp(e, -int'(max_slew), int'(max_slew))});
      compensate(y);
    end else if (sync_en && !leader && fallback) begin
      fb_fall   = 1;
      fb_error  = e;
      fb_accept = cycle;
      fb_rise   = 0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      line_prev = 1;
      since = 1023;
      rise_wait = 0;
      cand = 0;
      window_valid = 0;
      taken = 0;
      fallback = 0;
      fallback_shown = 0;
      fallback_visible_at = -1;
      leader_moved = 0;
      leader_index_prev = leader_index;
      misses = 0;
      comp_open = 0;
      skip = 1;
      hold_open = 0;
      hold_valid = 0;
      period_model = period_force;
      period_target = period_force;
      period_at = 0;
      first = 1;
      trimmed = 0;
      trim = 0;
      trim_shown = 0;
      trim_change = 0;
      fb_fall = 0;
      fb_rise = 0;
      fb_done = 0;
      fb_decision = 0;
      adjust_queue.delete();
      timed_expected = 0;
      dead = 0;
      fall_seen = 0;
      quiet_frames = 0;
      counted_before = 0;
      stamp = 0;
      stamp_quiet = 0;
      take_at = -1;
      span = SPAN_MAX;
      span_ok = 0;
      data_trim = 0;
      data_trim_shown = 0;
      data_trim_change = 0;
    end else begin
      bit follower;
      bit relock;
      bit fall;
      bit counted;
      bit rise;
      int latency;
      int window;
      int count;
      follower = sync_en && !leader;
      relock   = frame_start && leader_moved && fallback && follower && !cfg_switch;
      if (leader_index != leader_index_prev) leader_moved = 1;
      else if (frame_start) leader_moved = 0;
      leader_index_prev = leader_index;
      latency = 3 + line_delay;
      window = capture_window;
      count = frame_count;

      // period in force
      if (period_force != period_target) begin
        period_target = period_force;
        period_at = cycle + 30;
      end
      if (cycle == period_at && period_model != period_target) begin
        period_model = period_target;
        comp_open = 0;
        first = 1;
        skip = 1;
        hold_open = 0;
        hold_valid = 0;
      end

      // outputs of this cycle
      if (check_enable && period_model == period_target && cycle > period_at + 2 &&
          lock_period !== 18'(period_model + trim_shown + data_trim_shown))
        fail($sformatf(
             "period out %h, expected %h",
             lock_period,
             18'(period_model + trim_shown + data_trim_shown)
             ));
      if (trim_change && cycle >= trim_at) begin
        trim_shown  = trim_pending;
        trim_change = 0;
      end
      if (data_trim_change && cycle >= data_trim_at) begin
        data_trim_shown  = data_trim_pending;
        data_trim_change = 0;
      end
      if (fallback_visible_at >= 0 && cycle >= fallback_visible_at) begin
        fallback_shown = fallback;
        fallback_visible_at = -1;
      end
      if (check_enable) begin
        if (lock_trim !== 18'(trim_shown + data_trim_shown))
          fail($sformatf("trim %0d, expected %0d", lock_trim, trim_shown + data_trim_shown));
        if (lock_timed !== timed_expected)
          fail($sformatf("timed point %b, expected %b", lock_timed, timed_expected));
        if (lock_fallback !== fallback_shown)
          fail($sformatf("fallback %b, expected %b", lock_fallback, fallback_shown));
        if (adjust_queue.size() > 0 && adjust_queue[0].cycle == cycle) begin
          if (!lock_adjust_valid || int'(lock_adjust) != adjust_queue[0].value)
            fail($sformatf(
                 "adjust %b %0d, expected %0d at %0d",
                 lock_adjust_valid,
                 lock_adjust,
                 adjust_queue[0].value,
                 cycle
                 ));
          void'(adjust_queue.pop_front());
        end else if (lock_adjust_valid) begin
          fail($sformatf("unexpected adjust %0d", lock_adjust));
        end
        if (frame_count == 10'(latency + window + 12) && fallback_visible_at < 0 &&
            lock_locked !== (leader && sync_en || follower && !fallback && trimmed && misses == 0))
          fail($sformatf("locked %b", lock_locked));
      end
      while (adjust_queue.size() > 0 && adjust_queue[0].cycle < cycle)
      void'(adjust_queue.pop_front());

      // fallback decision due in this cycle
      if (fb_decision && cycle == fb_decide_at) begin
        fb_decision = 0;
        if (!frame_start && fallback && follower && !dead) begin
          if (fb_value > int'(fallback_bin)) begin
            adjust_queue.push_back('{cycle + 3, -1});
            fallback_steps++;
          end else if (fb_value < -int'(fallback_bin)) begin
            adjust_queue.push_back('{cycle + 3, 1});
            fallback_steps++;
          end
        end
      end

      // heartbeat steering, registered state of this cycle first
      begin
        bit run;
        bit heard;
        run = follower && fallback_shown;
        heard = rx_valid && rx_type == 4'(SHARE_TYPE) && rx_timed && !rx_own && stamp_quiet;
        if (heard && run && !dead) data_ignored++;
        if (rx_valid && rx_type == 4'(SHARE_TYPE) && !heard && run && dead) data_rejected++;
        if (heard && run && dead) begin
          take_at = cycle + 1;
          take_error = stamp - (TIMED_COUNT + TIMED_LATENCY + int'(line_delay));
        end
        if (data_sync) begin
          stamp = count;
          stamp_quiet = data_quiet;
        end

        if (!run || !dead) begin
          span = SPAN_MAX;
          span_ok = 0;
          if (!run && (data_trim != 0 || data_trim_change)) begin
            data_trim = 0;
            data_trim_pending = 0;
            data_trim_at = cycle + 1;
            data_trim_change = 1;
          end
        end else if (take_at == cycle) begin
          int step;
          int delta;
          bit whole;
          step = clamp(take_error, -int'(max_slew), int'(max_slew));
          whole = step == take_error;
          adjust_queue.push_back('{cycle + 2, step});
          data_steps++;
          if ((take_error < 0 ? -take_error : take_error) > data_worst)
            data_worst = take_error < 0 ? -take_error : take_error;
          if (span_ok && span >= 16 && span < SPAN_MAX) begin
            int j;
            j = 4;
            while ((2 << j) <= span) j++;
            delta = j <= 6 ? take_error * (1 << (6 - j)) : take_error >>> (j - 6);
            data_trim = clamp(data_trim + delta, -DATA_TRIM_MAX, DATA_TRIM_MAX);
            data_trim_pending = data_trim;
            data_trim_at = cycle + 1;
            data_trim_change = 1;
          end
          if (verbose)
            $display("%0t %m heartbeat error %0d span %0d trim %0d", $time, take_error, span,
                     data_trim);
          span = 0;
          span_ok = whole;
        end else if (frame_start && span != SPAN_MAX) begin
          span++;
        end

        // dead line: frames of fallback without a counted fall
        if (!run) begin
          fall_seen = 0;
          quiet_frames = 0;
          dead = 0;
        end else if (counted_before) begin
          fall_seen = 1;
          quiet_frames = 0;
          dead = 0;
        end else if (frame_start) begin
          if (!fall_seen) begin
            if (quiet_frames != 15) quiet_frames++;
            if (loss_count != 0 && quiet_frames >= loss_count) dead = 1;
          end
          fall_seen = 0;
        end
        timed_expected = leader && sync_en && count == TIMED_COUNT;
      end

      // edges
      fall = line_prev && !sync_sync;
      counted = fall && since > blackout;
      rise = rise_wait && sync_sync && since > blackout;
      if (rise) begin
        rise_wait = 0;
      end

      // leaving the follower mode
      if (!follower) begin
        if (fallback) begin
          fallback = 0;
          fallback_visible_at = cycle + 1;
        end
        misses = 0;
        comp_open = 0;
        first = 1;
        trimmed = 0;
        hold_open = 0;
        hold_valid = 0;
        if (trim != 0 || trim_change) begin
          trim = 0;
          trim_pending = 0;
          trim_at = cycle + 1;
          trim_change = 1;
        end
      end

      // frame start: close the last window, open the next
      if (frame_start) begin
        if (window_valid && follower && !taken) begin
          if (verbose) $display("%0t %m miss at %0d", $time, cycle);
          misses_seen++;
          comp_open = 0;
          hold_open = 0;
          if (!fallback) begin
            misses++;
            if (loss_count != 0 && misses >= loss_count && !cfg_switch) begin
              fallback = 1;
              misses = 0;
              fallback_visible_at = cycle + 2;
              if (hold_valid) begin
                trim = hold_trim;
                trim_pending = hold_trim;
                trim_at = cycle + 2;
                trim_change = 1;
              end
            end
          end
        end
        if (cfg_switch && fallback) begin
          fallback = 0;
          misses = 0;
          comp_open = 0;
          hold_open = 0;
          fallback_visible_at = cycle + 1;
        end

        // a new leader: follow its pulse, the next window a first window
        if (relock) begin
          fallback = 0;
          misses = 0;
          comp_open = 0;
          hold_open = 0;
          hold_valid = 0;
          first = 1;
          trimmed = 0;
          fallback_visible_at = cycle + 1;
        end
        window_valid = follower;
        taken = 0;
        fb_fall = 0;
        fb_rise = 0;
        fb_done = 0;
        fb_decision = 0;
        fb_width = sync_width;
      end

      // A rise is stored before this cycle's acceptance, which drops it.
      if (rise && fallback) begin
        fb_rise = 1;
        fb_rise_at = cycle;
        fb_rise_time = since;
      end

      if (frame_start) begin
        if (cand && int'(cycle - cand_y) <= window - latency)
          accept(cand_y, int'(cand_y - (cycle + latency)));
        cand = 0;
      end

      if (counted) begin
        if (count >= latency - window && count <= latency + window && !taken)
          accept(cycle, count - latency);
        else if (count > latency + window) begin
          cand   = 1;
          cand_y = cycle;
        end
      end

      if (fallback && fb_fall && fb_rise && !fb_done && !fb_decision) begin
        longint later;
        later = fb_rise_at + 1 > fb_accept + 2 ? fb_rise_at + 1 : fb_accept + 2;
        fb_decision = 1;
        fb_decide_at = later;
        fb_value = fb_width - 2 * fb_error - fb_rise_time;
        fb_done = 1;
      end

      if (counted) begin
        since = 1;
        rise_wait = 1;
      end else if (since < 1023) begin
        since++;
      end
      counted_before = counted;
      line_prev = sync_sync;
      cycle++;
    end
  end

endmodule
