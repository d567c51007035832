Lock
====

The lock unit (``kvr_lock``) keeps every die's frames on the leader's SYNC
pulse and turns the period and the die's slots into turn-on offsets. The
leader pulls SYNC at each of its frame starts. A follower measures where the
leader's SYNC fall lands against its own frame start, moves the end of the
frame in progress by that error and trims its period so that it runs at the
leader's frequency in its own clock. When the leader's SYNC is lost, every
die pulls SYNC itself and the dies align on the merged pulse. When the SYNC
line itself is dead, the followers take their timing from the leader's timed
heartbeats on DATA instead.

The unit is split into ``kvr_lock`` (modes, SYNC pull, offsets and the
period in force), ``kvr_lock_follow`` (edges, capture window and phase
error), ``kvr_lock_comp`` (frequency compensator), ``kvr_lock_fallback``
(interval counter) and ``kvr_lock_data`` (dead line and timed heartbeats).

Times are in cycles of the die's own clock. Periods, offsets and the trim
are 10.8 counts. Cycle ``Y`` of an event is the cycle in which the unit sees
it on its inputs.

Modes
-----

=================  =====================================================
mode               condition
=================  =====================================================
off                ``enum_sync_en_i`` low
leader             ``enum_sync_en_i`` and ``enum_leader_i`` high
follower           ``enum_leader_i`` low, ``enum_sync_en_i`` or
                   ``enum_acquire_i`` high, not lost
fallback           follower after SYNC loss, until it is left (below)
=================  =====================================================

=======================  ==========  ===========  ============  ==========
output                   off         leader       follower      fallback
=======================  ==========  ===========  ============  ==========
``sync_pull_o``          released    pulse        released      pulse
``lock_trim_o``          0           0            trim          held estimate
                                                                and heartbeat
                                                                trim
``lock_locked_o``        low         high         see below     low
``lock_fallback_o``      low         low          low           high
``lock_adjust_valid_o``  low         low          phase loop    interval
                                                                counter or
                                                                heartbeat
``lock_timed_o``         low         timed point  low           low
=======================  ==========  ===========  ============  ==========

A follower reports ``lock_locked_o`` high once a compensator window has
completed since it became a follower or since its acquisition (below), as
long as its last capture window held an accepted fall.

The die's top takes ``enum_sync_en_i`` low while enumeration reports a deaf
leader (``enum_sync_off_o``), so a deaf leader pulls no SYNC. Once back it
joins and acquires the SYNC on the line like every joiner (enumeration
specification, Heartbeats and silence, Back on the rail).

Fallback is left whenever the die leaves the follower mode (off or leader)
and at a frame start in two cases:

* with ``enum_cfg_switch_i`` high, which is the first frame of a new
  configuration from the leader;
* at the first frame start after ``enum_leader_index_i`` changed, when a new
  leader has been elected (see Fallback, New leader).

The die is then a follower again, with its loss count cleared and its trim
kept.

SYNC pulse
----------

In the leader and fallback modes every frame start pulls SYNC.
``sync_pull_o`` is a flop. It goes high in the cycle after the frame start
and stays high for ``sync_width_i`` cycles, the value taken at the frame
start, or twice that for a marked pulse (below). A width of 0 sends no
pulse. When the die leaves both modes the
pull is released in the next cycle. A die in fallback sends no pulse at the
frame start of a configuration switch, because it leaves fallback there.

A frame start in a cycle in which the die still pulls SYNC sends no pulse
and leaves the running one as it is, so every pulse lasts exactly its
width. This happens only when an align cuts a frame to fewer cycles than
the pulse. An align in the frame start cycle, for example, gives a second
frame start in the next cycle, and the pulse of the first frame start,
which starts in that cycle, serves the one-cycle frame and the frame that
the align begins.

Marked pulse
~~~~~~~~~~~~

The leader can mark a pulse by doubling its width, to ``2 x sync_width_i``
cycles. It marks the pulse of a frame start when all of these hold in that
cycle:

* the die is in the leader mode, ``share_full_i`` is high (the full set is
  due after an all-on, see the share specification, All-on and load
  release) and the die needs the switch (below);
* the full-set offsets below are ready;
* ``enum_exchange_i`` is low, so no commit of the leader waits for its GO
  to be delivered;
* ``sync_width_i`` is 4 to 127;
* the frame start is not itself a full switch.

``lock_mark_ready_o`` is high while the first, second and fourth conditions
would allow a mark apart from ``share_full_i`` and the need, that is, in the
leader mode with the full-set offsets ready and a width of 4 to 127.

The die *needs* the switch, read in the frame start cycle, while a full set
is held and N in force (``enum_phases_i``) differs from N of the full set
(``seq_full_phases_i``), or while ``enum_shed_held_i`` is high (a pending
shed commit of the members in force that no full switch has overridden).
Both change at the same frame start on every die.

A follower measures every pulse whose fall it accepted in a capture window.
The low time is the number of cycles from the accepted fall to the next rise
of ``sync_sync_i`` (``follow_rise_time_o``). The blackout (Edges and capture
window) holds back falls only, so a pulse narrower than ``blackout_i``
measures its own width. A plain pulse measures
``sync_width_i`` cycles and a marked one ``2 x sync_width_i``, each within
one cycle. The follower reads the pulse of a frame as:

* marked, when the low time is ``2 x sync_width_i - 1`` to
  ``2 x sync_width_i + 1`` cycles (31 to 33 at the reset width of 16);
* plain, when it is ``sync_width_i - 1`` to ``sync_width_i + 1`` cycles;
* unknown otherwise.

A reading is made only while the die tracks, that is, in the follower mode
outside fallback and acquisition. Any other outcome of a frame (no tracking,
no accepted fall, no rise before the next frame start, or a low time outside
both bands) leaves the pulse unknown. A low time between the bands is what a
plain pulse merged with the pulse of a die in fallback looks like, so it is
never read as a mark.

The pulse is also unknown when two counted falls lie in its window. The
window of a frame's pulse runs from count ``capture_window_i + 16`` of the
frame before to the same count of the frame itself, which covers the early
and the late part of its capture window. A second fall there is the pulse of
another die that did not merge with the leader's, and the follower cannot
tell which of the two it measured.

A follower takes a mark only in a frame whose due flag is set (Hold after
an unseen switch), because the leader marks only when its full set is due,
and only while ``sync_width_i`` is 4 to 127, because no mark can be sent at
another width. A marked reading in any other frame makes no full switch.

The rise of a marked pulse must come after the accept of an early-part
fall, which holds while ``capture_window_i - E`` is below
``2 x sync_width_i - 3`` (25 against 29 at the reset values).

Full switch
~~~~~~~~~~~

A leader that sent a mark, and a follower that took one, make the next frame
start a *full switch*, and so does the end of the wait for the mark (below). ``lock_full_switch_o`` is high in that frame start
cycle, and the die applies the full-set offsets there like a commit set:
``lock_offset_o`` shows them from that cycle on and ``lock_slot_valid_o``
carries their used bits. A die whose full-set offsets are not ready at the
switch enables no phase until the next set is applied. A die that has not
held a full set (``seq_full_held_i`` low) makes no full switch. When
``enum_cfg_switch_i`` is high in the same frame start, the commit set is
applied instead, and enumeration and the sequencer apply the commit too.
Enumeration holds ``enum_cfg_switch_i`` low at the F of a shed commit that
a full switch has overridden, also when that F is the frame start of the
full switch, so the full set wins there, and such an F ends no hold.
The marked pulse itself is seen at the leader's frame start, so on a locked
stack every die's full switch falls at the same frame start within the
3-count limit.

