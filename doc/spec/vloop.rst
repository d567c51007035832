Voltage loop
============

The voltage loop (``kvr_vloop``) turns each error sample into the die
on-time. Every die runs its own loop on its own sample of the shared output.
The arithmetic below is exact, because the transaction-level model must match
it bit for bit.

Pipeline
--------

We number the clock edges from the edge at which ``verr_valid_i`` is sampled
high (edge 0). A sample is taken only if ``enum_run_i`` is high at edge 0 as
well. The new on-time reaches the PWM pin register at edge 6.

========  ======================================  ========================
edge      register                                unit
========  ======================================  ========================
0         raw sample ``verr_s0``                  kvr_vloop
1         soft-start corrected error ``e_s1``     kvr_vloop
2         products ``p_s2``, ``i_s2``, ``d_s2``   kvr_vloop
3         sums ``sum_s3``, ``step_s3``            kvr_vloop
4         integrator and clamped on-time          kvr_vloop
5         per-phase trim add and clamp            kvr_dpwm
6         compare and pin register                kvr_dpwm_channel
========  ======================================  ========================

The pipeline takes a sample every cycle. ``vloop_ontime_s4_o`` changes only
at edge 4 of a taken sample, at an on-time preload, or when the die stops
running. Settings and side inputs are read in the cycle before the edge that
uses them:

======================================  =====================================
input                                   read at
======================================  =====================================
``softstart_step_i``, both windows      edge 1
``kp_i``, ``ki_i``, ``kd_i``            edge 2
``share_err_i``                         edge 2
``period_i``, ``integ_hold_i``          edge 4, and at the preload edge
``step_limit_i``                        the edge at which all-on starts
``step_bump_i``                         the edge at which all-on ends
``vloop_preload_i`` and its value       the preload edge
======================================  =====================================

Arithmetic
----------

All values are two's complement. ``sat9`` saturates to [-256, 255].

* Soft-start offset ``ss`` is a signed value in units of 2^-8 error LSB.
  ``enum_softstart_i`` sets a pending request, and the next taken sample
  loads ``ss = verr << 8`` and clears it. A request seen at the same edge as
  the load stays pending. Each later taken sample moves ``ss`` toward zero by
  ``softstart_step_i``, stopping at zero. ``vloop_regulating_o`` is high
  while ``enum_run_i`` is high, no request is pending and ``ss`` is zero.
* ``e = sat9(verr - (ss >>> 8))``, using the ``ss`` value before the sample
  updates it. The loading sample has ``e = 0``, so the ramp starts without a
  step.
* ``p = e * kp``, ``i = e * ki``, ``d = (e - e_prev) * kd``, where
  ``e_prev`` is ``e`` of the previous taken sample (zero after the loop
  starts). Gains are unsigned. Products are in units of 2^-12 count.
* ``step = i + share_err`` and ``sum = step + p + d``, with ``share_err_i``
  sign-extended.
* ``u = integ + sum``, where ``integ`` is the integrator in the cycle before
  edge 4. The on-time is ``clamp(u, 0, period << 4) >> 4`` in 10.8 counts.
* The integrator adds ``step`` unless it is frozen. It is frozen when
  ``integ_hold_i`` is high, while all-on is active, when ``u`` is above
  ``period << 4`` and ``step`` is positive, and when ``u`` is negative and
  ``step`` is negative.
* While ``enum_run_i`` is low, every edge clears the integrator, ``e_prev``,
  ``ss``, the on-time and the detectors, and samples in the pipeline are
  dropped. A pending soft-start request is kept.

Each clamp computes the sum and the sum minus the limit side by side and
selects by sign, so a stage holds one add and a multiplexer.

================  =====  ===========================================
value             bits   note
================  =====  ===========================================
``ss``            17
``e``             9
``e - e_prev``    10
``p``, ``i``      25
``d``             26
``step``          26
``sum``           28
``integ``         32     stays inside +/-2^26 from reset, never wraps
``u``             33
================  =====  ===========================================

Load step and load release
--------------------------

The detectors look at raw samples while ``vloop_regulating_o`` is high, so
the start-up error does not look like a load step. They are evaluated at
edge 1, and every output below is a register that changes at that edge.

* A load step is two consecutive taken samples with ``verr > step_window``.
  The die then pulls ALERT (``alert_pull_o``) and requests all-on
  (``vloop_force_on_o``) for every live phase, and ``vloop_step_event_o``
  pulses for one cycle. The local all-on ends at the first sample with
  ``verr <= step_window`` or when ``alert_pull_o`` has been high for
  ``step_limit`` cycles, whichever is first. A ``step_limit`` of 0 acts
  as 1.
* After an all-on that ended by the limit, the detector is re-armed only by
  a sample inside the window. A lasting error therefore leaves the PID in
  control instead of restarting all-on every two samples.
* A die that sees ALERT low (``alert_sync_i``) while it regulates requests
  all-on one cycle later, for as long as the line stays low. The die's own
  pull is seen on the line too, so its all-on lasts until the line is seen
  high again, a few cycles after it releases.
