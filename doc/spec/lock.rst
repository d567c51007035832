Lock
====

The lock unit (``kvr_lock``) sends the leader's SYNC pulse and turns the
period and the die's slots into turn-on offsets. This landing holds the
leader path and the offsets. The follower path is not built yet (see the
last section).

Leader SYNC
-----------

While ``enum_leader_i`` and ``enum_sync_en_i`` are both high, every frame
start pulls SYNC. ``sync_pull_o`` is a flop. It goes high in the cycle after
the frame start and stays high for exactly ``sync_width_i`` cycles, the value
taken at the frame start. A width of 0 sends no pulse. When either input
falls, the pull is released in the next cycle.

The leader applies no trim:

=======================  =====================================
output                   leader value
=======================  =====================================
``lock_period_o``        ``period_i``
``lock_adjust_valid_o``  low, ``lock_adjust_o`` is 0
``lock_locked_o``        high
``lock_fallback_o``      low
``lock_trim_o``          0
=======================  =====================================

Slot offsets
------------

Every change of ``period_i``, ``enum_phases_i`` (N), ``seq_slot_i`` or
``seq_slot_valid_i`` starts a new offset set. The unit keeps a snapshot of
these inputs and works from it in two steps:

* ``kvr_div`` divides the 10.8 period by N, which gives the slot length
  ``floor(period / N)`` in 10.8 counts (18 cycles).
* Each phase multiplies its slot by the slot length with one shift-add a
  cycle, most significant slot bit first (5 cycles). The offset is
  ``slot * slot_length``.

A phase whose slot is not valid, or whose slot is not below N, gets offset
0, and N = 0 gives 0 for every phase. Offsets are 0 from reset until the
first set is applied.

A finished set is applied at the next frame start, if the inputs still
match its snapshot, and ``lock_offset_o`` changes in the cycle after that
frame start. A set is ready at most 32 cycles after the last input change,
so the first frame start that comes 32 or more cycles after a change always
carries the new offsets. If the inputs change while a set is being
computed, that set is dropped and a new one starts when the divider is
free. The offsets therefore never change between frame starts, and the
offsets of one N are never mixed with another N.

Because every offset is ``slot * floor(period / N)`` with slot below N, it
is always below the period it was computed from.

Not built
---------

The follower path is not in the RTL yet. A die that is not the leader, or
whose ``enum_sync_en_i`` is low, releases SYNC, reports ``lock_locked_o``
low, gives ``lock_period_o = period_i`` with no trim and no adjustment, and
still computes its offsets as above. The following are missing:

* the capture window around the expected frame start and the latency
  compensation (two synchronizer cycles plus ``line_delay_i``);
* the phase detector and its correction of at most ``max_slew_i`` counts
  through ``lock_adjust_o`` on the frame in progress;
* the frequency compensator over M = 2^``log2_m_i`` accepted SYNC periods
  with its zero-error bin ``zero_bin_i``;
* SYNC loss after ``loss_count_i`` empty windows, and the fallback with the
  up/down interval counter (``fallback_bin_i``, ``blackout_i``), in which
  every die pulls SYNC at its own frame start.

``line_delay_i``, ``capture_window_i``, ``max_slew_i``, ``log2_m_i``,
``loss_count_i``, ``zero_bin_i``, ``fallback_bin_i``, ``blackout_i``,
``dpwm_frame_count_i`` and ``sync_sync_i`` are not read, and their lint
waivers say so.

Limits of this version
----------------------

* ``lock_period_o`` follows ``period_i`` at once, while the offsets for a
  new period arrive at the next frame start after the set is ready. After a
  period write the timebase can therefore run one or two frames with the
  new period and the old offsets.
* The unit sees only the N in force. When N changes at a commit frame F,
  the offsets for it follow at the first frame start at least 32 cycles
  later, one frame after F. Computing the set during the commit lead needs
  the pending N and the activation frame as inputs.

Verification
------------

``tb_lock`` drives the unit with a stand-in timebase and checks it against
a reference model written from this page. It runs under the event simulator
and Verilator at 1, 3 and 4 phases a die. The bound checker
``kvr_lock_checker`` asserts the pulse width, the release by a follower,
that a pulse starts only at a frame start and that every offset is below a
settled period.

* SYNC pulse timing and width every cycle, with random widths and with the
  leader and sync enable dropped at random times.
* Offsets for N of 1, 3, 4, 31 and 32 at periods of 531.25, 283.33 and
  708.33 counts, slots at or beyond N and invalid slots.
* N changes of 16 to 32 and 32 to 16 with new slots. Offsets change only in
  the cycle after a frame start.
* 60 random settings, a quarter of them changed again before the set was
  ready.
* Reset during a divide and during a pulse. Outputs are clear in reset and
  offsets stay 0 until the first set.