Hold after an unseen switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A follower that cannot read the pulse of a frame in which the leader may
have marked holds its phases off, as the share specification states for
the stack. The leader can mark only at a frame start at which its full set
is due. Every die marks the full set as due at the end of every all-on,
which follows the ALERT line, so every die's ``share_full_i`` rises within
a line delay and a synchronizer cycle of the leader's. The die therefore
keeps a due flag of each frame, set when ``share_full_i`` is high at its
frame start or at any count up to ``capture_window_i + line_delay_i + 16``
of the frame. The margin covers the skew of the ends of the all-on at any
line delay and frames up to ``W`` counts from the leader's, which fallback
keeps. ``share_full_i`` stays high through a later all-on and through the
die's held switches, and falls only at the end of its wait, so a frame in
which the leader marks is flagged on every due follower.

The flag is not set at the frame start that ends the wait (D + 6), nor
later in the frame that it begins, because ``share_full_i`` falls only in
the cycle after. Every other frame, one begun by a held or a marked full
switch included, follows ``share_full_i``.

* At a frame start of a follower at which that flag (of the closing frame)
  is set, the closing frame's pulse is unknown and the die needs the
  switch, the die starts to hold.
* While it holds, and in the frame start cycle in which it starts, every
  frame start with a full set held is a full switch
  (``lock_full_switch_o`` high), and ``lock_slot_valid_o`` is low for every
  phase.
* The hold ends at a commit switch (``enum_cfg_switch_i`` high at a frame
  start), at a frame start after a mark the die takes (in a flagged frame),
  at the end of the wait with a full set held, and when
  ``enum_sync_en_i`` falls. In the frame start cycle in which it ends the
  phases are enabled as that switch gives.
* ``lock_hold_o`` is high from the cycle after the hold starts up to the
  cycle in which it ends, so that in a commit switch cycle the die still
  counts its held phases as inactive.

The leader holds only in the wait. A full switch of the hold follows the
full-switch rules above, so a commit switch in the same frame start wins.

Wait for the mark
~~~~~~~~~~~~~~~~~

A hold that waits for a pulse it may never read would leave the die off for
a commit lead or longer, for example after a leader reset inside the
all-on, or on a die in fallback with a dead SYNC line. The mark can also
fail to come at all (a width below 4, no offsets ready, a GO outstanding or
the leader gone). We therefore bound the hold with a wait that every due
die counts in the same way, the leader included and whether it holds, takes
a mark or neither.

The wait starts at D, the first frame start that closes a flagged frame
while no wait is counted. The count is 1 at D and goes up at every frame
start. It ends at D + 6 and when ``enum_sync_en_i`` falls. Neither a mark,
a commit switch nor the fall of the due flag ends it.

* At D + 5 a die that needs the switch starts to hold, so that frame start
  is a full switch with every phase off.
* At D + 6 a die that needs the switch, holds, or has made a full switch
  from a mark (sent or taken) since D makes a full switch with the
  full-set offsets and the phases enabled, which ends the hold. A die that
  does none of these makes no switch. A mark taken at D + 5 or D + 6 gives
  the same switch with the phases enabled.
* ``lock_due_end_o`` pulses in the D + 6 frame start cycle, with or without
  a switch, and the share unit clears the due mark there.
* A die with no full set held makes no full switch. It holds from D + 5 on
  if it needs the switch, and only a commit switch ends that hold.

The ends of the all-on of two dies lie within the margin of the flag, so D
is the first frame start after the end of the all-on, or the second when
the all-on ends after count ``capture_window_i + line_delay_i + 16`` of the
die's frame, and the D of any two dies are the same frame start or
neighbouring ones. Every live phase of a die with a full set held that
needs the switch therefore switches in its full-set slot from the eighth
frame start after the end of the all-on at the latest. A die that reads no
pulse at D (its leader reset, the die in fallback, or SYNC dead at the die)
and needs the switch is off from D to D + 6, six frames. Where the
leader's mark is read, the full switch comes at the second frame start
after the end of the all-on.

The last full switch of every due die is its own D + 6 when it needs the
switch there or switched at a mark, so the last full switches of two dies
lie at most a frame apart. A shed commit whose CONFIG a die takes after a
mark is overridden there too (share specification, Full switch).

No two phases share a slot during the wait, for these reasons:

* Need changes at the same frame start on every die: A in force changes
  only at commit switches, a pending drop is held by every die long before
  its F and is in force from its F, and an override happens only at a full
  switch, which leaves the die in the full set.
* A die whose D is one frame early holds at its D + 5, the late die's
  D + 4, if it needs the switch, and switches the full set at its D + 6,
  where the late die holds if it needs the switch. Until then the late die
  switches the set it had. From the late die's D + 6 on both switch the
  full set, so at no frame start do phases of the old set and of the full
  set switch together. A die that does not need the switch switches the
  full set already.
* The leader sends its mark before its D + 5. Every die that takes it
  switches at the same frame start as the leader, and every other die that
  needs the switch has either held since its D or holds at its D + 5.
* A drop whose F falls in the wait is held, then in force, on every die, so
  every die needs the switch across its F. Where F lies between the full
  switches of two dies, one overrides the drop and takes its epoch at F
  with the full set, and the other switches the drop at F and holds or
  switches the full set by its own D + 6 (share specification, Full
  switch).

Cases that remain:

* A die that reads a cut mark as plain (share specification, Dies that
  cannot see the switch) switches its old set from the stack's full switch
  to its own D + 4, and its phases can meet phases of the full set there.
* A merged pulse of a die in fallback that reads in the marked band, in a
  flagged frame in which the leader could not mark while the dies need the
  switch, switches that follower early (share specification, Dies that
  cannot see the switch).
* A CONFIG that is still queued at the leader's cancel of its own commit
  can reach the followers after their switch, which then hold it without a
  GO and drop it at its F. No test covers this.
* A die with no full set held that takes a mark makes no switch, so it
  keeps switching its old set while the stack switches the full set.
  Enumeration commits A of 0 at every change of the member map, so a die
  in RUN always holds a full set, and no test drives this.
* A leader that holds at D + 5 and switches at D + 6 makes two full
  switches, and one after a mark makes two as well. The share unit
  confirms them with one commit of the full set (rule 1), asked again
  while enumeration is busy.

Edges and capture window
------------------------

``sync_sync_i`` is the SYNC line after the two-flop synchronizer. A *fall*
is a cycle ``Y`` in which ``sync_sync_i`` is low and was high in ``Y - 1``.
A fall counts only when more than ``blackout_i`` cycles have passed since
the previous fall that counted (the first fall after reset counts). Every
use of a fall below means a counted fall.

The leader's pull is a flop, so its SYNC fall is seen

.. math::

   E = 3 + \text{line\_delay\_i}

cycles after the leader's frame start (one cycle for the pull flop, two for
the synchronizer, and the line delay). An asynchronous fall is captured 1 to
2 cycles after it reaches the pin, 1.5 on average, so ``line_delay_i`` is
programmed as the line delay in cycles less half a cycle, rounded to the
nearest cycle. A 10 ns line at 425 MHz (4.25 cycles) takes 4, the reset
value. Programming the plain line delay rounded up would start every locked
follower's frames about one count early, which uses a third of the slot
budget. For the frame ``k`` that starts in
cycle ``S_k`` the expected fall is ``X_k = S_k + E``, and the window is
``W = capture_window_i`` cycles on either side of it:

* *late part*: a fall in frame ``k`` whose frame count ``a``
  (``dpwm_frame_count_i`` in cycle ``Y``) satisfies ``E - W <= a <= E + W``;
* *early part*: the last fall of frame ``k - 1`` whose count was above
  ``E + W``, when ``S_k - Y <= W - E``.

The fall of the early part is accepted if there is one. Otherwise the first
fall of the late part is accepted. At most one fall is accepted a window,
and its phase error is

.. math::

   e = Y - X_k

