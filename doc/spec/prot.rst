Protection
==========

The protection unit (``kvr_prot``) watches the current and error samples and
holds the fault bits of the FAULT register. Every fault is latched and stays
until software clears its bit. A clear pulse (``fault_clear_i[n]``) clears
bit n in the next cycle, but a set in the same cycle wins, so a condition
that is still present is never lost. Outputs change one cycle after the
sample or frame start that causes them.

Overcurrent
-----------

The stage reports each phase's current every 32 cycles, and at 0.7 V from
12 V the on-time (about 31 counts) is shorter than that interval. An event
rule that needed the high side on at the sample would then miss a fault in
many frames at the rail's own duty, so every sample counts, and a sample in
the off-time acts on the next on-time.

* A phase sample is an OC event when it is valid, above ``oc_limit_i`` and
  not the absent code 1023, whether the high side (``dpwm_high_i``) is on or
  off.
* An event raises ``prot_cut_o`` for that phase in the next cycle. An event
  while the high side is on cuts that on-time. The cut stays high while the
  high side is on and falls one cycle after it turns off.
* An event while the high side is off cuts the next on-time. The cut is held
  until the high side turns on, stays high through that on-time and falls one
  cycle after it ends, as above. A valid sample that is not an event (at or
  below the limit, or absent) drops a cut that is still waiting for the high
  side, in the next cycle.
* The DPWM ends a cut on-time once the minimum on time has passed, in a
  switching pulse and in the all-on of a load step alike, and keeps a phase
  cut in all-on off until the next frame start. A cut that waits through the
  off-time therefore limits the next on-time to ``min_on_i`` cycles.
* A frame runs from one ``dpwm_frame_start_i`` cycle to the cycle before the
  next, so an event in the frame start cycle counts toward the new frame.
  At each frame start a phase whose closing frame had an event adds one to
  its count, and a phase without one resets its count to 0.
* When the count reaches ``oc_count_i`` (a count of 0 acts as 1), the phase
  fault is latched in the cycle after that frame start, on
  ``prot_phase_fault_o`` and in FAULT bit n, and the count restarts. The
  phase is tri-stated from that cycle. In RUN the enumeration unit then
  writes its table entry absent and the leader commits without it, and
  clearing the bit brings it back by a commit (see the enumeration
  specification, Faulted phases).
* ``prot_cut_start_o`` is high for one cycle with every rise of a cut, on
  any phase. Cuts that rise on several phases in one cycle give one pulse.
  The register file counts these pulses (STACK_EVENTS.OC_CUTS), so a cut
  that waits for the next on-time counts once, when it rises.
* Events in all-on count like any other. Every frame in which a phase
  has an event counts, so a phase over the limit in every frame of a long
  all-on latches its fault at the frame start that closes its
  ``oc_count_i``-th such frame.

A frame holds at least 8 samples of each phase, so a phase whose current
stays above the limit has an event in every frame whatever its duty, and
latches at the ``oc_count_i``-th frame start after the first event.

The OC path from a valid sample at the die's ``isense_i`` to the PWM pin takes
2 cycles when the sample is taken in an on-time. A sample above the limit in
cycle ``t`` raises the cut in cycle ``t + 1``, and the pin is low from cycle
``t + 2``, provided the pin has been high for ``min_on_i`` cycles by cycle
``t + 1``. Otherwise the pin goes low in the cycle after the minimum on time
has passed. The samples enter the unit with no register in front of it.

Overvoltage and the FAULT frame
-------------------------------

* A valid error sample below ``ov_limit_i`` (a negative number) latches OV
  (FAULT bit 4) and raises ``prot_force_low_o``, which turns on the low side
  of every live local phase.
* When OV goes from clear to set and no FAULT frame is pending, the unit
  requests one FAULT frame on link port 0. The frame has type FAULT, id
  ``{enum_index_i, enum_epoch_i}`` taken at the request, and payload code 1
  in bits [23:20]. ``tx_req_o`` and the frame are held unchanged until
  ``tx_done_i``. A new OV while a frame is pending sends no second frame.
