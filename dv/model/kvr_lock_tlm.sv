package kvr_lock_tlm_pkg;

  localparam longint TRIM_MAX = 2047;
  localparam longint STAMP_MASK = (64'd1 << 26) - 1;
  localparam longint HOLD_MASK = (64'd1 << 19) - 1;  // cycle stamps of the held estimate

  // COMPENSATOR STATE
  typedef struct {
    longint trim;          // t, 1/256 count
    bit     first;         // the next window to close is a first window
    bit     skip;          // the next accepted fall opens no window
    bit     open;
    longint start;         // cycle stamp of the fall that opened the window
    int     falls;         // accepted falls since it opened
    bit     hold_open;
    longint hold_start;
    int     hold_periods;  // periods in the span so far
    bit     hold_valid;
    int     hold_log2;     // log2 of the span of the held estimate
    longint hold_trim;
  } kvr_lock_comp_t;

  // RESULT OF ONE CLOSED WINDOW
  typedef struct {
    longint count;        // C
    longint difference;   // D
    longint trim_before;
    longint trim_after;
    bit     first;
  } kvr_lock_window_t;

  function automatic longint clamp_trim(input longint value);
    if (value > TRIM_MAX) return TRIM_MAX;
    if (value < -TRIM_MAX) return -TRIM_MAX;
    return value;
  endfunction

  // Reset, and entry to the follower mode from off or leader. The trim is 0
  // in off and leader, so it starts from 0 here. The first accepted fall
  // after reset opens no window.
  function automatic void comp_reset(inout kvr_lock_comp_t state, input bit after_reset = 1'b1);
    state.trim = 0;
    state.first = 1'b1;
    state.skip = after_reset;
    state.open = 1'b0;
    state.start = 0;
    state.falls = 0;
    state.hold_open = 1'b0;
    state.hold_start = 0;
    state.hold_periods = 0;
    state.hold_valid = 1'b0;
    state.hold_log2 = 0;
    state.hold_trim = 0;
  endfunction

  // Missed capture window, fallback, leaving the follower mode or a change of
  // the period in force. Only the last makes the next window a first window,
  // and its first accepted fall opens none, because the leader may take the
  // new period a frame later.
  function automatic void comp_discard(inout kvr_lock_comp_t state, input bit period_change);
    state.open = 1'b0;
    state.hold_open = 1'b0;
    if (period_change) begin
      state.first = 1'b1;
      state.skip = 1'b1;
      state.hold_valid = 1'b0;
    end
  endfunction

  // HOLD ESTIMATE
  // Every span of 16, 32, 64, 128 and 256 periods from the fall that opened
  // the run gives 256 C / 2^j - P. The run restarts after 256 periods, and a
  // shorter span never replaces a longer estimate.
  function automatic void hold_fall(inout kvr_lock_comp_t state, input longint y,
                                    input longint period);
    int span_log2;
    if (!state.hold_open) begin
      state.hold_open = 1'b1;
      state.hold_start = y;
      state.hold_periods = 0;
      return;
    end
    state.hold_periods++;
    span_log2 = -1;
    for (int j = 4; j <= 8; j++) if (state.hold_periods == (1 << j)) span_log2 = j;
    if (span_log2 >= 0 && (!state.hold_valid || span_log2 >= state.hold_log2)) begin
      state.hold_trim =
          clamp_trim((((y - state.hold_start) & HOLD_MASK) <<< (8 - span_log2)) - period);
      state.hold_valid = 1'b1;
      state.hold_log2 = span_log2;
    end
    if (state.hold_periods == 256) begin
      state.hold_start   = y;
      state.hold_periods = 0;
    end
  endfunction

  // SYNC loss: the held estimate becomes the trim, if there is one. Returns
  // 1 when it does.
  function automatic bit comp_loss(inout kvr_lock_comp_t state);
    if (!state.hold_valid) return 1'b0;
    state.trim = state.hold_trim;
    return 1'b1;
  endfunction

  // One accepted fall at cycle stamp y. Returns 1 when it closes a window,
  // with the arithmetic of that window in result.
  function automatic bit comp_fall(inout kvr_lock_comp_t state, input longint y,
                                   input longint period, input int log2_m, input int zero_bin,
                                   output kvr_lock_window_t result);
    longint n, bin;
    result = '{default: 0};
    if (!state.open && state.skip) begin
      state.skip = 1'b0;
      return 1'b0;
    end
    hold_fall(state, y, period);
    if (!state.open) begin
      state.open  = 1'b1;
      state.start = y;
      state.falls = 0;
      return 1'b0;
    end
    state.falls++;
    if (state.falls < (1 << log2_m)) return 1'b0;

    result.count = (y - state.start) & STAMP_MASK;
    n = period + state.trim;
    result.difference = 256 * result.count - (n <<< log2_m);
    result.trim_before = state.trim;
    result.first = state.first;
    bin = longint'(zero_bin) <<< log2_m;
    if (state.first) state.trim = clamp_trim(state.trim + (result.difference >>> log2_m));
    else if (result.difference > bin) state.trim = clamp_trim(state.trim + 1);
    else if (result.difference < -bin) state.trim = clamp_trim(state.trim - 1);
    result.trim_after = state.trim;
    state.first = 1'b0;
    state.start = y;
    state.falls = 0;
    return 1'b1;
  endfunction

  // SLOT OFFSETS
  // Offset of a slot in 10.8 counts, 0 for a phase with no slot.
  function automatic longint slot_offset(input longint period, input int phases, input int slot,
                                         input bit valid);
    if (!valid || phases == 0 || slot >= phases) return 0;
    return longint'(slot) * (period / phases);
  endfunction

  // Count at which an enabled channel without dither is first high in a
  // frame, or -1 when the phase has no slot. The request is made at the
  // integer count of the offset.
  function automatic int turn_on_count(input longint period, input int phases, input int slot,
                                       input bit valid);
    if (!valid || phases == 0 || slot >= phases) return -1;
    return int'(slot_offset(period, phases, slot, valid) >>> 8) + 1;
  endfunction

endpackage
