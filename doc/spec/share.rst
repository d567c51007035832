Current share
=============

The share unit (``kvr_share``) averages each phase's current over a frame,
sends the die's sum, active count and live count in its SHARE frame, keeps
the table of every member die's last SHARE frame and derives the die's share
error and the per-phase on-time trims. On the leader it also decides how
many phases are active (``kvr_share_shed``). The phase averages, the die
report and the trims are placed in ``kvr_share_avg``, and the SHARE frames,
the stack table and the share error in ``kvr_share`` itself.

Phase averages
--------------

A sample of code 1023 marks the stage absent, and ``share_absent_o`` shows
whether the latest sample of each phase had that code. Absent samples are
skipped by the average.

Each phase sums every present sample of a frame, up to 31. A sample in the
frame start cycle counts toward the new frame. At the next frame start the
phase's ``kvr_div`` divides the sum by the number of samples, and the
average, ``floor(sum / samples)``, is published on ``share_phase_avg_o`` 17
cycles after the frame start. A frame with fewer than eight present samples
keeps the previous average. With samples 32 cycles apart, the shortest period
of 283 counts holds 8 and the longest of 708 counts at most 23.

The whole frame is averaged because the inductor ripple (about 6 A peak to
peak at 150 nH and 800 kHz) is a sawtooth locked to the phase's slot. An
average over the first half of the frame only would read a phase up to a
quarter of the ripple high or low depending on its slot, and the trims and
the share loop would then hold the true currents that far apart.

The die report is formed from the published averages and the active mask
``active_mask_i`` taken at the frame start. The mask holds the local phases
that switch in the configuration in force, which in the die is the
enumeration unit's active mask (the live mask in RUN) with the sequencer's
slot valid bits, less the phases with a latched OC fault. A shed phase is
not active, and neither is a faulted phase that waits for the commit that
removes it, nor a phase that the lock unit holds off after a full switch
the die could not see, so its zero average does not pull the die mean
down. At a switch the frame start
still sees the sequencer's old slots, which are the slots of the closing
frame whose averages the report takes.

* die sum, the sum of the active phases' averages (12 bits);
* active count (3 bits), the number of active phases;
* die mean, ``die sum / active count`` from ``kvr_div`` with four fraction
  bits (the integer part is the floor), or 0 with no active phase.

All three change together, within 40 cycles of the frame start. Each
report keeps the mask of its own frame start, also when an align brings the
next frame start while the report is formed. A frame start less than 18
cycles after the last replaces the report of the last, which is not given.

The live count is the number of phases set in ``live_mask_i``, which marks
the local phases that own an entry in the charge-time table (live, and
present at charging). It does not change when phases are shed.

SHARE frame
-----------

While ``enum_run_i`` is high and ``share_interval_i`` is not 0, a timer
raises ``tx_req_o`` every ``share_interval_i`` x 256 cycles. The first
request comes 2,048 cycles after ``enum_run_i`` rises, or
``share_interval_i`` x 256 cycles after when ``share_interval_i`` is below
8, and the bus protocol specification gives the reason. The request and its
fields are held unchanged until ``tx_done_i``, and an interval that ends while a
request is still waiting is skipped. A request still waiting when
``enum_run_i`` falls is dropped, so a die that leaves RUN sends no SHARE
with its old index. ``share_heartbeat_o`` pulses in the
cycle after ``tx_done_i``.

A die with ``enum_leader_i`` high does not request at the end of its
interval but waits for its timed point (``lock_timed_i``, lock
specification, "Timed heartbeats"). If ``link_bus_clear_i`` is high there it
raises the request in the next cycle with payload bit 5 set. At each timed
point with the bus not clear it waits for the next one. When the next
interval ends during the wait, or in any cycle in which ``enum_leader_i`` is
low, it raises the request in the next cycle with bit 5 clear, so that
interval sends no frame of its own.

=========  ========================================
field      value
=========  ========================================
type       ``KVR_FT_SHARE``
id         ``{enum_index_i, enum_epoch_i}`` at the request
payload    [23:12] die sum, [11:9] active count, [8:6] live count,
           [5] timed start, [4:0] zero
=========  ========================================

The live count is taken from ``live_mask_i`` two cycles before the request
rises.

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
0.

The share difference d is the stack average less the die mean of the
latest frame, both with four fraction bits, limited to just under 256 codes
either way. The stack average is ``(total sum << 4) / total count`` from
``kvr_div``, formed when the total count is not 0. Every error sample takes two terms from d, in integrator units
(2^-12 count), where KI is the voltage loop's integral gain (``ki_i``, the KI
register):

* an integral term of ``GAIN x KI / 32`` per code, that is
  ``floor((d x GAIN x KI + dither) / 512)`` with d in 2^-4 code, where the
  dither is a 9-bit free-running count that steps once every 16 cycles, bit
  reversed, so that the mean over 512 samples is exact;
* a proportional step of ``GAIN x 128`` per code of change in d. Because the
  voltage loop integrates the share error, the proportional term is sent as
  the change of d since the last step, held for 16 cycles so that exactly
  one error sample takes it. A change that arrives while a step is held
  waits for the next window.

``share_err_o = sat16(integral + step)``. The error is 0 unless all of
these hold:

* ``enum_run_i`` is high, a local phase is active and ``vloop_all_on_i`` is
  low;
* the die's latest report has an active phase;
* the stack average exists, and the table holds active phases of another die
  (total count above the own count).

While the error is 0 the applied difference returns to 0, except when all-on
is the only condition that fails. The voltage loop's integrator holds
through all-on and still carries the steps sent before it, so after all-on
only the change of d since the last step is sent.

The own count is the active count of the entry at ``enum_index_i``. It
changes in the cycle in which a write of that entry reaches the totals, so
the total count less the own count is the other dies' count in every cycle.
It is set to 0 when ``enum_index_i`` changes, which in the die happens only
outside RUN.

