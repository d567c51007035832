Current share
=============

The share unit (``kvr_share``) averages each phase's current over a frame,
sends the die's sum, active count and live count in its SHARE frame, keeps
the table of every member die's last SHARE frame and derives the die's share
error and the per-phase on-time trims. On the leader it also decides how
many phases are active (``kvr_share_shed``).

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

The live count is the number of phases set in ``live_mask_i``, which marks
the local phases that own an entry in the charge-time table (live, and
present at charging). It does not change when phases are shed.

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
payload    [23:12] die sum, [11:9] active count, [8:6] live count,
           [5:0] zero
=========  ========================================

The live count is taken from ``live_mask_i`` two cycles before the request
rises. When the frame is done, its die mean becomes the sent mean, and it is
valid when the active count sent was not 0.

Stack table and share error
---------------------------

Every received SHARE frame from a member die, the die's own included, writes
(die sum, active count, live count) into an eight-entry table at the sender
index ``rx_id_i[7:5]``. A die is a member when its bit is set in
``enum_members_i``. Frames from other dies and indices at or beyond
``MAX_DIES`` are ignored.

The entry of a die that is not a member is cleared. A scan visits one index
a cycle and zeroes a non-member's entry that is not already zero, so an entry
is gone within 8 cycles of the member map dropping its die. A die that
leaves the stack therefore leaves the stack average, and a die that joins
counts only from its first SHARE frame.

Running totals of the table follow every write: the total sum and active
count, the total live count L and the number of dies with a live count above
0. ``kvr_div`` gives the stack average ``floor(total sum / total count)``
when the total count is not 0.

The share error, in integrator units (2^-12 count), is

``share_err_o = sat16((stack average - sent mean) * share_gain_i)``

during a window of 16 cycles, from 50 to 65 cycles after ``tx_done_i`` of
the die's own SHARE frame, and 0 at every other time. With the error
samples 16 cycles apart, the voltage loop adds it to the integrator at
exactly one sample per sent frame. The own frame is written to the table in
the cycle of ``tx_done_i``, and the value settles within 48 cycles of a table
write, so the window sees the frame just sent.

The error is also 0 unless ``enum_run_i`` is high, a local phase is active,
the sent mean is valid and the stack average exists. We use the sent mean
rather than the mean of the latest frame so that every die works from the
values the others hold, and a die alone on the stack always has a share
error of 0.

Share loop gain
~~~~~~~~~~~~~~~

The share information changes once a SHARE interval, so the error is applied
once an interval. Applying it at every error sample, hundreds of times
between two frames, multiplies the loop gain by the samples in an interval
(512 at SHARE_INTERVAL 32), and the dies' on-times run to their clamps.

The plant of the share loop is the current difference between dies for a
difference in on-time. One count of on-time difference shifts the phase's
average switch voltage by Vin / T, and only the stage resistance R limits
the current it drives, so

``K = Vin / (T x R x A)``

codes per count, where T is the period in counts and A the current code
scale. With the figures of the stack testbench (Vin 12 V, T 531.25 counts,
R 0.5 mOhm of inductor DCR, A 0.1 A per code) K is 452 codes per count. A
die whose mean is n codes above the stack average moves its on-time by
``GAIN x n / 4096`` counts, so the loop gain per interval is

``lambda = GAIN x K / 4096``

which is 0.11 for every step of GAIN and 0.44 at the reset value of 4. Each
die's deviation from the stack average sees this same gain, whatever the
number of dies from 2 to 8. The measurement lags the correction by up to one
interval, and a loop of gain lambda with one interval of delay is stable for
lambda below 1, that is for GAIN up to 8 with this plant. The reset value
therefore leaves a margin of 2 in gain. The circulating current between dies
settles with L / R (300 us with 150 nH), which is longer than the interval,
so the current moves less than the full K in one interval and the real
limit lies above GAIN 8, but we state only the bound of lambda below 1.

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

Shedding decision
-----------------

The leader compares the stack current with two thresholds and asks
enumeration for a commit with a new active count A. Every die runs the
decision, and only the leader's requests leave the unit. A count moves one
phase per commit, except for the full set after an all-on and the repairs
below.

The stack current S is the total sum of the table, in current codes. The
thresholds are per phase:

* ``shed_add_i`` (SHED.ADD) is the current per active phase above which a
  phase is added. With C phases active, one is added when ``S > ADD x C``.
* ``shed_drop_i`` (SHED.DROP) is the current per remaining phase below which
  a phase is dropped. One is dropped when ``S < DROP x (C - 1)``, that is,
  when the phases left after the drop would each carry less than DROP.

With ADD above DROP neither step can undo the other at once, at any C.
Shedding is enabled only while DROP is not 0 and ADD is above DROP. While it
is disabled the leader asks for the full set whenever phases are shed, so the
reset values of 0 keep every live phase active.