in counts, positive when the leader's edge comes later than expected. A
window with no accepted fall is *missed*, which is decided at the next frame
start. Only windows of frames that start in the follower or fallback mode
count. The settings must keep ``E + W + max(W - E, 0)`` below the shortest
frame, so windows never overlap.

Phase loop
----------

In the follower mode every accepted fall gives an adjustment of
``clamp(e, -max_slew_i, max_slew_i)`` counts on ``lock_adjust_o``, with
``lock_adjust_valid_o`` high for one cycle, also when the value is 0. The
adjustment is sent 3 cycles after the fall of the late part (``Y + 3``) or
after the frame start of the early part (``S_k + 3``), so the timebase adds
it to the frame in progress, which ends hundreds of counts later. The next
accepted fall therefore measures the corrected frame. An adjustment one frame
later would be measured twice and leave the loop undamped.

A positive adjustment holds the timebase count (DPWM specification,
Timebase), so the turn-ons still to come in the frame move with it. A
negative one moves the frame end only. The hold matters because a locked
follower's frame can start up to about two counts early. The fall is seen
to within a cycle, which leaves the frame start -0.75 to +0.25 counts from
the leader's for the reset line delay of 4 on a 10 ns line. On top of that
the follower's fraction accumulator runs at ``P + t`` and the leader's at
``P``, so they carry in different frames, and a leader's frame one count
longer than the follower's starts the next follower frame one count early,
plus the drift of up to 0.21 counts a frame at 400 ppm. If the adjustment
moved the frame end only, every turn-on of that frame would keep the whole
error, and with the offset dither (up to one count early and 15/16 count
late), the clock offset over the offset (up to 0.21 counts) and the
truncation of ``floor(T / N)`` (up to 0.12 counts early) it would pass 3
counts. With the hold, these sums bound the turn-on against ``s x T / N``
in the leader's clock:

=====================================  ===================
turn-on                                bound at 400 ppm
=====================================  ===================
after a positive adjustment (early)    -2.1 counts
frame that starts late                 +2.6 counts
before the adjustment (count 12 or     -2.8 counts
less, slot 1 of 32 at 283.33 counts)
=====================================  ===================

Acquisition
-----------

A die that joins a running stack starts with its frames at any phase
against the leader's, far outside the capture window. While
``enum_acquire_i`` is high the die is a follower, also with
``enum_sync_en_i`` low, and it aligns its frame timer on the first counted
fall with no capture window. For a fall in cycle ``Y``:

* ``lock_load_o`` is high in cycle ``Y + 2`` with ``lock_load_count_o =
  line_delay_i + 6``, so the timebase count is ``E + 3`` in cycle ``Y + 3``.
  That is the count a locked follower has there, because it sees the
  leader's fall at count ``E``.
* The timebase keeps the end of the frame in progress, which is therefore
  lengthened or shortened by less than a period, and the next frame start
  lies where the leader's next frame start is expected.
* From the rise of ``enum_acquire_i`` until the first frame start after
  the load the die counts no window, sends no adjustment, keeps the
  compensator cleared with a trim of 0 and reports ``lock_locked_o`` low.
  From that frame start the phase loop and the compensator run as for any
  follower.

Only the first fall after ``enum_acquire_i`` rises loads the count. Later
falls are left to the phase loop, and a second acquisition needs the input
to fall and rise again. The count jumps at the load, so the die's channels
must not switch while it acquires. ``enum_acquire_i`` must stay high until
``enum_sync_en_i`` is high, because a cycle with both low leaves the
follower mode and clears the trim and the lock.

With the leader's SYNC running, the load comes at most one period and
``E + 2`` cycles after ``enum_acquire_i`` rises. ``lock_locked_o`` rises at
most ``M + 3`` periods and ``E + 9`` cycles after it: one period to the
first fall, one to the accepted fall that opens no window after reset, one
to the fall that opens the first window, ``M`` periods of window and 9
cycles for the trim. With ``M = 16`` at 531.25 counts the bound is about
10,110 cycles for a line delay of 5, and the acquisition tests measured
18.1 to 19.0 periods (``make test``, ``tb_lock_acquire_*``).

Frequency compensator
---------------------

We follow the digital frequency compensator of *Plug-and-Play Digital
Controllers for Scalable Low-Power Switch-Mode Power Supplies* (section
3.3.4.2, Clock Generation Architecture): the compensator counts local clock
cycles over ``M`` reference periods and compares the count with ``n * M``.
Here the reference period is the spacing of accepted SYNC falls,
``M = 2^L`` with ``L = log2_m_i``, and ``n`` is the trimmed period. The
compensator runs in the follower mode only.

Window
~~~~~~

A window opens at an accepted fall ``Y0`` when no window is open, except
that the first accepted fall after reset and after a change of the period
in force opens none, because the leader may take a new period one frame
later than this die. The
``M``-th accepted fall after it, ``YM``, closes the window and opens the
next one, so windows of an unbroken run of accepted falls lie back to back.
The count is

.. math::

   C = YM - Y0

taken modulo ``2^26`` (a 26-bit cycle stamp, which holds ``M`` frames of
any legal length for every ``L`` up to 15). ``L`` is read at each accepted
fall. The window in progress is discarded, and the next accepted fall opens
a new one, when:

* a capture window is missed;
* the die enters fallback or leaves the follower mode;
* the period in force changes (see the last sections).

Trim update
~~~~~~~~~~~

Let ``P`` be the period in force and ``t`` the trim, a signed integer in
1/256 count with ``-2047 <= t <= 2047``. When a window closes:

.. math::

   n = P + t, \qquad D = 256 \cdot C - n \cdot 2^L

``D`` is exact (a 36-bit signed value), in 1/256 count over ``M`` periods.
Positive ``D`` means the leader's period is longer than ``n`` in the local
clock.

* In the *first window* the trim is set from the difference:
  ``t' = clamp(t + floor(D / 2^L), -2047, 2047)``. The floor is an
  arithmetic shift right by ``L``, so it rounds toward minus infinity.
* In every later window the trim moves one LSB toward the count, outside a
  zero-error bin ``z = zero_bin_i``: ``t' = min(t + 1, 2047)`` if
  ``D > z * 2^L``, ``t' = max(t - 1, -2047)`` if ``D < -z * 2^L``, and
  ``t' = t`` otherwise.

The next window is a first window after reset, whenever the die enters the
follower mode from off or leader, and after a change of the period in force.
A first window that is discarded leaves the next one a first window. The trim
is set to 0 in the off and leader modes. At SYNC loss it takes the held
estimate (below) and keeps it through fallback.

``lock_trim_o`` is ``t`` sign-extended to 18 bits. It changes in cycle
``Y + 8`` of the closing fall ``YM`` (``S_k + 8`` for a fall of the early
part), and ``lock_period_o = P + t`` (18 bits, which the legal periods
never overflow) follows one cycle later. A discard in the cycles between
the closing fall and the update cancels the update when its cause is
leaving the follower mode or a change of the period in force, but not when
it is fallback or a missed window. ``L`` and ``z`` must not change while a
follower is running. The clamp at 2047 (8 counts) lies far beyond
400 ppm of the longest period.

Held estimate
~~~~~~~~~~~~~

The one-LSB steps leave the trim anywhere in a band several LSB wide around
the clock rate, and the phase loop makes up the rest in every frame. With
SYNC dead only a timed heartbeat makes it up, once an interval, and a trim
10 LSB off moves the frames by 2.4 counts in the 62 periods between two of
them. The compensator therefore also measures the period over the longest
span of accepted falls it has, up to 256 periods, and the die holds that
estimate through fallback.