The error does not wait for the die's own frame. Until that frame is in the
table the stack average covers the other dies only, which is enough to
start pulling the die toward them, and the die's own entry makes the
average exact one frame later. At start-up every die but the first sender
therefore starts its share error when the first SHARE frame arrives, about
3,300 cycles after RUN, and the first sender when the second arrives. The
voltage loop specification gives the highest KI that this start allows in
a stack ("Integral gain in a stack").

A die alone on the stack always has a share error of 0. The error
lags a change of its inputs, GAIN and KI included, by 6 cycles, and the stack average settles
within 32 cycles of a table write.

The die's own mean is fresh every frame, while the stack average is as old
as the SHARE frames (up to one interval). When the dies differ and the load
does not change, the stack average does not move, so its age does not enter
the loop. Its age matters only after a load change (below).

Share loop gain
~~~~~~~~~~~~~~~

The plant of the share loop is the current difference between dies for a
difference in on-time. One count of on-time difference shifts the phase's
average switch voltage by Vin / T, and only the stage resistance R limits
the current it drives, through the inductor's time constant ``tau = L / R``:

``K / (1 + s x tau)`` with ``K = Vin / (T x R x A)``

codes per count, where T is the period in counts and A the current code
scale. With the figures of the stack testbench (Vin 12 V, T 531.25 counts,
R 0.5 mOhm of inductor DCR, L 150 nH, A 0.1 A per code) K is 452 codes per
count and tau is 300 us.

With error samples Ts = 16 cycles (37.6 ns) apart, the two terms form a PI
controller of the die's on-time, with a proportional gain of ``GAIN / 32``
counts per code and an integral gain of ``GAIN x KI / (32 x 4096 x Ts)``
counts per code and second. The closed loop of the difference between dies
then has

``tau x s^2 + (1 + 14.1 x GAIN) x s + 9.17e4 x GAIN x KI = 0``

At the reset values (GAIN 4, KI 64) the loop has omega_n 280,000 rad/s
(45 kHz) and zeta 0.34.

The integral gain follows KI because the share term must cancel the voltage
loop's own integral term ``KI x (e + o)`` at every die (see the accuracy
below). With an integral gain fixed in integrator units, the share figure
would grow in proportion to KI, and at KI's reset value the dies would sit
256 codes apart. Scaling the integral term by KI makes the figure depend on
GAIN alone, while the share loop's bandwidth now moves with KI. The
proportional step does not depend on KI, so a lower KI gives a
slower, more damped share loop.

The upper limit comes from the age of the die mean, which is formed over a
frame and published early in the next one. The proportional path crosses
over near ``14.1 x GAIN / tau`` (188,000 rad/s at GAIN 4), and the phase
lag of the frame delay grows with it. The share model
(``dv/model/share_loop.py``) finds GAIN 16 stable and GAIN 32 in a steady
oscillation at KI 64 on the stack testbench's plant, so the reset value
leaves a margin of 4 in gain. The limit is on ``GAIN x KI`` as well as on
GAIN, so a stack that raises KI well above its reset value must lower GAIN
with it, at the cost of a larger figure. The limit falls as K grows, with a
higher Vin or a lower R.

Each die's deviation from the stack average sees the same loop whatever the
number of dies, from 2 to 8, and the share differences of all dies, weighted
by their active counts, sum to zero. In steady state the share error
therefore adds nothing to the common on-time and does not move the output.

After a load change the die means move at once, while the stack average
follows one SHARE frame at a time, up to one interval later. Until then every
die sees the same difference, which acts like a droop of ``GAIN / 32``
error LSB per code of change a phase, plus the proportional step, and the
voltage loop takes it back out afterwards. In the share model with two dies
of four phases and SHARE_INTERVAL 128, the output stays within 15 mV of a
run without the share loop from 75 us after a step of 5 A a phase, at KI 2
and at KI 64. The share error is held at 0 during all-on, so the first
response to a step is not affected. All-on keeps the applied difference, so
the proportional step of the stale average is sent once, however many
all-ons follow the change.

Trims
-----

Every active phase has an on-time trim, signed with 1/256 count LSB, which a
proportional-integral law sets from the phase's difference from its die
mean. Each frame's report gives every phase a difference d, in 2^-4 code,

``d = die mean - average x 16``

using the die mean with its four fraction bits, and a step

``step = floor((TRIM_GAIN x (d + 64 x (d - d_last)) + 128) / 256)``

where TRIM_GAIN is ``trim_gain_i`` and d_last is the phase's difference in
the previous report. A phase that was not active in the frame of a report
has d of 0. When the active phases of a report differ from those of the
previous report, as after reset, a shed or an add, the
term ``64 x (d - d_last)`` is 0 for every phase of that report, because the
die mean moved with the set and not with the currents. A phase that returns
from being shed therefore starts from a trim of 0 with the integral term
alone. At the next frame start every active phase takes

``trim = clamp(trim + step, -limit, +limit)``

where the limit is ``trim_limit_i``, at most 2047. Inactive phases get 0.
The new trims appear on ``share_trim_o`` two cycles after the frame start.
While ``enum_run_i`` is low every trim is 0. A die with one active phase
has a step of 0, so a trim that starts at 0 stays there. A trim is clamped
again only at a frame start, so a smaller limit takes effect at the next
one. The step takes TRIM_GAIN within 48 cycles of the frame start of its
report, so a new gain applies from the step formed after it.

The integral term is TRIM_GAIN / 16 LSB per code and frame, and the
proportional term, carried as the change of d, is 4 x TRIM_GAIN LSB per
code. The step is rounded to nearest. The former law used the floor of the
die mean and a floored shift, and both lean the same way, so every phase of
a die just above the mean stepped down while none below it stepped up. In
the share model that walked every trim to its lower limit within about
1,100 frames, after which the trims no longer spread the current.