* The die receives its own frame back, marked by ``rx_own_i`` (the link's
  ``rx_own_o``). A FAULT frame received with ``rx_own_i`` high is the die's
  own and changes nothing. Every other FAULT frame delivered, whatever its
  code or id, latches the remote fault (FAULT bit 6) and also raises
  ``prot_force_low_o``. Force low lasts until both bits 4 and 6 are clear.
  The probe of a die whose receiver is cut off (fault code 15) is never
  delivered (link specification, Own frames read back), so it latches
  nothing.

Undervoltage
------------

While ``vloop_regulating_i`` and ``enum_run_i`` are both high, each valid
sample above ``uv_limit_i`` adds one to a count, and a valid sample at or
below the limit resets it. The count is also reset while either input is
low. When it reaches ``uv_count_i`` (0 acts as 1), UV is latched in the next
cycle (FAULT bit 5) and the count restarts. While UV is latched,
``prot_uv_o`` tri-states every phase of the die.

Start-up, charging and re-slots
-------------------------------

The unit does not look at the die state, except that UV is armed only while
``enum_run_i`` and ``vloop_regulating_i`` are high. Every other rule acts
from the first cycle after reset.

* Start-up. The DPWM frame timer runs from reset, so frame starts come at
  the PERIOD setting before the die has an index, and the OC counts advance
  on them. A phase that does not switch carries no current, so its samples
  stay below the limit and its count stays at 0. OV is judged on every
  error sample. A FAULT frame sent before the die has an index carries
  ``{enum_index_i, enum_epoch_i}`` as they stand, which need not name the
  die. Every other die takes it as remote all the same.
* Charging. The charge pulses of the phase being measured are switching
  pulses, so the cut ends them and they count toward the OC latch. A phase
  that latches is tri-stated and never reaches the charge threshold, so its
  charge ends in the timeout and the phase is recorded with the absent code,
  which gives it no slot. The live mask was already sampled at the token and
  keeps the phase. A phase whose fault is latched before the token is not
  live at all. OV or a remote FAULT forces every
  live phase low, the one being charged included, and a charge that has not
  met its threshold then ends in the timeout. UV is not armed, because the
  loop does not regulate before RUN.
* Re-slots. The counts and latches belong to local phases, not slots, so a
  configuration switch changes none of them. A phase that is shed at the
  switch stops switching, and its count restarts from 0 at the first frame
  without an event. A phase whose fault latches in RUN stays in its slot,
  tri-stated, until the switch of the commit that the enumeration unit
  starts for it, and a latch during a pending commit is removed by the
  commit after it. A latched phase is tri-stated, so its current decays and
  its count returns to 0 at the first frame without an event. A stage that
  still reports a current above the limit keeps the count going, and the
  fault latches again after it is cleared. UV stays armed
  through a switch as long as the loop regulates.

Reset
-----

Reset clears every fault bit, count and cut and drops a pending frame
request. The first sample after reset is judged like any other.

Verification
------------

``tb_prot`` compares every output in every cycle with a reference model
written from the rules above, over directed cases (cut and latch after the
set count, count reset, absent code, off-time samples that count and cut the
next on-time, a waiting cut dropped by a sample below the limit, latch at the
rail's duty with every sample outside the 31-cycle on-times, cuts in an all-on held across frames up
to the latch, set beating clear for the OC, OV, UV and remote bits, OV and a
remote frame in one cycle, the FAULT frame with its own delivery, a remote
frame that carries the pending id, the UV count, reset with a pending frame)
and 60,000 random cycles for 1, 2 and 4 phases. The cut start pulse is
compared in every cycle too.
``kvr_prot_checker`` is bound to the unit and checks the frame handshake,
the sticky fault bits, the cut start pulse and the timing of cuts and
latches, including a cut in the cycle after every OC sample and a waiting
cut held until the high side turns on. ``kvr_pwm_checker`` checks the whole 2-cycle
path at the die's pins in ``tb_die``.