A *run* opens at an accepted fall that may open a compensator window, and
the causes that discard a compensator window end it. Let ``c`` be the
number of periods since the run opened and ``C`` the cycle count from the
opening fall, modulo ``2^19`` (which holds 256 periods of the longest legal
frame). An accepted fall at ``c = 2^j``, with ``j``
from 4 to 8, gives the estimate

.. math::

   h = \text{clamp}(C \cdot 2^{8-j} - P, -2047, 2047)

which is exactly ``256 C / 2^j - P``, so it needs neither a divide nor
rounding. At ``c = 256`` the run restarts from that fall, so from then on
every estimate spans 256 periods. An estimate replaces the held one when
none is held or when its span is at least as long, so a run broken by a
missed window keeps the longer estimate until the new run has caught up.
The held estimate is dropped after reset, in the off and leader modes,
during acquisition and at a change of the period in force.

The estimate is ready 3 cycles after its fall. When the die enters fallback
the trim takes the held estimate in the cycle in which ``lock_fallback_o``
rises, and ``lock_period_o`` follows one cycle later. With no estimate held
the trim is kept. The estimate never changes the trim while SYNC runs, so
the compensator follows the rules above exactly in the follower mode.

Each end of a span is captured to within a cycle, so an estimate over
``2^j`` periods lies within ``2^(8-j)`` LSB of the rate. Over 16 periods
that is 16 LSB, which moves the frames by 4 counts in the 62 periods of a
heartbeat interval, so the held estimate carries a die on a dead SYNC line
to the first timed heartbeat (below) even when SYNC dies soon after lock.

SYNC loss
---------

The die counts missed windows in the follower mode and clears the count at
every accepted fall. When the count reaches ``K = loss_count_i`` the die
enters fallback 2 cycles after that frame start, so its first fallback
pulse comes at the next frame start. The window of the frame that begins
there already belongs to fallback. ``K = 0`` turns loss detection off.

The loss has two causes that call for different references. Either the
leader is lost and the line works, or the line itself is dead (stuck low, or
open so that no pull reaches it) while the leader runs on. A die in fallback
pulls SYNC at every frame start, so on a working line it sees at least its
own fall in every frame. It tells the cases apart by that fall:

* At each frame start in fallback, a frame that held no counted fall (at
  any count, not only in the capture window) adds one to a count of quiet
  frames. A counted fall clears the count.
* The line is *dead* from the cycle after the frame start at which the
  count reaches ``K``. It is alive again 2 cycles after the next counted
  fall (``Y + 2``), and whenever the die leaves fallback.

On a live line the interval counter steers the die (Fallback, below). On a
dead line the counter is stopped and the leader's timed heartbeats steer it
(Timed heartbeats, below). The rule needs no input from enumeration, so it
holds through an election.

Fallback
--------

In fallback every die pulls SYNC at its own frame start, so the line shows
one pulse from the earliest fall to the latest release. Each die aligns on
it with the up/down interval counter of the paper on phase alignment and
frequency synchronization of parallel converters (section IV.C,
Implementation). The counter counts up from the merged fall to the die's own
pulse start and down from the end of its own pulse to the merged rise. A
die that is late in the group sees a positive count and shortens its frame,
and an early die lengthens its frame, so the group closes on its middle.

The unit measures both intervals through the same latency ``E`` as the
leader's pulse. For window ``k`` with accepted fall ``Yf`` and error ``e``:

* the merged rise ``Yr`` is the first cycle after ``Yf + blackout_i`` in
  which ``sync_sync_i`` is high, and ``q = Yr - Yf`` (saturating at 1023);
* the die's own pulse start is seen at ``X_k`` and its release at
  ``X_k + w``, where ``w`` is ``sync_width_i`` at ``S_k``;
* the counter value is

.. math::

   V = (X_k - Yf) - (Yr - X_k - w) = w - 2e - q

With ``f = fallback_bin_i``, the die sends an adjustment of -1 count when
``V > f`` and +1 count when ``V < -f``, in cycle ``Yr + 4`` or ``Y + 5``
(``S_k + 5`` for a fall of the early part), whichever is later. A rise that
has not come by the next frame start gives no adjustment. Like the phase
loop, the step goes to the frame in progress, which moves the die's next
frame start by one count. The paper's one LSB a cycle is one count here. The phase loop and the
compensator are idle in fallback.

Leaving fallback at a configuration switch keeps every die on the merged
pulse until the leader's first frame of a new configuration, at which all
dies start a frame together. With SYNC dead and the leader still in force,
this is the only way out.

New leader
~~~~~~~~~~

``enum_leader_index_i`` is the leader in force as enumeration knows it. On a
running die it changes when the die wins a re-election, follows a lower
LEADER_CLAIM or takes the first CONFIG of a new leader, so it moves with the
election and never waits for a commit. When the leader is reset, its
followers miss ``K`` windows and enter fallback some intervals before the
election, and they stay aligned on the merged pulse until it ends.

* The elected die enters the leader mode when ``enum_leader_i`` rises. It
  has pulled SYNC at every frame start in fallback and goes on doing so,
  now with a trim of 0 and no adjustment.
* A die in fallback whose ``enum_leader_index_i`` changes leaves fallback at
  its next frame start (at least one cycle after the change) and sends no
  pulse there. Once every follower has done so the line carries the
  leader's pulse alone.
* From that frame start the die is a follower whose windows count. The new
  leader's fall lies within a few counts of the merged pulse on which the
  die was aligned, so its first window accepts it and the phase loop takes
  up the error at up to ``max_slew_i`` counts a frame.
* The count is not loaded as a joiner's is. The die's channels are
  switching, and a jump of the count would repeat or skip turn-ons.
* The compensator's next window is a first window, taken from the trim held
  in fallback. The held estimate was measured against the old leader's
  clock and is dropped.
* ``lock_locked_o`` is low from that frame start until the first window has
  closed, which takes ``M`` periods and ``E + 9`` cycles when no window is
  missed (16.0 periods in ``tb_lock_relock_*``).
* A change of ``enum_leader_index_i`` while the die follows leaves it as
  it is. At a switch frame start the switch rule applies instead, and the
  compensator and the held estimate are kept.

The lock status of the dies through a leader reset, and the turn-on limit
that applies in each step, are:

==================================  ======  ========  ==========  =================
step                                LOCKED  FALLBACK  SYNC pull   turn-on limit
==================================  ======  ========  ==========  =================
following the old leader            1       0         released    3 counts
old leader lost (``K`` misses)      0       1         each frame  5% of the period
elected (``enum_leader_i`` high)    1       0         each frame  none (reference)
leader changed, first window open   0       0         released    5% of the period
first window closed                 1       0         released    3 counts
==================================  ======  ========  ==========  =================

The interval counter runs only while the line is alive. On a dead line no
fall is accepted, so it would make no step anyway.

Timed heartbeats
----------------

Every running die sends SHARE once a ``SHARE_INTERVAL``. The leader starts
its own SHARE at a fixed point of its frame whenever the bus lets it, and
marks it as timed, so its start bit carries the leader's frame timing to
every die. The leader side works as follows:

* ``lock_timed_o`` is high in leader mode in the cycle after the frame count
  was ``KVR_TIMED_COUNT`` (128), the *timed point*.
* Once its interval has ended, the leader's share unit holds the SHARE for
  the next timed point. If the DATA line has then been recessive for at
  least 7 bit times (``link_bus_clear_o``), it raises the request in the
  next cycle with payload bit 5 (timed) set. The link starts the frame in
  that cycle and its pull flop pulls DATA from the cycle after, 3 cycles
  after the cycle with count 128.
* At a timed point with a busy bus the leader waits for the next frame.
  When its next interval ends first, or when the die stops leading, the
  SHARE is requested at once with bit 5 clear.