Trim loop gain
~~~~~~~~~~~~~~

A phase's difference from its die mean sees the same plant as the
difference between dies (Share loop gain), ``K / (1 + s x tau)``. In trim
units K is 1.77 codes per LSB, and tau is 240 frames at 800 kHz. With the
step applied once a frame, the closed loop in frames is

``240 x s^2 + (1 + 7.06 x TRIM_GAIN) x s + 0.110 x TRIM_GAIN = 0``

At the reset TRIM_GAIN of 4 the roots are -0.018 and -0.104 per frame
(zeta 1.4), so a disturbance settles with a time constant of about 56
frames. The integral term alone, as in the former law, gives zeta 0.05,
and a delay of two frames takes about 0.04 of it at the loop's natural
frequency. In the share model a kick of 300 LSB under the former law still
rings after 1,100 frames, with a period of 150 to 200 frames and the two
phases up to 8 A apart. This matches the trims that moved between
their limits in ``stack_share_reset_d8p4`` on the former law.

The share model (``dv/model/share_loop.py``) settles a trim kick of 300
LSB at every TRIM_GAIN from 1 to 24 on the stack testbench's plant. At 32
the trims had not settled after 480 frames, so the reset value leaves a
margin of about 6. As with the share loop, the limit falls as K grows.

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

=====  ===========================================  ===================
rule   condition                                    T
=====  ===========================================  ===================
1      a full switch has taken place since the      L (sent as 0)
       last request
2      ``C < L``, and an all-on has ended with      L (sent as 0)
       no full switch since and no frame start
       at the full count with no commit busy,
       while the lock cannot mark or the full
       set is not due, or shedding is disabled
3      ``C < M``                                    M
4      dwell passed, ``C < L`` and ``S > ADD x C``  C + 1
5      dwell passed, ``C > M`` and                  C - 1
       ``S < DROP x (C - 1)``
=====  ===========================================  ===================

A target equal to L is sent as 0. No rule applies unless every member has
sent a SHARE frame since it became a member, L is not 0, and at least one
frame start has passed since the last request and the end of the last busy
period. The dwell has passed when the frame starts counted since then
(saturating at 65,535) reach ``shed_dwell_i``. The counter restarts while
``enum_run_i`` is low, while ``enum_commit_busy_i`` is high, at every
request and at a full switch. Rules 3 to 5 apply only from the ninth frame
start after the end of the last all-on (see below).

``share_shed_req_o`` is a one-cycle pulse with ``share_shed_count_o``. It is
asserted only if ``enum_run_i`` and ``enum_leader_i`` are high and
``enum_commit_busy_i`` and ``vloop_all_on_i`` are low, in both cycle c + 2
and cycle c + 3, and a request of rules 3 to 5 only if no all-on has been
in progress since the frame start c. A request that is gated off is not
remembered, and the next frame decides again. A request that enumeration
ignores is asked again at a later frame, after the dwell for rules 4 and 5.
Enumeration must therefore raise ``enum_commit_busy_i`` before the second
frame start after a request it takes, or the unit can ask again.

All-on and load release
~~~~~~~~~~~~~~~~~~~~~~~

A load step changes no configuration by itself. While ``vloop_all_on_i`` is
high no request is made, and every live phase, shed or not, is forced on
without a slot. At the end of every all-on the die marks the full set as
due, whatever A is in force and whatever commit is pending. The mark stays
through a later all-on. It is cleared at the end of the lock unit's wait for
the mark (``lock_due_end_i``, lock specification, Wait for the mark) and
when the die stops. While it is set the die raises ``share_shed_full_o``.

The mark must be the same on every die, and every choice made from it must
come out the same, whatever the order at each die of its frame starts, the
F of a pending commit and the ends and starts of the all-on. The ALERT
release reaches two dies up to a line delay and a synchronizer cycle apart,
and their frame starts lie 3 counts apart, so any rule that reads A, F or a
delivered frame at the die's own end of the all-on, or at the die's own
D + k, has a boundary where two dies choose differently. The mark is
therefore taken from the end of the all-on alone, and what happens after it
depends only on facts that change at the same frame start on every die:

* A die *needs* the full switch while a full set is held and the set in
  force is not the full set (phases shed), or while it holds a pending shed
  commit of the members in force that no full switch has overridden (below).
  Need is read in the frame start cycle. A pending drop counts from its
  CONFIG, which every die holds long before F because the leader replaces a
  commit that still lacks an ACK 544 frames before F, and from F on the
  drop is in force, so need does not change at the drop's F.
* The leader marks its SYNC pulse only while the full set is due and the
  die needs the switch (lock specification, Marked pulse).
* Every due die, the leader included, counts the wait for the mark from D
  to D + 6 and ends it at D + 6 with a full switch if it needs the switch,
  holds its phases or has switched at a mark in the wait (lock
  specification, Wait for the mark).

A full switch overrides a pending shed commit of the members in force
instead of cancelling it (Full switch, below), so every die that makes one
takes the commit's epoch at its F with the full set. After every all-on
while phases are shed or a shed commit is pending, every die is therefore
in the full set by the end of its wait, in the same epoch, whether the
leader marks, cannot mark, is gone or has its exchange busy. With the full
set in force and nothing pending no die needs the switch, so nothing
happens.

A full switch makes the leader commit the full set once more (rule 1). The
commit changes nothing on a die that took the switch, and it brings a die
that missed the all-on to the full set one commit lead later. The dwell
restarts at a full switch and again when that commit ends, so later
commits shed phases again after the dwell. While the leader is due and
needs the switch, rule 2 waits for the mark, unless the lock unit cannot
mark (``lock_mark_ready_i`` low).