Counts
~~~~~~

* L is the table's total live count and C the count in force:
  ``C = L`` when ``enum_active_count_i`` is 0 or at least L, and
  ``C = enum_active_count_i`` otherwise.
* The minimum M is 2 when two or more member dies report live phases, and 1
  otherwise. In the shed order the last phases to go are the local phases 0
  of the non-leader dies, so two active phases always lie on two dies.
* A request never asks for less than M or more than L. The full set is sent
  as count 0, so a die that joins later is active too.

Rules
~~~~~

The decision is taken once a frame. Its inputs are sampled at the end of
the frame start cycle c, and the request is asserted in cycle c + 3. The
first rule that holds sets the target T:

=====  ==========================================  ===================
rule   condition                                   T
=====  ==========================================  ===================
1      an all-on has ended since the count was     L (sent as 0)
       last full, or shedding is disabled, and
       ``C < L``
2      ``C < M``                                   M
3      dwell passed, ``C < L`` and ``S > ADD x C``  C + 1
4      dwell passed, ``C > M`` and                 C - 1
       ``S < DROP x (C - 1)``
=====  ==========================================  ===================

A target equal to L is sent as 0. No rule applies unless every member has
sent a SHARE frame since it became a member, L is not 0, and at least one
frame start has passed since the last request and the end of the last busy
period. The dwell has passed when the frame starts counted since then
(saturating at 65,535) reach ``shed_dwell_i``. The counter restarts while
``enum_run_i`` is low, while ``enum_commit_busy_i`` is high and at every
request.

``share_shed_req_o`` is a one-cycle pulse with ``share_shed_count_o``. It is
asserted only if ``enum_run_i`` and ``enum_leader_i`` are high and
``enum_commit_busy_i`` and ``vloop_all_on_i`` are low, in both cycle c + 2
and cycle c + 3. A request that is gated off is not remembered, and the next
frame decides again. A request that enumeration ignores is asked again at a
later frame, after the dwell for rules 3 and 4. Enumeration must therefore
raise ``enum_commit_busy_i`` before the second frame start after a request
it takes, or the unit can ask again.

All-on and load release
~~~~~~~~~~~~~~~~~~~~~~~

A load step changes no configuration. While ``vloop_all_on_i`` is high no
request is made. When it falls while the die runs, the die marks the add as
due, and the leader's next request is the full set (rule 1), which waits
only for the busy flag and one frame start. The mark is cleared at a frame
start where the count in force is full and the table is complete, or when
the die stops.

A load release while a commit is pending acts through pulse skipping only.
The unit makes no request while ``enum_commit_busy_i`` is high, so a drop
waits for the pending commit and then for the dwell.

Ports
~~~~~

==========================  =====  ========================================
port                        bits   meaning
==========================  =====  ========================================
``shed_drop_i``             12     DROP, current code per remaining phase
``shed_add_i``              12     ADD, current code per active phase
``shed_dwell_i``            16     dwell in frames, 0 acts as 1
``live_mask_i``             P      local phases that own a table entry
``enum_leader_i``           1      the die is leader
``enum_members_i``          D      member map in force
``enum_commit_busy_i``      1      a commit is in progress
``enum_active_count_i``     6      A in force, 0 for every live phase
``vloop_all_on_i``          1      all-on in progress
``share_shed_req_o``        1      one-cycle commit request
``share_shed_count_o``      6      requested A, 0 for every live phase
==========================  =====  ========================================

P is ``PHASES_PER_DIE`` and D is ``MAX_DIES``.

Current-share accuracy
----------------------

Two loops set the currents. Per-phase trims spread the current evenly within
a die, so inductance spread and stage gain mismatch inside a die are taken
out until a trim reaches its limit. The share error equalizes the die means
through each die's own integrator.

In steady state each die's integrator must return to the same value every
interval. Die d samples the common error e with its own ADC offset o(d),
and takes ``16 x SHARE_INTERVAL`` error samples of ``KI x (e + o(d))`` in an
interval and one share error. Its share difference therefore settles at
``-16 x SHARE_INTERVAL x KI x (e + o(d)) / GAIN`` codes, and the
count-weighted differences of all dies sum to zero. Two dies' measured means
differ by ``16 x SHARE_INTERVAL x KI x |o(a) - o(b)| / GAIN``. The terms
below add to that for the current each stage actually carries:

=========================================  ===================================
source                                     difference between two dies
=========================================  ===================================
error ADC offsets of +1 and -1 LSB         ``32 x SHARE_INTERVAL x KI / GAIN``
                                           codes
current ADC offsets of +1 and -1 LSB       2 codes
floors of the phase average and die mean   below 2 codes
stage gain mismatch of m                   ``2 x m x I`` (I per phase)
=========================================  ===================================

We state the accuracy as the largest difference between any two dies' mean
phase currents in steady state, in current codes, averaged over at least
eight SHARE intervals:

``32 x SHARE_INTERVAL x KI / GAIN + 4 + 2 x m x I``

The first term is the integrator drift that the offsets cause over one
interval, divided by GAIN, and the stability bound above keeps GAIN at 8 or
below. A useful figure therefore needs a short SHARE_INTERVAL or a small KI.
At the settings of ``stack_share_offsets_d2`` (SHARE_INTERVAL 32, KI 2,
GAIN 4) the first term is 512 codes, five times the 100 codes a phase
carries. At those of ``stack_share_accuracy`` (SHARE_INTERVAL 128, KI 4) it
is 4,096 codes. The share loop cannot hold offsets of 1 LSB at these
settings, and both tests fail (see the results below).

Inductance spread adds no term while the trims are inside their limit. The
figure assumes every die has the same active count.

Results
~~~~~~~

``make test`` runs the stack share tests. We ran them under the event
simulator alone (``dv/run_tests.py --sim event stack_share``), with the
window above:

* ``stack_share_offsets_d2``: no fault, the dies' on-times steady at 32.7
  and 30.5 counts, sent means of 659 and 0 codes in the second half. The
  check against the bound of the stack testbench (``2 x KI / GAIN + 1``, 2
  codes) fails.
* ``stack_share_accuracy`` runs with SHARE.GAIN 0, which its
  ``share_gain_set`` check rejects. Run by hand with ``+share_gain=4``, die 0
  latched overcurrent and carried 0 A, and the spread was 99 codes against
  the 11 codes the testbench computes.

The three ``sweep_share_offsets`` lines of ``make sweep``, run the same way,
gave a steady spread of 518 codes with the other die at 0 (figure 516) at
GAIN 4, and an overcurrent latch at GAIN 1 (figure 2,052) and on 8 dies at
SHARE_INTERVAL 64 (figure 1,028).

The bounds both testbenches compute follow the figure this page gave before
the window, ``2 x KI / GAIN``, and no longer match it.

Not covered
-----------

* The live count does not drop for a phase that is later latched faulted,
  because it follows the charge-time table.
* A SHARE frame whose live count is above ``PHASES_PER_DIE`` is taken as
  sent. Every die of a stack has the same phase count, so only a corrupted
  frame that passes the CRC can carry one.

Shedding rules of the stack
---------------------------

* A load step changes no configuration. It acts only through the force-on,
  which every live phase takes, shed or not, and needs no slot. The leader
  commits the full set after the all-on ends, and later commits shed phases
  again.
* The integrator of a die with no active phase holds (``integ_hold_i`` is
  wired to the empty active mask). When the die's first phase is added, or
  the die joins, its voltage loop is preloaded with the leader's on-time
  from the ACTIVE frame, so the new phase starts near the stack's duty.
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
* Request spacing, fields and payload of every SHARE frame, the live count
  included, and the heartbeat.
* The share error after frames injected for random dies, other frame types
  ignored, saturation at gain 255 and trims at their clamp. The share error
  is checked in its window once the inputs have been quiet for 48 cycles,
  and must be 0 at every other cycle. The test fails if no non-zero share
  error was checked.
* Random member maps with random live masks, where frames of non-members
  are dropped and their entries leave the stack average.
* One active phase alone on the stack, with no trim and no share error.
* Stopping the run, and reset three times with a request pending.
* No shed request with the thresholds at 0.

``tb_share_shed`` checks the decision against a reference model of the
rules above, every cycle, under both simulators. Frames last 30 to 70
cycles, the testbench injects the SHARE frames of the member dies, and a
commit stand-in raises the busy flag after a request and switches the
active count at a frame start. Scenarios, selected by ``+scenario=NAME``:

=========  ==============================================================
scenario   what it drives
=========  ==============================================================
steps      falling current down to the two-die minimum, a hold inside the
           band, a current exactly at each threshold and one code beyond,
           and rising current back to the full set, on 2 to 8 dies
gating     all-on with the add after it, a load release during the add
           commit, a commit of another kind, a follower, a stopped die,
           and requests that enumeration ignores
members    members that leave (their frames then ignored) and join (no
           decision until they report), other frame types, thresholds at 0
           and ADD not above DROP
single     one die, down to one phase and back
random     600 random actions on a random stack, twice
=========  ==============================================================

CI runs every scenario at 4 phases and 8 dies. ``make sweep`` adds steps
and random at 2 phases with 4 dies, and gating and random at 1 phase.

The bound checker ``kvr_share_checker`` asserts that a request is held with
stable fields until done, that the heartbeat follows a done, that the share
error is 0 while stopped and outside its window after a done, that trims stay within a stable limit, that a shed
request is a single cycle made only by a running leader outside a commit and
an all-on, that its count is below L and not 1 while two dies are live, and
that the live totals stay within the stack's size.