Every die's share timer starts when the die enters RUN, and the dies enter
RUN together, so their heartbeats leave at about the same time in every
interval and follow one another on the bus. At 8 dies the other seven
frames hold the bus for about 8,600 cycles (16 frames of 531.25 counts),
and the leader's timed SHARE goes out at the first clear timed point after
them.

A frame with bit 5 set can still start late, because another die's frame
can take the bus in the cycles between the request and the start bit, the
leader's link can serve its protection or enumeration port first, or the
frame can lose arbitration or be flagged and sent again. Each of these puts the start bit
right after another frame, at most 4 bit times plus the line delay after
the previous error window began. The receiver therefore reports, with each
start bit it synchronizes on, whether the line had been recessive for at
least 6 bit times before the fall (link specification, "Start stamp"). A
SHARE is a *timed heartbeat* when it is delivered from another die with bit
5 set and its start fall had that quiet flag. Only a leader sets bit 5, and
the follower takes the timed heartbeat of any sender, because a second
leader exists only for the short time of an election.

A timed heartbeat can still start early. Another die whose start bit left
its pin less than the line delay before the leader's does not withdraw, and
when the leader wins the arbitration the receivers stamp the other die's
fall. Such a stamp is early by at most the line delay plus 2 cycles.

At every start stamp (``link_rx_sync_i``, one cycle after the receiver saw
the fall) the unit keeps the frame count ``a`` and the quiet flag. The
expected count of a timed start bit is

.. math::

   E_D = 128 + 6 + \text{line\_delay\_i}

(1 cycle for the timed point, 1 for the request, 1 for the pull flop, 2 for
the synchronizer, 1 for the stamp, and the line delay). This is the SYNC rule with the same latency
correction, so ``BUS.LINE_DELAY`` serves both lines, which are taken to have
the same delay. For a timed heartbeat delivered in cycle ``R`` on a dead
line in fallback, the phase error is

.. math::

   e = a - E_D

in counts, positive when the leader is late. It is taken with no wrap, so
it reads right from ``-E_D`` to the frame length less ``E_D`` (-138 to
+145 counts at the shortest frame and the reset line delay). The die then:

* sends ``clamp(e, -max_slew_i, max_slew_i)`` on ``lock_adjust_o`` in cycle
  ``R + 3``, to the frame in progress like the phase loop, and
* steps its heartbeat trim when the previous timed heartbeat of this dead
  spell was ``s`` frames earlier (16 <= ``s`` < 1023) and its step was not
  clamped. With ``2^j <= s < 2^(j+1)`` the heartbeat trim moves by
  ``e x 2^(6-j)`` LSB (an arithmetic shift right by ``j - 6`` for ``j`` above
  6), clamped to +-511 LSB. It changes in cycle ``R + 2``.

After a whole step, the next error is the drift over ``s`` frames, which
shows a rate error of ``256 e / s`` LSB. The trim step is a quarter to a
half of that, so the trim converges over a few heartbeats and the 1-count
error of each stamp moves it by at most 4 LSB. ``lock_trim_o`` is the held
trim plus the heartbeat trim. The heartbeat trim is kept while the line
comes back alive and is cleared in the cycle after the die leaves fallback.
The frame count ``s`` restarts at every step and is lost when the line comes
back alive, so the first heartbeat after that only steps the phase.

At the default ``SHARE_INTERVAL`` of 32,768 cycles a timed heartbeat comes
about every 62 periods of 531.25 counts, and a held trim 16 LSB off the
rate moves the frames by 4 counts between two of them. The leader does not
send more heartbeats while SYNC is dead.

Turn-ons in fallback
--------------------

In fallback every turn-on of a switching phase must lie within 5% of the
period of its own slot time, which is the leader's frame start plus ``slot x
floor(T / N)`` in the leader's clock, over any 2,000 periods. No phase turns
on twice in one of its own frames.

Where 5% of the period is more than half a slot (N of 10 or more), a turn-on
within that limit can lie nearer a neighbouring slot than its own. A monitor
that bins each turn-on to the nearest slot can then count two turn-ons in
one slot and none in the next with no fault. In fallback a turn-on must
therefore be binned to its own slot in the nearest leader frame. With that
binning every slot of every leader frame holds exactly one turn-on, that of
the phase that owns the slot, and a double or an empty slot is a fault.

Fallback results
----------------

The figures below were measured under the event simulator at the register
reset values (``M = 16``, ``z = 1``, ``SHARE_INTERVAL`` 128). The first two
rows compare the held estimate and the compensator's trim with the clock
rate at a SYNC loss that follows 2,000 periods of SYNC, at 50, -200, 314
and -400 ppm. The others give the worst turn-on against the leader's slot
time over 2,000 periods of a SYNC line stuck low or open, with the timed
heartbeats steering the followers. The unit lines lose SYNC 27 periods
after the follower starts. The stack lines run 2, 4 and 8 dies and lose SYNC
about 27, 115 or 300 periods after the followers began to follow it.

=================================  ===================  ===============================================
measurement                        result               test (make target)
=================================  ===================  ===============================================
held estimate                      -0.4 to -0.2 LSB     ``tb_lock_tlm_*`` (``make test``)
compensator trim                   -5.4 to +5.8 LSB     ``tb_lock_tlm_*`` (``make test``)
unit, 200 and 400 ppm              3.1 to 8.2 counts    ``tb_lock_heartbeat_*`` (``make test``)
stack, loss after about 27         3.3 to 4.3 counts    ``sweep_sync_stuck_low_d2_p4``, ``_d4_p4``,
periods                                                 ``sweep_sync_open_d2_p4``, ``_d8_p2``
                                                        (``make sweep``)
stack, loss after about 115        3.4 and 3.3 counts   ``sweep_sync_*_locked110_*`` (``make sweep``)
periods, 16 phases
stack, loss after about 300        3.1 to 10.2 counts   ``sweep_sync_*_locked_*`` (``make sweep``)
periods
stack, 300 periods                 4.3 and 4.4 counts   ``stack_sync_stuck_low``, ``stack_sync_open``
                                   (3.2 and 2.9 in      (``make test``)
                                   Verilator)
=================================  ===================  ===============================================

The two ``tb_lock_heartbeat_*`` lines that run in Verilator gave the same
figures there. A line that sticks low makes one last fall, which a follower
accepts like a SYNC fall when it lands in the capture window, and the phase
loop moves the frame by up to ``max_slew_i`` (8 counts). The worst turn-ons
of the stuck-low runs come from that step, before the first timed heartbeat
takes it back. In ``sweep_sync_stuck_low_locked_d4_p4`` (10.2 counts) all
three followers read the same +9-count error at the first heartbeat, about
10 frames after the fault, and 1 count or less at the ones after it
(traced in the event simulator). In every stack line above the one-turn-on and empty-slot monitors
passed with nearest-slot binning.

Slot offsets and the period in force
------------------------------------

The *period in force* ``P`` is the period that ``lock_period_o`` carries
(plus the trim) and from which the offsets in force were computed. A new
period and the offsets computed from it always take effect at the same frame
start. The timebase reads ``lock_period_o`` only in frame start cycles, so
the unit changes it ahead of the frame start at which the offsets change.

An offset set is computed in two steps:

* ``kvr_div`` divides the 10.8 period by N, which gives the slot length
  ``floor(period / N)`` in 10.8 counts (18 cycles).
* Each phase multiplies its slot by the slot length with one shift-add a
  cycle, most significant slot bit first (5 cycles). The offset is
  ``slot * slot_length``.

A phase whose slot is not valid, or whose slot is not below N, gets offset
0, and N = 0 gives 0 for every phase. Offsets are 0 from reset until the
first set is applied. Until the first set is armed, ``lock_period_o`` is
``period_i`` itself and ``P`` follows ``period_i`` one cycle late. Because
every offset is ``slot * floor(period / N)`` with slot below N, it is always
below the period it was computed from.

