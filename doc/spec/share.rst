Current share
=============

The share unit (``kvr_share``) averages each phase's current over a frame,
sends the die's sum and active count in its SHARE frame, keeps the table of
every die's last SHARE frame and derives the die's share error and the
per-phase on-time trims. Shedding decisions are not in this unit yet.

Phase averages
--------------

A sample of code 1023 marks the stage absent, and ``share_absent_o`` shows
whether the latest sample of each phase had that code. Absent samples are
skipped by the average.

Each phase sums the first eight present samples after a frame start. A
sample in the frame start cycle counts toward the new frame. At the next
frame start the sum, shifted right by 3, is published on
``share_phase_avg_o`` in the cycle after the frame start. A frame with fewer
than eight present samples keeps the previous average. Eight samples 32
cycles apart always fit in the shortest period of 283 counts.

The die report is formed from the published averages and the active mask
taken at the frame start:

* die sum, the sum of the active phases' averages (12 bits);
* active count (3 bits);
* die mean, ``floor(die sum / active count)`` from ``kvr_div``, or 0 with
  no active phase.

All three change together, within 24 cycles of the frame start.

SHARE frame
-----------

While ``enum_run_i`` is high and ``share_interval_i`` is not 0, a timer
raises ``tx_req_o`` every ``share_interval_i`` x 256 cycles, the first time
that many cycles after ``enum_run_i`` rises. The request and its fields are
held unchanged until ``tx_done_i``, and an interval that ends while a
request is still waiting is skipped. ``share_heartbeat_o`` pulses in the
cycle after ``tx_done_i``.

=========  ========================================
field      value
=========  ========================================
type       ``KVR_FT_SHARE``
id         ``{enum_index_i, enum_epoch_i}`` at the request
payload    [23:12] die sum, [11:9] active count, [8:0] zero
=========  ========================================

When the frame is done, its die mean becomes the sent mean, and it is
valid when the active count sent was not 0.

Stack table and share error
---------------------------

Every received SHARE frame, the die's own included, writes (die sum, active
count) into an eight-entry table at the sender index ``rx_id_i[7:5]``.
Indices at or beyond ``MAX_DIES`` are ignored. Running totals of the table
follow every write, and ``kvr_div`` gives the stack average
``floor(total sum / total count)`` when the total count is not 0.

The share error, in integrator units per voltage-loop sample, is

``share_err_o = sat16((stack average - sent mean) * share_gain_i)``

It is 0 unless ``enum_run_i`` is high, a local phase is active, the sent
mean is valid and the stack average exists. It settles within 48 cycles of
a table write or a sent frame. We use the sent mean rather than the mean of
the latest frame so that every die works from the values the others hold,
and a die alone on the stack always has a share error of 0.

Trims
-----

Each frame's die mean and averages give a step for every phase,
``((die mean - average) * trim_gain_i) >>> 4``. At the next frame start
every active phase takes

``trim = clamp(trim + step, -limit, +limit)``

where the limit is ``trim_limit_i``, at most 2047. Inactive phases get 0.
The new trims appear on ``share_trim_o`` two cycles after the frame start,
signed with 1/256 count LSB. While ``enum_run_i`` is low every trim is 0. A
die with one active phase has a step of 0, so a trim that starts at 0 stays
there. A trim is clamped again only at a frame start, so a smaller limit
takes effect at the next one.

Not covered
-----------

* Table entries are kept until the same index sends again or the die is
  reset. A die that leaves the stack stays in the stack average until its
  index is reused, because the unit has no input for the live die map.
* Shedding decisions (add and drop thresholds) are not built.

Shedding
--------

Shedding is not built yet. These rules bind it.

* A load step changes no configuration. Every die keeps the permutation of
  the full phase set next to the one in force. After an all-on the leader
  widens one SYNC pulse to twice ``SYNC_WIDTH``, and every die switches to
  the full set at the next frame start, so the woken phases keep their
  slots. Later commits shed phases again.
* The integrator of a die with no active phase holds (``integ_hold_i`` is
  wired to the empty active mask). When the die's first phase is added, or
  the die joins, its integrator is preloaded from the running on-time that
  the leader broadcasts in its SHARE frame, so the new phase starts near the
  stack's duty.
* The leader's phases are shed first, and the active set spans at least two
  dies while two are live.

Verification
------------

``tb_share`` checks the unit against a reference model written from this
page, under the event simulator and Verilator, at 4 phases and 8 dies, 1
phase, and 2 phases with 4 dies. Samples arrive every 32 cycles with random
noise and absent codes, and frames last a random 283 to 708 cycles. A link
stand-in serves each request after 1 to 900 cycles and echoes the frame
back as a receive.

* Averages and absent flags at every frame start, trims two cycles later.
* Request spacing, fields and payload of every SHARE frame, and the
  heartbeat.
* The share error after frames injected for random dies, other frame types
  ignored, saturation at gain 255 and trims at their clamp.
* One active phase alone on the stack, with no trim and no share error.
* Stopping the run, and reset three times with a request pending.

The bound checker ``kvr_share_checker`` asserts that a request is held with
stable fields until done, that the heartbeat follows a done, that the share
error is 0 while stopped and that trims stay within a stable limit.