A load release while a commit is pending acts through pulse skipping only.
The unit makes no request while ``enum_commit_busy_i`` is high, so a drop
waits for the pending commit and then for the dwell. Rules 3 to 5 apply
only from the ninth frame start after the end of the last all-on, after
every die's wait has ended.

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
``lock_mark_ready_i``       1      the lock unit can send the mark
``lock_full_switch_i``      1      frame start of a full switch
``share_shed_req_o``        1      one-cycle commit request
``share_shed_count_o``      6      requested A, 0 for every live phase
``lock_due_end_i``          1      the wait for the mark has ended
``share_shed_full_o``       1      the full set is due (an all-on has
                                   ended)
==========================  =====  ========================================

P is ``PHASES_PER_DIE`` and D is ``MAX_DIES``.

Current-share accuracy
----------------------

Two loops set the currents. Per-phase trims spread the current evenly within
a die, so inductance spread and stage gain mismatch inside a die are taken
out until a trim reaches its limit. The share error equalizes the die means
through each die's own integrator.

In steady state each die's integrator must hold, so at every die the
integral term cancels the voltage loop's ``KI x (e + o(d))``, where e is the
common error and o(d) the die's own ADC offset. With the integral term of
``GAIN x KI / 32`` per code, KI drops out, and die d's share difference
settles at ``-32 x (e + o(d)) / GAIN`` codes. The count-weighted differences
of all dies sum to zero, so two dies' means differ by
``32 x |o(a) - o(b)| / GAIN``, whatever KI and the SHARE interval. The
table gives that term with the others that add to it for the current each
stage actually carries:

=========================================  ===================================
source                                     difference between two dies
=========================================  ===================================
error ADC offsets of +1 and -1 LSB         ``64 / GAIN`` codes
current ADC offsets of +1 and -1 LSB       2 codes
floors of the phase averages and the       below 2 codes
fraction of the means
stage gain mismatch of m                   ``2 x m x I`` (I per phase)
=========================================  ===================================

We state the accuracy as the largest difference between any two dies' mean
phase currents in steady state, in current codes, averaged over at least
eight SHARE intervals:

``64 / GAIN + 4 + 2 x m x I``

where I is the load current of one phase in codes, the stack's load divided
by its active phases, and m the largest stage gain error. I is set by the
load, never taken from the measured currents. At the register reset values
(GAIN 4) a stack with m of 0.05 therefore has a figure of 25 codes at 5 A a
phase and 40 codes at 20 A a phase, and 20 codes with no stage gain
mismatch. The difference limit of just
under 256 codes must stay above ``32 x |e + o| / GAIN``, which it does for
offsets below 8 LSB at every GAIN. The sum is saturated to 16 bits, so the
integral term can hold ``KI x |e + o|`` up to 32,767 integrator LSB.

Inductance spread adds no term while the trims are inside their limit,
because each phase average covers a whole period of the ripple. The figure
assumes every die has the same active count.

Results
~~~~~~~

The share model's cases run in ``make test`` (pytest of ``dv/model``). With
two dies of four phases, ADC offsets of +1 and -1 LSB and the reset GAIN,
the dies' mean currents settle within 2 codes of the figure of 16 codes at
KI 64 with SHARE_INTERVAL 32, 128 and 512, at SHARE_INTERVAL 64 with eight
dies of one phase, and at the stack testbench's KI of 2. The former law, an
integral term of ``GAIN / 8`` per code, leaves them more than 200 codes
apart at KI 64, and one error sample a sent frame more than 100 codes.
GAIN 16 is stable and GAIN 32 oscillates at KI 64. After a load step of 5 A
a phase the output stays within 15 mV of a run without the share loop from
75 us after the step on, at KI 2 and at KI 64.

The trim cases of the same tests settle a kick of 300 LSB on two phases
within 1 A by 180 frames under the present law and keep the trims of two
dies of four, with stage gain and inductance spread, within 64 LSB of 0.
Under the former law the kick still leaves the phases more than 4 A apart,
and the same stack walks every trim below -256.

We ran the share lines of the stack testbench at the reset GAIN of 4 on the
present trim law. They set KI to its reset value of 64 or keep every
register at its reset value (``+reset_values``, only CTRL.ENABLE written).
I is the load a phase carries, and the lines named ``sweep_`` run in
``make sweep``, the others in ``make test``. The former law's figures are
from the design before this trim law.

===================================  ==============================  ======  ======  =======  ==========
test                                 stack and settings              figure  former  event    Verilator
===================================  ==============================  ======  ======  =======  ==========
``stack_share_offsets_d2``           2 x 4, KI 64, interval 32       20      16.0    16.2     16.8
``stack_share_accuracy``             2 x 2, KI 64, m 0.05, I 5 A     25      14.0    14.0     not run
``stack_share_reset_d4p2``           4 x 2, reset values, m 0.05,    25      16.5    16.5     18.4 (1)
                                     I 5 A
``stack_share_reset_d8p4``           8 x 4, reset values, m 0.05,    25      27.0    17.1     not run
                                     I 5 A
``sweep_share_accuracy_d4p2``        4 x 2, KI 64, m 0.05, I 5 A     25      17.2    17.1     16.8
``sweep_share_offsets_d2_p4``        2 x 4, KI 64, interval 32       20      16.1    not run  not run
``sweep_share_offsets_gain1_d2_p4``  as above, GAIN 1                68      64.1    not run  not run
``sweep_share_offsets_d8_p1``        8 x 1, KI 64, interval 64       20      16.5    not run  not run
===================================  ==============================  ======  ======  =======  ==========

(1) ``stack_share_reset_d4p2`` runs in the event simulator only in
``make test``, and its Verilator figure comes from the same line run from a
list in the build folder.