Period and slot changes
~~~~~~~~~~~~~~~~~~~~~~~

Every change of ``period_i``, ``enum_phases_i``, ``seq_slot_i`` or
``seq_slot_valid_i`` starts a new set from a snapshot of them. A set whose
snapshot still matches the inputs when it is ready is *armed*: ``P`` takes
its period in the next cycle and ``lock_period_o`` one cycle after that. The
armed set is applied at the first frame start at least 2 cycles after it was
armed. ``lock_offset_o`` shows the new set from that frame start cycle on,
because the channels compare the offset in the frame start cycle too. An
armed set is always applied, even if the inputs change again, and no new set
starts until it has been. A set whose snapshot no longer matches when it is
ready is dropped and a new one starts.

A set is armed at most 26 cycles after the last input change when the unit
is idle. While the unit waits on an armed set or a commit (below), a change
waits for the next frame start, so its set is in force at most two frame
starts after the change.

Commit
~~~~~~

While ``seq_next_ready_i`` is high, the unit computes the set of the pending
configuration from ``P``, ``seq_next_phases_i``, ``seq_next_slot_i`` and
``seq_next_slot_valid_i``, and holds it. It recomputes the set if these
inputs or ``P`` change. Sets from ``period_i`` and the current slots are
neither started nor armed while ``seq_next_ready_i`` is high.

The commit set is applied at the frame start at which the sequencer moves
its pending slots into force, which ``seq_move_i`` marks. That is the switch
itself (``enum_cfg_switch_i`` high) when ``seq_next_ready_i`` is high there.
At that frame start, with the commit set ready, ``lock_offset_o`` shows the
commit set from that frame start cycle on, one cycle before ``seq_slot_o``
and ``enum_phases_o`` take the new values. The commit set
becomes the snapshot of the current inputs, so no second set follows when
they match. A switch with no commit set ready leaves the offsets in place. A
commit set that is still being computed at the switch is armed when it is
ready, because it matches the current inputs by then, and otherwise the
next current set follows. Either way the new offsets are in force at most
two frame starts after the switch.

When the switch comes before ``seq_next_ready_i``, the sequencer clears its
valid bits there and moves the pending slots at the first frame start after
ready, without the switch (sequencer specification, Pending configuration).
No phase is enabled from the switch up to that frame start. The unit
computes the commit set once ready rises and applies it at that frame start
like a switch, so the new slots switch from there. Two cases take one frame
more, because the set is not ready at that frame start:

* Ready rose too late for the set. The set takes at most 26 cycles from
  the rise when the unit is idle, and up to 26 more when a set of the
  current inputs is still being computed at the rise, which is dropped.
* The set of the current inputs after the switch was armed when ready rose,
  so it is applied at that frame start first and the commit set follows.

The new offsets are then armed as a current set and applied at the next
frame start, and no phase is enabled in between. Either way the new slots
switch at most two frame starts after ready.

Full-set offsets
~~~~~~~~~~~~~~~~

A second set engine (``kvr_lock_mark``, its own ``kvr_div`` and shift-add
multipliers) computes the offsets of the full set held by the sequencer
from ``P``, ``seq_full_phases_i``, ``seq_full_slot_i`` and
``seq_full_slot_valid_i``. It starts whenever any of them differs from its
snapshot and it is idle, and the set is ready 25 cycles after the start
when the snapshot still matches. It never waits for a frame start, so the
set is ready long before any full switch, which comes at least a frame
after a period change has been taken into ``P``.

Phases with an offset
~~~~~~~~~~~~~~~~~~~~~

The die enables a phase's channel only while ``lock_slot_valid_o`` is high
for it, so no phase turns on at an offset that does not belong to its slot.
The output is built from the *used* bits of a set, a used phase being one
with a valid slot below N:

* At a switch frame start (``enum_cfg_switch_i`` high) and at a frame start
  with ``seq_move_i`` high it carries the used bits of the commit set when
  that set is applied, and is low for every phase otherwise.
* When such a frame start applied no commit set and ``seq_next_ready_i`` was
  high there, the sequencer's slots have moved while the offsets have not,
  so the output stays low until the next set is applied.
* Elsewhere it is the used bits of the set in force (of the set being
  applied in a frame start cycle) and ``seq_slot_valid_i``, so a phase
  whose slot is withdrawn stops at once, and a phase with a new slot waits
  for its offset.
* It is low for every phase while the die holds its phases off after an
  unseen full switch (Hold after an unseen switch).

In the first frame of a configuration every phase therefore turns on at its
new offset, and a phase with no slot in the new configuration does not turn
on. A phase whose offset is not ready at the switch skips that frame.

The top level adds two rules at a switch:

* A joiner reaches RUN two cycles after its switch frame start, so its
  phases are enabled from that frame start, and a new slot at offset 0
  turns on in the switch frame.
* A phase whose last pulse, or the minimum off time after it, runs into the
  switch frame is held low until the minimum off time has passed. A new
  slot that falls in that time skips the frame, where the DPWM would
  otherwise turn it on late by up to the minimum off time (7.17 counts in
  ``sweep_reslot_jump_d8p4``, a phase moving from slot 31 of 32 to slot 1
  of 31).

Ports
-----

=============================  ====  =====  ==========================================
port                           dir   width  meaning
=============================  ====  =====  ==========================================
``period_i``                   in    18     period setting, 10.8
``sync_width_i``               in    8      SYNC pulse width, cycles
``line_delay_i``               in    8      SYNC line delay, cycles
``capture_window_i``           in    8      half width ``W`` of the capture window
``max_slew_i``                 in    8      largest phase adjustment, counts
``log2_m_i``                   in    4      ``L``, ``M = 2^L`` periods a window
``loss_count_i``               in    4      ``K``, missed windows for loss
``zero_bin_i``                 in    8      compensator zero-error bin ``z``
``fallback_bin_i``             in    8      interval counter bin ``f``
``blackout_i``                 in    8      blackout after a fall, cycles
``enum_leader_i``              in    1      die is the leader
``enum_sync_en_i``             in    1      frames are running
``enum_phases_i``              in    6      N in force
``enum_cfg_switch_i``          in    1      frame start begins a new configuration
``enum_acquire_i``             in    1      align on the next SYNC fall (joiner)
``enum_leader_index_i``        in    3      index of the leader in force
``seq_slot_i``                 in    5/ph   slots in force
``seq_slot_valid_i``           in    1/ph   slot valid
``seq_next_phases_i``          in    6      pending N
``seq_next_slot_i``            in    5/ph   pending slots
``seq_next_slot_valid_i``      in    1/ph   pending slot valid
``seq_next_ready_i``           in    1      pending configuration is ready
``seq_move_i``                 in    1      pending slots move at this frame start
``dpwm_frame_start_i``         in    1      frame start of the timebase
``dpwm_frame_count_i``         in    10     count in the frame
``sync_sync_i``                in    1      synchronized SYNC line
``seq_full_phases_i``          in    6      N of the held full set
``seq_full_slot_i``            in    5/ph   full-set slots
``seq_full_slot_valid_i``      in    1/ph   full-set slot valid
``seq_full_held_i``            in    1      a full set is held
``share_full_i``               in    1      the full set is due
``enum_shed_held_i``           in    1      a pending shed commit of the members in
                                                force is held and not overridden
