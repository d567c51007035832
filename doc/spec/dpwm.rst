DPWM and timebase
=================

The DPWM (``kvr_dpwm``) owns the die timebase, the per-phase trim stage and
one ``kvr_dpwm_channel`` a phase. Periods, offsets and on-times are 10.8
counts of ``clk``. Every register is reset by ``rst_n``, and while it is low
every pin is tri-stated.

Timebase
--------

The frame counter runs from 0 to the frame's last count, and
``dpwm_frame_start_o`` is high in exactly the cycles in which the count is 0.

* At each frame start the timebase takes the period ``P`` from
  ``lock_period_i``. The frame is ``L`` counts long, where ``L`` is the
  integer part of ``P`` plus the carry of an 8-bit accumulator to which the
  fraction of ``P`` is added once a frame. A period of 531.25 gives three
  frames of 531 and one of 532. ``lock_period_i`` is read in frame start
  cycles only, so the lock unit can present the next period ahead of the
  frame start that is to use it, and a period written in the middle of a
  frame never changes that frame.
* ``lock_adjust_i`` with ``lock_adjust_valid_i`` adds a signed number of
  counts to the length of the frame in progress. A positive adjust ``a``
  holds the count for ``a`` cycles from the cycle of the adjust, so the
  count of that cycle lasts ``a + 1`` cycles and every later count of the
  frame, the last one included, comes ``a`` cycles later. A negative adjust
  moves the last count. An adjust in a frame start cycle, or in a cycle that
  closes the frame (its last cycle, or a cycle with ``enum_frame_align_i``),
  moves the last count of the new or the next frame instead. Holds add up,
  to at most 1023 cycles.
* The last count is held within 0 to 1023. When an adjust moves it below the
  count already reached, the frame ends in the cycle after the adjust. A
  frame is at least 2 counts long, except when an align cuts it. A held
  count makes a frame longer in cycles but not in counts, so a frame holds
  at most 1024 counts.
* ``enum_frame_align_i`` closes the frame, so the count is 0 and the frame
  start is high in the next cycle. It does not touch the fraction
  accumulator.
* ``lock_load_i`` sets the count of the next cycle to ``lock_load_count_i``,
  which is never 0, and keeps the last count, so the frame in progress ends
  as a frame that had reached the loaded count there would. A load in a
  cycle that closes the frame wins, so that close gives no frame start. A
  load ends a hold and touches neither the fraction accumulator nor a held
  adjust. The lock
  unit loads the count only while a joining die acquires the leader's
  frames.
* The first cycle after reset is a frame start.

Trim stage
----------

The trim stage is edge 5 of the voltage loop pipeline. For each channel it
registers ``dpwm_ontime_s5 = clamp(vloop_ontime_s4_i + trim, min_on << 8,
hi)``, where ``trim`` is the channel's field of ``share_trim_i`` sign-extended
in 1/256 count and ``hi`` is the current frame's period minus
``min_off << 8``. The current frame's period and ``hi`` are registered, so
they change in the cycle after a frame start, and a change of ``min_off_i``
reaches ``hi`` one cycle later. The upper limit is applied first, so a sum at
or above ``hi`` gives ``hi`` even when ``hi`` is below ``min_on << 8``. The
legal settings keep ``hi`` above ``min_on << 8``.

Channels
--------

A switching channel turns its high side on once a frame and turns it off when
the number of cycles the pin has been high reaches the on-time. Between
pulses the low side is on. The pin register changes at the clock edge that
ends the cycle in which the decision is made, so a pulse requested in the
cycle at count ``k`` is high from count ``k + 1``.

* In enable mode the turn-on request is made in the cycle in which the count
  equals the integer part of the channel's offset (``lock_offset_i``), the
  frame start cycle included. The on-time is the channel's
  ``dpwm_ontime_s5``. An offset or enable that changes in a frame start
  cycle is therefore in force for that frame, which is how the lock unit
  presents a new set.
* In charge mode the request is made in the frame start cycle (offset 0), and
  the on-time is ``charge_ontime_i``.
* The on-time compare reads the live on-time in every cycle, so a new
  on-time can end or extend the pulse in progress. A change of
  ``vloop_ontime_s4_i`` reaches the pin at most 2 cycles later (edge 6).
* At most one request is made in a frame. A request that falls inside the
  minimum off time waits until the minimum off time has passed. A request
  while the pin is already high is dropped, and so is a waiting request when
  the channel leaves switching.
* ``ch_cut_i`` in any cycle of a switching pulse ends that pulse, once the
  minimum on time has passed. Force on obeys it too (see below). A cut that
  is already high when the pin turns on acts from the first cycle, so that
  pulse lasts the minimum on time. The protection unit holds the cut of an
  off-time sample in this way.
* Every pulse is at least ``max(min_on, 1)`` cycles long, so an on-time of 0
  gives a pulse of ``min_on`` cycles.
* An offset whose integer part is not below the frame length gives no
  request in that frame.

Dither
------