The offset tests measure the dies' sent means over the second half of the
run, the accuracy tests the true mean phase currents, in codes. No phase
latched OC in any line that was run. With the present law
``stack_share_reset_d8p4`` measured 17.2 codes over 2,000 frames as well
(run from a list in the build folder), with the phases of one die at most
0.48 A apart against 2.5 A before, and the dies with equal ADC offsets
within 2.4 codes of each other against 16 before. The spread that remains
is the error ADC offsets' term of 16 codes. ``sweep_share_accuracy_d8p4``
was not run on either law.

On the former law, ``stack_load_step`` at KI 64 passed, and every line of
the stack, stack_shed and stack_fault lists passed in the event simulator
except the known failures. On the present law only the lines in the table
above and ``stack_reset_values_d8p4`` were run. The latter, a known failure
with two phases latched OC on the former law, passes in the event simulator
with no OC latch and 20.4 codes against its figure of 40 codes at I of
20 A.

Not covered
-----------

* The live count does not drop for a phase that is later latched faulted,
  because it follows the charge-time table.
* A SHARE frame whose live count is above ``PHASES_PER_DIE`` is taken as
  sent. Every die of a stack has the same phase count, so only a corrupted
  frame that passes the CRC can carry one.

Shedding rules of the stack
---------------------------

* A load step acts first through the force-on, which every live phase
  takes, shed or not, and which needs no slot. The force-on path is the
  same whether phases are shed or not.
* When the all-on ends with phases shed or a shed commit pending, the stack
  returns to the full set at a frame start, without a commit, by the full
  switch below, and the pending shed commit is overridden. The leader
  then commits the full set once more, and later commits shed phases again
  after the dwell.
* The integrator of a die with no active phase holds. ``integ_hold_i`` is
  high while ``enum_active_mask_o & seq_slot_valid_o`` is empty or the lock
  unit holds the phases off (``lock_hold_o``), because the live mask alone
  stays set while every phase of the die is shed.
* When the die's first phase is added, or the die joins, its voltage loop is
  preloaded with the leader's on-time from the ACTIVE frame, so the new phase
  starts near the stack's duty. The old active set is read from the same
  mask in the switch cycle, because the lock already enables the new slots
  in that cycle and the sequencer's slots move at its end.
* The leader's phases are shed first, and the active set spans at least two
  dies while two are live.

Full switch
~~~~~~~~~~~

Every die holds the full set of the membership in force: the slot of each
local phase in the permutation with no phase shed, and its N. The sequencer
keeps it from every configuration that sheds nothing, which is the first
configuration after start-up and every commit with A of 0 (or A at or
above L). Enumeration commits A of 0 at every change of the member map, so
the held set always belongs to the members in force. The lock unit keeps
the slot length and the offsets of that set, computed again whenever the
period in force or the held set changes, so no divide waits at the switch.

The leader marks its SYNC pulse at the first frame start at which the full
set is due, the die needs the switch and the lock unit can mark. Every die
that sends or takes the mark switches at the next frame start, and so does
a die at the end of its wait (lock specification, Wait for the mark):

* N, the slot length and the offsets of the full set take effect together
  in that frame start cycle, and the sequencer's slots at its end;
* enumeration's A becomes 0, so the count in force is L, and the epoch does
  not change;
* a phase whose last pulse or minimum off time runs into that frame is held
  low as at a commit switch;
* the leader drops a shed request it has latched but not yet committed, and
  the dwell restarts.

A shed commit that is pending at a full switch, one whose member map is the
one in force and whose A is not 0, is overridden there, also when its F is
the frame start of the full switch. The die drops the pending permutation
but keeps the held CONFIG and its GO, and the leader goes on with the
commit's exchange. At the commit's F a die that holds the GO takes the
commit's epoch with A of 0 and the full set, and moves no slot. A die that
holds no GO drops the commit there and does not tri-state. The full switches
of two dies can lie a frame apart, and the drop's F can fall between them,
so the drop may switch on one die before its full switch and be overridden
on another. Both then end in the drop's epoch with the full set, and the
die that switched the drop first makes its full switch at most a frame
later, with a held frame between (lock specification, Wait for the mark).

The leader's own commit is the exception. At each of its full switches the
leader keeps its own pending shed commit, overridden, if every ACK of it
was in at the leader's frame start before the switch. Otherwise it cancels
it as a commit that never started: it drops the CONFIG, the GO and
the commit. A die that takes a CONFIG after its own last full switch cannot
override it, and ACKs that were in a frame before the leader's switch show
that every die held the CONFIG before its own switch, because an ACK takes
longer than the frame skew of the switches. The GO waits for a frame start
with every ACK in, so it has not gone out when the leader cancels. A
follower that still holds the
cancelled commit drops it at F, and the leader's commit of the full set by
rule 1, whose epoch is newer, replaces it before then.

Every other pending commit (another member map, or A of 0 such as a table
entry commit) is kept and switches at its F. When that F is the frame start
of the full switch, the commit is applied there instead of the full switch.

The leader sends the mark only while no commit of its own waits for its GO
to be delivered, so every die that holds the commit at the switch holds the
same commit. While the GO is outstanding the mark waits, for a few frames.

From the end of the all-on the full set is in force at most two frame
starts later when the leader marks: the mark goes out at the first frame
start, and the switch is at the next. Where no mark comes or a die cannot
read it, the wait for the mark brings every due die that needs the switch
to the full set by the eighth frame start after the end of the all-on.

Dies that cannot see the switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No two phases may share a slot, so a die that cannot tell whether the
switch has taken place must not switch on either set. The rule is:

* Every die, not only the leader, marks the full set as due at the end of
  every all-on, which follows the ALERT line, so ``share_shed_full_o`` rises
  on every die within a line delay and a synchronizer cycle of the others.