``enum_exchange_i``            in    1      a commit of the leader waits for its GO
``sync_pull_o``                out   1      pull SYNC low
``link_rx_sync_i``             in    1      start fall stamp of the receiver
``link_rx_quiet_i``            in    1      that fall followed 6 quiet bit times
``rx_valid_i``                 in    1      frame delivered
``rx_type_i``                  in    4      frame type
``rx_timed_i``                 in    1      payload bit 5 (timed SHARE)
``rx_own_i``                   in    1      the frame is the die's own
``lock_timed_o``               out   1      leader's timed point
``lock_period_o``              out   18     period for the next frame, ``P + t``
``lock_adjust_o``              out   10     signed counts for the frame in progress
``lock_adjust_valid_o``        out   1      adjustment strobe
``lock_load_o``                out   1      load the timebase count
``lock_load_count_o``          out   10     count of the cycle after the load
``lock_offset_o``              out   18/ph  turn-on offsets, 10.8
``lock_slot_valid_o``          out   1/ph   phase has an offset in force
``lock_locked_o``              out   1      lock holds
``lock_fallback_o``            out   1      die is in fallback
``lock_trim_o``                out   18     signed trim ``t``, 1/256 count
``lock_mark_ready_o``          out   1      the die can send a mark
``lock_full_switch_o``         out   1      frame start of a full switch
``lock_hold_o``                out   1      phases held off after an unseen switch
``lock_due_end_o``             out   1      frame start that ends the wait for the mark
=============================  ====  =====  ==========================================

Limits of this version
----------------------

* The one-LSB steps follow the median of ``256 C / M`` rather than its mean,
  and the two can lie up to ``256 / M`` LSB apart. With a short window the
  leader's fraction pattern (531, 531, 531 and 532 cycles at 531.25) decides
  the median. With ``M = 1`` the trim settled where the count is 531 cycles,
  at -63 LSB at 200 ppm against a rate of +27 LSB, although the phase loop
  still held every edge within 3 counts. After a 300 ppm move to a rate of
  -95 LSB the median rule headed for -64 LSB. The LOCK register therefore
  refuses ``M`` of 1 and 2 (interface, "Settings"), and the two lock sweep
  lines at ``M = 1`` now check that refusal. This unit still takes any
  ``L`` at its port. With the reset value ``M = 16`` the trim stayed within
  20 LSB of the rate in every test, and the held estimate spans 256 periods
  for every ``M``.
* A window is missed when the leader's frame is cut short by an align or an
  adjustment moves the frame start out of the window. Only a joiner acquires
  (``enum_acquire_i``), so any other follower more than ``W`` counts out of
  phase at the first frame of the follower mode ends in fallback.
* With SYNC dead the die is steered only once a ``SHARE_INTERVAL``, and
  only while the leader's heartbeats reach it. Between two timed heartbeats
  it runs on its trim, so the 5% limit needs the interval to stay short
  against the trim error. A held estimate over 16 periods (16 LSB) moves the
  frames by 20 counts in about 320 periods, so the limit is expected to hold
  for ``SHARE_INTERVAL`` up to about 512 (2^17 cycles). Only the reset value
  (128) was run. The BUS register refuses ``SHARE_INTERVAL`` 0, which would
  send no heartbeats.
* One ``BUS.LINE_DELAY`` corrects both lines, so a DATA line whose delay
  differs from the SYNC line's by ``d`` cycles offsets every die on a dead
  line by ``d`` counts.
* A timed heartbeat is early by up to the line delay plus 2 cycles when
  another die started its frame within that time of the leader and lost the
  arbitration. The die takes it as it comes, and the next heartbeat corrects
  it.
* The timed bit is taken from any sender. During an election two dies can
  lead for a short time, and a follower on a dead line then steers to
  whichever heartbeat it hears last.
* When SYNC and the leader are both lost, a die on a dead line has no
  reference at all until a new leader sends heartbeats, and its drift in
  that time is bounded only by its held trim.
* A die that leaves fallback for a new leader needs the leader's fall
  within ``W`` counts of where its own frames expect it. In fallback the
  dies close on the middle of the merged pulse, well inside ``W = 32``, but a
  die that misses ``K`` windows after leaving enters fallback again (counted
  in SYNC_LOSSES) and stays there until the next switch.
* The followers learn of the new leader at different times. A die that
  follows a lower LEADER_CLAIM leaves fallback while the elected die is
  still a candidate, and the others leave at its first CONFIG. Until the
  last one has left, the line carries the merged pulse of the dies still in
  fallback, and the followers that have left track its earliest fall.

Verification
------------

``tb_lock`` drives the unit with stand-in timebases and a stand-in leader and
checks it against a reference model written from this page. Each list line
runs one scenario under the event simulator and Verilator. The scenario is
named by ``+scenario=NAME``, and the leader clock offset, ``M`` and ``K`` are
set at run time by ``+ppm=``, ``+log2_m=`` and ``+loss_count=``. A missing or
unknown scenario name fails the test. The bound checker ``kvr_lock_checker`` asserts the pulse width,
that a pulse starts only at a frame start and only in the leader and
fallback modes, that every offset is below the period in force, that an
adjustment stays within ``max_slew_i``, that a fallback adjustment is one
count on a live line and within ``max_slew_i`` on a dead one, that the trim
changes after the first cycle of fallback only on a dead line and one cycle
ahead of an adjustment, that ``lock_timed_o`` follows count 128 of a leader,
that fallback ends only at a switch, after a change of the leader in force
or on leaving the follower mode, that the lock is reported low as fallback
is left for a new leader, that the count is loaded at most once for each rise of
``enum_acquire_i`` and only on a follower, and that outside the frame start
of a switch or a slot move no phase is enabled without its
``seq_slot_valid_i``. For the mark it
asserts that a marked pulse is twice a width of 4 to 127 and goes out only
on a leader with the full set due, held and no GO outstanding, that a full
switch falls on a frame start with a full set held, on the leader only
after its own mark or at D + 5 or D + 6 of the wait, that D + 6 with a full
set held is a full switch, and that the wait never counts past 6.

* Leader path and offsets: SYNC pulse timing and width every cycle,
  offsets for N of 1, 3, 4, 31 and 32 at periods of 531.25, 283.33 and
  708.33 counts, N changes of 16 to 32 and 32 to 16, 60 random settings and
  reset during a divide and during a pulse.
* Follower: a leader on a clock 50, 200, 314 and 400 ppm apart. The trims
  are checked against the compensator model, and every frame start and the
  last slot's turn-on must lie within 3 counts of the leader's over 2,000
  periods. The channels switch, and in every frame with a positive
  adjustment the last slot's pin turn-on, less its offset in the die's
  clock, must lie within 1.02 counts of the leader's frame start, which is
  the one count of the fall's sampling.
* Compensator: the first-window trim and the one-LSB steps, checked against
  the model from the accepted falls.
* SYNC loss after ``K`` missed windows 40 periods into the run. The trim in
  fallback must be the model's held estimate over 32 periods and lie within
  16 LSB of the rate.
* Timed heartbeats (``+scenario=heartbeat``): the SYNC line sticks low or
  high 27 periods after the follower starts, with a stand-in leader that
  sends a timed heartbeat on DATA once every 32,768 of its cycles, and a
  stand-in receiver that stamps it. Every fourth heartbeat starts right after
  another frame, so it lacks the quiet flag, and every fifth has bit 5
  clear. The line must be counted dead, the steps and the trim must follow
  the model every cycle, and every frame start and last-slot turn-on must lie
  within 5% of the period of the leader's over 2,000 periods. When the line
  works again it must be counted alive, with no further heartbeat step.
* Fallback with two and three dies whose pulses merge, converging within 5%
  of the period.
* Period writes 531.25, 283.33 and 708.33 at 4 phases, where every frame
  uses the offsets of its own period.
* Commit switches with N of 16 to 32 and 32 to 16, phases moving to and
  from offset 0, a phase losing its slot at offset 0 and gaining it again,
  and two switches whose pending configuration was ready only 6 cycles
  ahead, after which no phase may turn on in the switch frame. The offsets
  must change in the switch frame start cycle, and the timebase's channels,
  enabled from ``lock_slot_valid_o``, must turn on in the frames before, at
  and after each switch at the counts that the reference model
  (``kvr_lock_tlm_pkg``) gives, and at most once a frame.