With ``DITHER_BITS`` of dither, the top ``DITHER_BITS`` fractional bits of
the offset and of the on-time each feed an accumulator of that width. Lower
fractional bits are dropped. With ``DITHER_BITS`` of 0 there are no
accumulators and the fractions are ignored.

* The offset accumulator is stepped at every enable-mode request, and its
  carry delays the next request by one cycle.
* The on-time accumulator is stepped at every switching turn-on with the
  fraction of the on-time in use, and its carry lengthens that pulse by one
  cycle.

Over any ``2^DITHER_BITS`` consecutive steps with a constant fraction, the
average offset and on-time equal the 10.8 values to within the dropped bits.

Requests and overrides
----------------------

Each channel takes one request a cycle, in this priority:

=====  ==================  ===================================================
order  request             pin
=====  ==================  ===================================================
1      ``ch_force_tri_i``  tri-state (00)
2      ``ch_force_low_i``  low side on (01)
3      ``ch_force_on_i``   high side on (10), or low side on (01) while cut
4      ``ch_charge_i``     switching at the charge on-time, offset 0
5      ``ch_enable_i``     switching at the offset and the trimmed on-time
6      none                tri-state (00)
=====  ==================  ===================================================

Every request obeys the minimum on and off times, overrides included. A pin
that is high stays high until it has been high for ``min_on_i`` cycles. A
pin that is not high goes high only after it has been not high for
``min_off_i`` cycles, and keeps its value (low or tri-state) while it waits. The limits are read in the cycle of the
decision. After reset the pin counts as having just left high, so the first
pulse waits ``min_off_i`` cycles. The pins are driven from flops, and 11 is
never driven.

A high pin in a switching mode ends on the on-time compare, whichever mode
turned it on. The compare then uses the carry of the last switching turn-on.

Cut in force on
---------------

Force on is the all-on of a load step, when inductor current peaks, so the
overcurrent cut acts on it as it does on a switching pulse. A cut holds the
phase off until the next frame start, which gives a forced phase at most one
on-time a frame, as a switching phase has. We do not release the phase when
the OC condition clears, because the protection unit's cut falls one cycle
after the high side does, and the phase would then chop at the minimum on and
off times for the rest of the all-on.

* ``ch_cut_i`` in a cycle in which force on is the request in force and the
  pin is high starts the hold. The pin goes low (01) once the minimum on time
  has passed, so a cut seen in cycle ``t`` drives the pin low from cycle
  ``t + 1`` when the pin has then been high for ``min_on_i`` cycles.
* The hold ends at the first frame start that finds the pin not high. From
  that cycle the pin goes high again once it has been low for ``min_off_i``
  cycles. A frame start that comes while the pin is still high inside its
  minimum on time does not end the hold, so that pulse still ends at the
  minimum on time and the phase stays low until the following frame start.
* A cut in a cycle in which the pin is not high has no effect, as in
  switching.
* The hold is dropped as soon as force on is not the request in force
  (``ch_force_on_i`` low, or a force low or force tri-state).
* Only the cut channel is affected, and the other channels stay on.

Channel ports
-------------

=======================  ====  =====  =======================================
port                     dir   width  meaning
=======================  ====  =====  =======================================
``dpwm_frame_start_i``   in    1      frame start of the timebase
``dpwm_frame_count_i``   in    10     count in the frame
``lock_offset_i``        in    18     turn-on offset, 10.8
``dpwm_ontime_s5_i``     in    18     trimmed on-time, 10.8
``charge_ontime_i``      in    18     charge-mode on-time, 10.8
``min_on_i``             in    8      cycles
``min_off_i``            in    8      cycles
``ch_enable_i`` ...      in    1      requests as in the table above
``ch_cut_i``             in    1      end the on-time, switching or forced
``pwm_o``                out   2      pin register
``dpwm_high_o``          out   1      pin register is high side on
=======================  ====  =====  =======================================

Verification
------------

``tb_dpwm`` checks every output in every cycle against a behavioural model
written from this page, with directed and random stimulus on fixed seeds, at
``PHASES_PER_DIE`` of 1 and 4 and ``DITHER_BITS`` of 0 and 4. For force on it
cuts one phase at random points with every phase forced on, and checks that
the pin is low in the next cycle, stays low until the release, comes back on
no later than the release allows and that the other phases stay on. It also
covers a cut early in the pulse, a frame start inside the minimum on time, the
hold ending with force on, and a random run of forced phases with random cuts,
minimum times and frame lengths. Count loads are checked at counts 300 and
520 and in a closing cycle, and at random in the random run. A hold of 3
at count 100 must bring count 400 at cycle 403 of the frame. Offsets and
enables that change in a frame start cycle (offset 0 to 100 and back, enable
lost and gained at offset 0) must give the new turn-on in that frame. The bound checker ``kvr_dpwm_checker``
asserts legal pins, the minimum on and off times, the frame length in
counts, and that a
cut in force on takes the pin off in the next cycle once the pin has been high
for the minimum on time. Verilator starts the design from random register
values and the event simulator from unknown ones. A random start state in
the event simulator was run by hand and is not in the test list.