* At the edge where all-on (local or remote) ends while the die runs and
  ``integ_hold_i`` is low, the integrator is preloaded with
  ``min(integ + (step_bump << 4), period << 4)``, so the PID resumes near
  the new load. The upper clamp stops repeated steps from winding the
  integrator up.
* A load release is two consecutive taken samples with
  ``verr < -release_window``. The die skips pulses (``vloop_skip_o``, low
  side on for its switching phases) until a sample with
  ``verr >= -release_window``, and ``vloop_release_event_o`` pulses when
  skipping starts. A release needs no deadline, so it stays local to the
  die. ``vloop_skip_o`` is low while all-on is active, because the DPWM
  gives force low priority over force on.
* While ``vloop_regulating_o`` is low, the local and remote all-on, the
  skip and both detectors are cleared at every edge.
* ``alert_pull_o``, ``vloop_force_on_o`` and ``vloop_skip_o`` are low in
  every cycle in which ``enum_run_i`` is low.

On-time preload
---------------

The integrator of a die with no active phase is held, so its on-time falls
behind the stack while its phases are shed. When the die's first phase
becomes active again at a configuration switch, ``vloop_preload_i`` pulses
for one cycle with ``vloop_preload_value_i``, the leader's on-time in 10.8
counts.

At the edge that samples the pulse, while ``enum_run_i`` is high, the loop
takes ``v = min(value, period)`` and sets the on-time to ``v`` and the
integrator to ``v << 4``. The new on-time reaches the PWM at once, and the
next sample starts from the loaded integrator, so its on-time is ``v`` plus
its own P, D, I and share terms.

* The preload wins over ``integ_hold_i``, the preload at the end of all-on
  and edge 4 of a sample in the same cycle. That sample's on-time and
  integrator step are lost.
* A pulse while ``enum_run_i`` is low does nothing.

Integral gain in a stack
------------------------

Every die integrates its own error sample, and nothing in the voltage loop
ties the integrators of different dies together. The output holds the mean
on-time, but a difference between two dies' errors moves their integrators
apart by ``KI`` times that difference at every sample. An ADC offset gives
such a difference, and so does a soft-start offset loaded from a sample
taken while the output still moves after charging. The die with the longer
on-time then drives current into the others through the inductors, limited
only by their DCR, so the current difference grows with the square of the
time. The share loop is the only restoring force.

The share unit therefore starts that loop soon after RUN, whatever the SHARE
interval. A die requests its first SHARE 2,048 cycles after it enters RUN,
and its share error starts as soon as the table holds a frame of another
die, without waiting for its own frame (share specification). In the stack
model every die's share error is on within 5,000 cycles of RUN, at 2 to 8
dies.

In a stack of two or more dies, KI must not exceed 256 at any SHARE
interval. This keeps every phase within 255 codes (the range of the share
difference) of the mean phase current through the start, with error ADC
offsets of +1 and -1 LSB on alternate dies, 10 A a phase and the plant of
the stack testbench. We computed the start with ``python3
dv/model/stack_ki.py``, which runs the stack model in
``dv/model/share_loop.py`` from an empty table with the first frames queued
on the bus, for stacks of 2 x 4, 4 x 2, 8 x 1, 4 x 4 and 8 x 4 phases:

=====================================  ============  ==================
case                                   result        worst stack
=====================================  ============  ==================
highest KI within the share range      381           8 x 4, interval 32
highest KI within the OC limit         1,024         every stack
KI 64, testbench KP and KD             34 codes      8 x 1
KI 64, reset KP and KD                 37 codes      8 x 1
=====================================  ============  ==================

The search stops at KI 1,024, and the first two rows cover the intervals 32
and 128. The last two rows give the largest distance of a phase from the
mean at the reset interval, where the largest phase current was 129 codes
against the OC limit of 960. The rule stays below the highest KI found,
because the model's distance does not grow evenly with KI above about 128.
There the common output loop itself rings with the testbench's KP and KD
(19 to 29 mV peak to peak at KI 128 on 4 x 2 and 8 x 4, ``stack_ki.py --ki
128``), so it is that loop, not the start, that limits KI. Its own limit
was not computed.

The start no longer depends on the interval, because the first frame does
not wait for it. With the former start, the first SHARE one interval after
RUN and the share error waiting for the die's own frame, a phase reached
2,309 codes at KI 64 on 4 x 2 and the reset interval (``stack_ki.py
--former``), and KI had to stay near 140,000 / interval^2.

``make test`` checks the rule at 4 x 2, the reset values at 8 x 4 and the
former start at 4 x 2 (``dv/model/test_stack_ki.py``). The stack testbench
programs KI as 16 divided by the number of phases in the stack (at least 1)
unless a line sets it, and its share lines set the reset value of 64.

Reset
-----

``rst_n`` clears every register of the loop at once, so the on-time is zero
and ALERT is released while it is low. The stage registers that carry a
sample's values (``verr_s0`` to ``sum_s3``) are not reset, because their
valid bits are. A sample may be given in the first cycle after reset ends.