* At each frame start of a frame flagged due (lock specification, Hold
  after an unseen switch), a follower reads the leader's pulse of the
  closing frame as marked, as plain, or as unknown. It is unknown when the
  die was in fallback or acquisition, when its capture window missed the
  pulse, when the low time it measured lies outside the plain and the
  marked band, or when a second fall lay in the window (lock specification,
  Marked pulse). A follower takes a mark only in a flagged frame, so a
  merged or stray wide pulse at any other time changes nothing.
* A follower that reads unknown in a flagged frame while it needs the
  switch takes that frame start as a full switch with all its phases held
  off (tri-stated). It repeats the full switch at every frame start while
  it holds, so a shed commit it holds with the members in force is
  overridden, as it is on the dies that took the mark. A die that does not
  need the switch switches the full set already and holds nothing.
* Every due die, the leader included, counts a wait from D, the first frame
  start that closes a flagged frame, to D + 6. A die that needs the switch
  at D + 5 holds its phases off there, and at D + 6 a die that needs the
  switch, holds, or has switched at a mark in the wait takes the full set
  with its phases enabled (lock specification, Wait for the mark). The
  hold ends there, at an earlier commit switch, or at a full switch from a
  mark it takes in a flagged frame.

The held phases keep their slots in the full set, and no other phase uses
them, so the hold costs the rail those phases for at most six frames (D to
D + 6) but never puts two phases in one slot. The reasoning for each case
is:

* If the leader did mark, the die switches with the others and only its
  pulses are missing until the mark it takes or D + 6.
* If the leader had not marked yet, the die has switched early with its
  phases off. The real switch, a mark or the end of the wait, overrides on
  the other dies the same commits that the die overrode, and the die holds
  until D + 6 or the mark.
* If the leader cannot mark or is gone, every due die that needs the switch
  counts the same wait and takes the full set at D + 6, after the held
  frame at D + 5 that covers dies whose D is one frame apart. Need is read
  at each frame start and changes at the same frame start on every die, so
  a drop whose F falls in the wait is held on one die and in force on the
  other, and both need the switch.
* Every commit that the die can switch to while it holds (a commit of A of
  0, or one with another member map) is kept by a real full switch too, so
  after that switch the die holds the configuration of every other die.

While a die holds its phases off its die report has no active phase, so
its share error is 0, its integrator holds and ``STATUS.ACTIVE`` reads 0
for the held phases. A running integrator would wind up, because the die's
phases do not move the output while the share error of the other dies
pulls theirs down (traced in ``stack_full_step_mark_lost_d8p4``, where it
reached four times the stack's on-time and the die's phases latched
overcurrent on their return). When the hold ends at a commit switch the
loop is preloaded with the leader's on-time, as for a die whose first phase
returns (below). When it ends at a mark or at the end of the wait the loop
resumes from the held integrator.

Limits:

* A marked pulse that a fault at one die cuts to the plain band (the plain
  width within one cycle) reads as plain at that die. The die then keeps
  its shed set until its own D + 5, and its active phases can meet phases
  of the full set in a slot until then. A cut to any other width is read as
  unknown and held.
* A die in fallback on a working line pulls its own pulse. A pulse that
  merges with the leader's, or a second fall in the window, makes every
  tracking follower read unknown in a flagged frame and hold. A merged
  plain pulse that lasts the marked band (its two falls 15 to 17 cycles
  apart) still reads as a mark. In a flagged frame in which the leader
  could not mark (its GO outstanding, or no offsets ready) while the dies
  need the switch, that follower switches the full set early, and the
  others switch at the mark or at their D + 6, so the two sets can meet in
  a slot for up to five frames. The follower's wait goes on, so a commit it
  takes after its early switch is overridden at its D + 6.
* A follower that misses one capture window in a flagged frame while it
  needs the switch holds its phases off until the mark or D + 6, also when
  the leader never marks.
* A die that misses the all-on (its ALERT input open) is never due. It
  keeps a pending drop that the others override, so from the drop's F it
  switches the drop while the others switch the full set in the same epoch,
  until the leader's commit of the full set by rule 1 switches a commit
  lead later. Its phases are not forced on during the all-on either.
* A die that misses the GO of an overridden commit drops the commit at F
  and stays in the older epoch, so it is off under the newer-epoch rule
  until the leader's recommit, as when it misses a GO without an all-on.
* A CONFIG that is still queued at the leader's cancel of its own commit
  can reach the followers after their switch. They hold it without a GO
  and drop it at its F, or take the leader's commit of the full set first.
* A die that has not held a full set since its last walk or join cannot
  switch. It holds its phases off in the same way, also past the end of the
  wait until a commit switch, and it cannot override a pending shed commit.
* When the lock unit cannot mark (no SYNC width for a mark, or no full set
  held on the leader), the full set comes at the end of the wait, and the
  leader's commit of rule 2 follows.
* A commit start that the sequencer defers behind a table transfer is not
  dropped by an override. It then computes a pending configuration that
  never switches, and until the next commit the lock unit starts no set from
  a period write. This needs a table transfer during a shed commit, and no
  test covers it.

Results of the full switch
~~~~~~~~~~~~~~~~~~~~~~~~~~

The stack tests check every leader frame from the switch on against the
full-set slots of the ordering model. Every live phase must turn on once a
frame, within 3 counts of its slot. A frame that overlaps an all-on is left
out, because force-on needs no slot. A turn-on may be missing only where a
rule of the specifications drops it: in the switch frame, a phase whose
last pulse or minimum off time runs into the frame and whose slot falls
inside that time, and in any frame, a slot that falls while the die skips
pulses on a load release (voltage loop specification). The testbench finds
both from the pins and from its own two-sample release detector on each
die's error samples. The switch must come one frame start after the first
frame start that follows the last all-on before the mark.