* Acquisition at 50, -200 and 400 ppm, four rounds each from a random phase
  of the die's free-running frames. Each round must load the count exactly
  once, within a period of the rise of ``enum_acquire_i``, lock within
  ``M + 3`` periods without pulling SYNC or entering fallback, and keep
  every frame start and the last slot's turn-on within 3 counts of the
  leader's over the next 100 periods, counted from the first frame after
  the load.

* New leader at 200 and -400 ppm (``tb_lock_relock_*``). The stand-in
  leader stops, the die enters fallback, and the leader comes back 12
  counts later on a clock 300 ppm from the old one. Once the die has
  aligned on the merged pulse the leader index changes. The die must leave
  fallback within a frame with its lock low, pull SYNC no more, lock within
  ``M + 3`` periods with a first-window trim within ``256 / M + 4`` LSB of
  the new rate, and keep every frame start and the last slot's turn-on
  within 3 counts of the new leader's over the next 100 periods. A second
  change while it follows must leave it locked.
* Mark on the leader (``tb_lock_mark``): the pulse width every cycle
  against a model of the mark rule, the need and the wait, every frame
  start against the model's full switches and ends of the wait
  (``lock_due_end_o``), ``lock_hold_o`` every cycle, the full-set offsets
  and used bits at every full switch and the turn-ons of each switch frame
  (none in a held one). Each round raises ``share_full_i`` just after a
  frame start and runs to the end of the wait, and the stand-in share unit
  clears it there. The die needs the switch from N in force against the
  full set's N, or from ``enum_shed_held_i``, which the stand-in clears at
  a full switch.

  ==========================================  ==================================
  round                                       expected
  ==========================================  ==================================
  N 6 or 8 against 16, width 16, 4 or 127,    mark, full switch at the next frame
  a GO outstanding for three frames, a new    start and again at D + 6, no hold
  period, a short period
  widths 3 and 128, a GO outstanding          no mark, held switch at D + 5, full
  through the wait                            switch at D + 6
  full set in force, nothing held, width 16   no mark, no hold, no switch, the
  and 3                                       wait ends at D + 6
  full set in force, shed commit held         mark, full switch and again at D + 6
  as above, width 3                           held switch at D + 5, full switch
                                              at D + 6
  N 8, width 3, a commit of the full set at   no hold at D + 5, no switch at
  D + 2                                       D + 6
  commit switch at the frame start of a       commit set applied, then a second
  full switch (N 12 against 16)               mark, full switch at the next frame
                                              start and again at D + 6
  no full set held, shed commit held          no full switch, hold from D + 5
                                              until a commit switch
  ==========================================  ==================================

* Switch before the pending configuration is ready
  (``tb_lock_commit_late``): six commits whose switch comes with
  ``seq_next_ready_i`` low, with ready 10 to 520 cycles ahead of the first
  frame start after it, which moves the slots as the sequencer does. The
  commit set must be in force at that frame start, or at the next one in
  the two cases above, and no phase may turn on from the switch up to it.
* Pulses below the blackout (``tb_lock_mark_narrow``, 150 ppm): widths of
  4 to 7 with ``blackout_i`` 8, a capture window of ``2w + 3`` and N 4 in
  force against the full set's 16. The stand-in clears ``share_full_i`` at
  the end of the wait. A plain pulse in a flagged frame must start no
  hold, so the wait ends with one held full switch and one with phases
  enabled, and a marked one must make a full switch with phases enabled
  at the mark and another at D + 6, with none held. Each round must end
  one wait.
* Align next to a frame start (``tb_lock_align``): a leader's frame cut
  by an align 0, 1, 2, 7, 14, 15 and 16 cycles after its frame start. The
  pulse is checked every cycle against the rule of the SYNC pulse section.
* Mark on a follower (``tb_lock_mark_follow``, 200 ppm): stand-in leader
  pulses at the width of 16, in 18 rounds with a line delay of 5 cycles,
  so the flag is latched up to count 53 at the capture window of 32. Each
  round raises ``share_full_i`` just after a frame start R0 of the die, so
  D is R0 + 1, or at the count given, and the stand-in clears it at the end
  of the wait, as the share unit does. The stand-in enumeration takes the
  full N at every full switch, and the held shed commit input falls there.
  The testbench counts every full switch, whether it enables phases or
  holds them off, checks the frame start of the first enabled one and of
  the first end of the wait against D, and checks ``lock_hold_o`` at the
  end of each round. The need comes from N 4 against 16 unless the table
  says otherwise.

  =====  =================================  ====================================
  round  stand-in pulse and inputs          expected
  =====  =================================  ====================================
  0      32 cycles read at D, due           full switches at D and D + 6
  1      22 cycles read at D, due           unknown, held switches at D to
                                            D + 5, full switch at D + 6
  2      16 cycles, due                     plain, held switch at D + 5, full
                                            switch at D + 6
  3      32 cycles read at D + 3, due       full switches at D + 3 and D + 6
  4      32 cycles read at D + 5, due       full switches at D + 5 and D + 6,
                                            no hold
  5      27 cycles, not due                 no switch, no hold, no end of a wait
  6      32 cycles, not due                 no switch (no mark outside a
                                            flagged frame)
  7      32 cycles and a second plain       unknown, held switches at D to
         pulse 60 counts before the frame   D + 5, full switch at D + 6
         end, due
  8      16 cycles, due, N 16, nothing      no hold, no switch, the wait ends
         held                               at D + 6
  9      22 cycles read at D, due, N 16,    unknown without need, no hold, no
         nothing held                       switch, the wait ends at D + 6
  10     22 cycles read at D, due, N 16,    held switches at D to D + 5, full
         shed commit held                   switch at D + 6
  11     32 cycles read at D, due, N 16,    full switches at D and D + 6
         shed commit held
  12     32 cycles read at D, due from      flagged, full switches at D and
         count 50 of R0                     D + 6
  13     32 cycles read at D, due from      not flagged, mark not taken, the
         count 56 of R0                     wait runs from R0 + 2: held switch
                                            at D + 6, full switch at D + 7
  14     32 cycles read at D, due, N 16,    full switches at D and D + 6 (a
         nothing held                       follower takes a mark without need)
  15     22 cycles read at D, then 32       unknown, held switches at D and
         cycles read at D + 2, due          D + 1, full switches at D + 2 (the
                                            mark ends the hold) and D + 6
  16     none (stand-in leader stopped),    unknown, fallback, held switches
         due                                at D to D + 5, full switch at
                                            D + 6
  17     none, due, no full set held,       no switch, hold high after D + 6
         shed commit held
  =====  =================================  ====================================

  ``tb_lock_mark_follow_400ppm`` runs the same rounds at 400 ppm.

  A first full switch from a mark must lie within 4 counts of the leader's
  next frame start, and the first enabled full switch must carry the
  full-set offsets.

  The due input is still high in the frame start cycle of D + 6, because
  the share unit clears it there. The model does not flag that frame from
  it, so a D + 6 that makes no switch starts no second wait, as Hold after
  an unseen switch states.

The hold that ends at a commit switch on a follower, and the due flag in
the frame after a full switch, are not driven by ``tb_lock``. The stack
tests of the share specification (Results of the full switch) cover the
first.

``tb_lock_tlm`` runs the unit against the package model for 2,000 periods
at 50, -200, 314 and -400 ppm and compares the trim and ``lock_period_o``
every cycle. It then stops the leader's pulses and checks that the die
enters fallback with the model's estimate over 256 periods as its trim.

Further seeds, clock offsets, window lengths and loss counts are in
``dv/tests/sweep/lock_sweep.list``, which is run by hand.