We ran these stack tests in the event simulator on this design. The step
figures are for all live phases of the stack, and every line had the
slot-sharing, bijection, shedding and re-slot monitors on.

=====================================  ================================  ===============================
test (make target)                     stimulus                          result
=====================================  ================================  ===============================
``stack_full_step_d8p4``               8 x 4, 30 of 32 active, 10 A a    pass: high sides in 9.1 cycles,
(``make test``)                        phase step                        switch one frame start after
                                                                         the mark, 2,048 turn-ons in 64
                                                                         frames in their full-set slots
                                                                         (worst 2.72 counts), worst
                                                                         error 59 LSB, shedding resumes
``stack_full_step_fallback_d8p4``      as above, SYNC pin of one die     pass: the die holds its phases
(``make test``)                        open before the step (the die     off from the switch to D + 6 of
                                       in fallback)                      its wait (6 frames, the eighth
                                                                         frame start after the all-on),
                                                                         then all 32 phases switch in
                                                                         their slots, shedding resumes
``sweep_full_step_mark_lost_d8p4``     as above, SYNC input of one die   not run on this design
(``make sweep``)                       cut in every leader pulse from
                                       the all-on to the marked one
``stack_full_step_mark_lost_d8p4``     as above, seed 40                 pass: the die holds from the
(``make test``)                                                          switch to D + 6 of its wait (6
                                                                         frames), then all 32 phases
                                                                         switch in their slots
``stack_full_step_leader_reset_d8p4``  as the first line, the leader     pass: the other dies hold until
(``make test``)                        held in reset from the middle     D + 6 of their wait and then
                                       of the all-on                     switch the full set (19 ALERT
                                                                         pulls, one full switch of the
                                                                         stack model, from the wait)
=====================================  ================================  ===============================

The stack model of these lines takes the wait for the mark after every
all-on and gives a pending shed commit the full set at a full switch.
``stack_shed_mark_sweep_d2p2`` passes with it (16 marks, 16 drops
overridden, 0 of 21,864 frames off the model), as do the all-on lines
``stack_allon_*`` of ``stack_shed.list``, which check the override of a
drop pending at the end of an all-on on every die (see the verification
plan). Every line of ``stack_shed.list`` passed in the event simulator on
this design. Five all-on lines were run again after their last testbench
change and passed then, while the others come from the run before it.

An earlier design ran repeated all-ons at seed 40 with the die cut (the
output at the frame starts swung between 0.53 and 0.96 V for about 65
frames while the other dies' integrators fell from 32 to about 10 counts).
On this design the line passes, and it passes in the same way with the
lock unit's mark rules of the earlier design in place, so what removed
the oscillation lies outside the lock unit. The later share unit work (the
early first SHARE and the share error from the other dies' frames) is the
likely change, but no run isolated it and the mechanism was not traced. A
held die does not enter the stack average as
a low share, because its report counts no held phase as active, so its
entry adds no current and no phase to the totals. What remains after a
load step is the stale stack average of the last SHARE frames, which every
die sees alike (Share loop gain). An earlier version of the hold let the
held die's integrator run, and that die then reached four times the
stack's on-time and latched overcurrent on all four phases after its
return, which is why the integrator now holds.

``sweep_reslot_full_step_d8p4`` (8 x 4, 2 of 32 active, ``make sweep``)
passes: high sides in 9.2 cycles, 2,042 turn-ons in 64 frames from the
switch in their full-set slots (worst 2.52 counts), worst error 76 LSB, and
shedding resumes. With 2 phases active the all-on came back 12 times, about
every half frame, so the mark went out 5 frames after the first all-on
ended and the switch followed at the next frame start. The six turn-ons
missing in the switch frame (slots 0 to 5, on dies 0, 1, 2, 3 and 7) each
fell while its own die skipped pulses on a load release, which traces the
six turn-ons that an earlier version of this page left open. No turn-on was
held by the minimum off time at the switch in this run, so the three such
cases seen before were not traced again. The line needs the runner's
time-out raised (about 590 CPU seconds).

The ``sweep_reslot_step_*`` and ``sweep_shed_step_*`` lines (a 20 A step at
each frame from F - 4 to F + 4 around a 4 to 3 drop, ``make sweep``) passed
on the design before the hold and were not run again, and
``sweep_reslot_full_step_d8p4`` was not run again after the pulse bands,
the second-fall rule and the held shed commit input came in. The unit
tests ``tb_lock_mark``, ``tb_lock_mark_follow``,
``tb_lock_mark_follow_400ppm``, ``tb_lock_mark_narrow`` and
``tb_share_shed_*`` pass in both simulators on the design in which every
die is due after every all-on (``make test``). The stack tests above were not run in
Verilator.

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
  included, and the heartbeat. The first request of every run is checked at
  2,048 cycles with SHARE intervals of 8 and 9, and at the interval with 4
  and 7 (``tb_share_first_interval*``).
* A share error that starts from another die's frame before the die's own
  first frame. The test fails if no such error was seen.
* The share error after frames injected for random dies, other frame types
  ignored, KI from 1 to 4,096, the difference limit at gain 255 and trims at
  their clamp. Once the inputs have been quiet for 96 cycles, the share
  error must lie between the integral term's floor with dither 0 and with
  dither 511 (0 when the error is off). Before that, a larger error is counted as a
  proportional step. The test fails if no non-zero integral term was
  checked or no step was seen. The exact step size and the dither sequence
  are not checked there; the stack tests and the share model cover the
  loop they form.
* Random active masks, where the die report counts only the active phases
  and a phase outside the report's mask takes no trim step.
* With two or more phases, steady currents of 400 codes with one phase at
  401 and no noise, at
  TRIM_GAIN 4, where no trim may move over 40 frames, because the die
  mean's fraction keeps every step at 0. A step of 16 codes on that phase
  must then move its trim the other way by at least three quarters of the
  proportional term within two frames. A copy of the unit with the step
  floored instead of rounded fails the first check.
* Random member maps with random live masks, where frames of non-members
  are dropped and their entries leave the stack average.
* One active phase alone on the stack, with no trim and no share error.
* A share error of 0 in every cycle in which no other die's entry has held
  an active phase for 32 cycles, through a SHARE of a lone die with one
  active phase less than its last.
* Runs started by an align 1 to 40 cycles after a frame start, with one
  active phase or with equal currents on every phase, where every trim
  must stay 0.
* Stopping the run, and reset three times with a request pending.
* No shed request with the thresholds at 0.

The share model (``dv/model/share_loop.py``) runs each die's voltage loop in
the fixed-point arithmetic of the voltage loop, its own ADC offset, averaged
stages and inductors, the trims, the frame means and the SHARE frame timing,
at one step an error sample. It has no ripple.

``tb_share_shed`` checks the decision against a reference model of the
rules above, every cycle, under both simulators. Frames last 30 to 70
cycles, the testbench injects the SHARE frames of the member dies, and a
commit stand-in raises the busy flag after a request, delivers the CONFIG
up to 60 cycles later and switches the active count at a frame start one
to four frames after that. A second instance of the unit runs as a
follower on the same frames and table. It holds the stand-in's commit from
the cycle after the CONFIG, and its all-on can end a few cycles after the
leader's.

Each die has a lock stand-in that follows the lock specification: the
flag of each frame up to count 48 (a capture window of 8 and a line delay
of 24, because frames are short here), the wait from D to D + 6 with
``lock_due_end_i`` at D + 6, the hold at D + 5 and the switch at D + 6,
and the leader's mark while it is due, needs the switch, can mark and has
its CONFIG out. The follower reads every pulse, so it takes each mark in a
flagged frame. The need is the count in force below L, or the stand-in's
shed commit held after its CONFIG and not overridden. A full switch takes
A to 0. It overrides a held shed commit, whose F then leaves A at 0, and
the leader cancels its own instead when the CONFIG was not in at its last
frame start. Both dies share one A, which is the leader's. Scenarios,
selected by ``+scenario=NAME``:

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
mark       eight all-ons with the lock able to mark, at the minimum count,
           on odd rounds at the full count with a drop pending, in rounds
           2 and 6 with a drop pending while phases are shed, and round 4
           with the lock unable to mark
w4         two dies at the full count, the follower's all-on ending 0 to 5
           cycles after the leader's, sixteen rounds: a drop requested before
           the all-on whose CONFIG arrives after the first frame start that
           follows (F two to four frame starts after it), a drop asked for
           in the frame of the end, a drop delivered before the all-on
           followed by an all-on with the drop in force, and a drop after
           an all-on while the follower lacks the first SHARE of a third
           member
w5         two dies at the full count, a drop from the full set whose F is
           swept from 5 cycles before to 300 cycles after the leader's end
           of the all-on (one round a cycle, twice, seeds 19 and 23), the
           follower's end within 8 cycles of the leader's either way (24 on
           every third round), the CONFIG around the end, and rounds with a
           change of the leader input or a second all-on just after F
single     one die, down to one phase and back
random     600 random actions on a random stack, twice
=========  ==============================================================

The model checks ``share_shed_full_o`` of both instances in every cycle:
high from the end of every all-on, whatever A, through a later all-on, to
the die's own ``lock_due_end_i``, and low while stopped. It checks that
rule 2 makes no request while the leader is due and the lock can mark,
and the confirming commit after each full switch. The rounds check:

* mark: both dies due and one wait ended on each. With the lock able to
  mark, a mark, one or two full switches on each die (the mark and D + 6)
  and none held. In round 4, no mark, a commit by rule 2, and a held
  switch at D + 5 with the full set at D + 6 only if phases were still
  shed there. Every pending drop is overridden and never switches, and
  the count is the full set after each all-on. The scenario fails unless
  it saw at least three confirming commits and four overridden drops.
* w4: both dies due in every round. The two instances must agree on
  ``share_shed_full_o`` at every frame start from the later of the two
  ends of the all-on up to the first end of a wait, and every mark must
  find a flagged frame on the follower. With the drop pending at the end
  (the first and the third case) both dies switch at the mark with none
  held, the drop is overridden and the full set is confirmed by rule 1,
  and an all-on with the drop in force makes the mark and the D + 6
  switch and brings the full set. With nothing pending (the second and
  the fourth) no die switches and the drop comes after the ninth frame
  start.
* w5: F at its planned cycle, both dies due, one mark that both take at
  one frame start, and on each die one wait with one or two full switches
  and none held. The count at F is the full set when the first full switch
  came at or before F (the drop is overridden) and the drop otherwise,
  which the switch then undoes. At least one confirming commit by rule 1
  and none by rule 2 follow, with the full set at the end. The scenario
  fails unless both outcomes and both variants were seen.

CI runs every scenario at 4 phases and 8 dies. ``make sweep`` adds steps
and random at 2 phases with 4 dies, and gating and random at 1 phase.

The bound checker ``kvr_share_checker`` asserts that a request is held with
stable fields until done, that the heartbeat follows a done, that the share
error is 0 while stopped, after seven cycles of all-on and after seven
cycles with no active phase, that the die report's active count equals the
mask of its frame once that mask has been stable for 48 cycles, that trims stay
within a stable limit, that a shed request is a single cycle made only by a
running leader outside a commit and an all-on, that a request of a count
other than 0 comes no earlier than the ninth frame start after an all-on,
that its count is below L and
not 1 while two dies are live, and that the live totals stay within the
stack's size.
