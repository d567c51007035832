Formal proofs of enumeration
============================

We prove the start-up and the re-election of three ``kvr_enum`` instances
with SymbiYosys. The harness ``formal/kvr_enum_formal.sv`` connects the dies
through a frame-level bus, a ring and a SHARE stand-in per die, and scales
the unit's timers through its parameters, so every run starts from reset.
``formal/kvr_enum.sby`` holds the tasks. ``make formal`` runs the short
ones in CI and ``make formal-long`` the deep ones outside it, both in
``build/formal/``.

Harness
-------

Each die is built with ``PHASES_PER_DIE`` = 1 and ``MAX_DIES`` = 4 and runs
on one shared clock. Reset is held in the first step. The timers and the
backoff are parameters of ``kvr_enum``, and the harness keeps their order
(ring timeout, then listen window, then follow and charge timeouts) while
it shrinks them to a few frame times:

=======================  ============  =======
parameter                product       harness
=======================  ============  =======
``RING_QUIET_CYCLES``    16,384        6
``LISTEN_CYCLES``        36,864        8
``FOLLOW_QUIET_CYCLES``  65,536        10
``CHARGE_QUIET_CYCLES``  4,194,304     12
``BACKOFF_W``            8             1
``BACKOFF_SHIFT``        3             1
=======================  ============  =======

The backoff is therefore 0 or 2 cycles, where a frame takes 3. The models
around the dies are:

* The bus carries one frame at a time. Among the requests, the lowest type,
  id and payload wins. The frame reaches every die in the same cycle, two
  cycles after arbitration, with ``rx_own_i`` and ``tx_done_i`` at the
  sender, and one idle cycle follows. A frame whose sender was reset while
  it was on the bus reaches nobody, as a broken frame is discarded by all.
* ROUT of die k feeds RIN of die k+1, and die 2 feeds die 0. A token
  reaches the next die 1 to ``HOP_MAX`` cycles later, and a die in reset
  drops it.
* A running die requests SHARE at free times and at the latest 2 idle
  cycles after its last SHARE, so a listening die hears the stack before
  its window ends, as it does with the product's SHARE interval. The SHARE
  id carries the die's index and epoch, and the payload is 0.
* A sequencer stand-in raises ``seq_done_i`` 1 to ``SEQ_MAX`` cycles after
  each charge start. ``enable_i`` is high, the phase enables, absences and
  faults are free at reset and held, and ``dpwm_frame_start_i`` is free.
* The entropy pool is free in every cycle, so the backoff and the nonce are
  free on every draw. We assume that the tags of drawn nonces differ, as
  the protocol assumes distinct nonces, and that a drawn nonce is below 8.
  Only the order of nonces matters to the rules, and 8 values still give
  every order of three dies on every draw.
* ``share_interval_i`` is 128, and the proof script frees the run unit's
  interval counter and ties it to 0, so no tick falls in a start-up task.
  The re-election task ties the tick to a count of 4 cycles per die from a
  free phase, with ``share_interval_i`` at 1.

Each task adds one kind of disturbance. The table says what the harness
models and what it leaves out.

========  ===================================  =====================================
task      modelled                             not modelled
========  ===================================  =====================================
start     free backoffs and nonces, every die  clock rates, hops over 1 cycle
          released at a free cycle up to 6,
          so listen windows end up to 6
          cycles apart
ring      one die's RIN stuck from reset,      a RIN that sticks later, a token
          or none                              corrupted on the line
lose      one frame lost at one receiver       a frame lost at several receivers,
          other than its sender, at any time   a frame lost at its sender (which
                                               the link treats as deafness)
reset     one die reset once, up to cycle 12,  a second reset, a reset held beyond
          for a free time up to cycle 20       cycle 20
reelect   the leader reset once every die      lost frames (only in
          runs, and back at a free time, with  ``reelect_lose``), deafness, since
          the scaled interval tick             the deaf count is not scaled
========  ===================================  =====================================

Every task also keeps the assumptions above. Clock rates, delivery of one
frame to different dies in different cycles, ``enable_i`` low and live
phases that change after reset are modelled in no task.

Properties
----------

The properties are immediate assertions in the harness, checked in every
cycle after the first.

==================  ========================================================
property            statement
==================  ========================================================
a_index_unique      no two dies out of reset hold one index while
                    ``enum_index_valid_o`` is high (start, ring and
                    reelect), or in RUN (lose and reset)
a_one_leader        at most one die in RUN has ``enum_leader_o``
a_agree             dies in RUN agree on D and N
a_below_dies        a die in RUN has an index below its D
a_finished          every die is in RUN or JOIN ``FINISH_CYCLES`` after the
                    last reset release (set in ``start_long`` only)
a_stack_complete    with every die in RUN, D = 3 and N is the sum of the
                    sampled live phases (not in the re-election tasks)
a_elected           a die in RUN leads ``ELECT_CYCLES`` after the leader's
                    reset (re-election tasks only)
a_frames_distinct   no two requesters offer the same frame at once
==================  ========================================================

A die that missed the winning CLAIM, through a lost frame or a reset, can
still contend, see its own CLAIM delivered and stand as a second starter at
index 0 until the two starters hear each other's CLAIM. The protocol allows
this, and its model states uniqueness in RUN, so the lose and reset tasks
check uniqueness in RUN. ``enum_claim_missed`` runs this case in
simulation. ``a_frames_distinct`` checks an assumption of the bus model,
which hands a tie to the lower requester where the wired-AND line would let
both senders win.

Results
-------

A start-up of three dies released together took about 41 harness cycles
from reset to every die in RUN (a simulation of the harness with random
inputs reached it at cycle 41) before the void ENUM, the token hold, the
close wait and the charge guard were added. The harness shortens these to
a hold of up to two cycles, a close wait of up to one and a guard of two
(``CLOSE_W`` and ``GUARD_QUIET_CYCLES``), so a start-up now takes a few
cycles more. Every CI task stops short of RUN at its depth of 30 or 32,
so within the depth the tasks check index uniqueness, the frame
assumption and the early states, and the RUN properties (one leader,
agreement, the index below D and the complete stack) hold only
vacuously. The finish bound and re-election need the deep tasks.

We first ran ``ring``, ``lose`` and ``reset`` at depths 44, 40 and 40 on
the harness without the new start-up rules (232 s, 479 s and 314 s). On
the merged design under a load of about 40 the three reached steps 38, 33
and 33 in their 900 s limit, so the CI depths are now 32 with a limit of
1,500 s. ``make formal`` at these depths passed all four tasks on the
merged design under a light load (wall times 78 s, 50 s, 114 s and
150 s, with the four tasks run at once).

============  ====================  ======  =====  ========================================  ========
task          target                engine  depth  result                                    run time
============  ====================  ======  =====  ========================================  ========
start         ``make formal``       bmc3    30     pass                                      78 s    
ring          ``make formal``       bmc3    32     pass                                      50 s    
lose          ``make formal``       bmc3    32     pass                                      114 s   
reset         ``make formal``       bmc3    32     pass                                      150 s
start_long    ``make formal-long``  bmc3    52     not run
faults_long   ``make formal-long``  bmc3    44     not run
reelect       ``make formal-long``  bmc3    84     undecided, no failure before step 44 (1)
reelect_lose  ``make formal-long``  bmc3    84     not run
unique        ``make formal-long``  pdr     none   undecided (2)
============  ====================  ======  =====  ========================================  ========

The engines are ``abc bmc3`` and ``abc pdr``, and a pass means that no
property fails up to the depth. (1) The run was stopped by its 1,500 s
limit at step 44, before the first election could fall within the depth,
so ``a_elected`` was not checked and the task counts as failed. (2) We
stopped the unbounded attempt after 17 minutes, at frame 15 of the
engine, with no verdict. An undecided run is no proof, so index uniqueness
has no unbounded result.

``start_long`` sets the finish bound at 44 cycles after the last release
and ``reelect`` the election bound at 48 cycles after the leader's reset.
Both figures are estimates from the harness timing (a start-up of about 41
cycles, and 4 ticks of 4 cycles to the claim, a frame, and a window of up
to 2 ticks that can start again once), not results. ``make formal-long``
runs the five deep tasks. Its run time was not measured, and at the rate
seen here (about 90 s a step near step 40 under load) the 84-step tasks
would take hours.

We also ran ``start`` by hand with its depth raised to 46, outside any
make target. It passed in 1,310 s under a load of 5 to 10, so it covers the
whole start-up of dies that all leave reset by about cycle 4, with the RUN
properties checked for the last few cycles. An earlier run at depth 40,
under a heavier load, was stopped by a 1,500 s limit at step 38 with no
failure.

Earlier versions of the fault tasks, which checked uniqueness over every
die holding an index, failed at step 23 with a lost CLAIM and at step 27
with a die reset, both by the second starter described above.

Simulation
----------

The stack properties are also concurrent assertions in
``dv/checkers/kvr_enum_stack_checker.sv``, for any number of dies, bound
into the enumeration testbench and sampled on its bus clock, and
``a_below_dies`` is also checked at every die by
``dv/checkers/kvr_enum_checker.sv``. The stack checker takes each die's
reset apart:

* Index uniqueness and the index below D are checked for the dies in RUN
  at all times, also while another die is in reset.
* One leader, agreement and the complete stack are checked until a test
  injects a run-time fault, because re-election and commits then change
  the leader and N on purpose. The complete stack is D equal to the number
  of dies once every die runs. N is left out, because the testbench's
  sequencer can report phases absent at charging.
* ``a_frames_distinct`` checks the harness bus and has no counterpart in
  simulation, where the line model arbitrates bit by bit.
* The finish check accepts RUN or JOIN within 196,608 cycles of the last
  reset release. That covers a follow timeout, then a full start-up with
  the listen window, the longest backoff and a ring timeout, one SHARE
  interval, 16 frames, 8 token hops and the sequencer stand-in's 7,000
  cycles.
* The election check counts the cycles from the moment the last running
  leader leaves RUN or is reset, while another die runs, to the next
  running leader, and fails past 8 SHARE intervals (262,144 cycles at the
  testbench's interval). The count reaches 4 after at most 4 intervals, a
  candidate's window lasts 1 to 2 and can start again once when a higher
  claimant answers, and one interval is left for the bus. The checker
  prints each count.

We ran every line of ``dv/tests/enum.list`` (36 lines) in the event
simulator with both checkers bound, and all passed. ``enum_claim_missed``,
``enum_reset_mid``, ``enum_stuck_starter`` and ``enum_p3`` passed in
Verilator with the same checkers, and ``enum_p2`` with the checker before
its last property was added. The other lines were not run in Verilator.
The election count in ``enum_p3`` (leader reset, first LEADER_CLAIM lost at
index 2) was 190,726 cycles, 5.8 intervals. A run with the bound set to
1,000 cycles failed on it, so the check is live.

What is not proved
------------------

* The RUN properties in CI beyond the earliest start-ups of ``ring``,
  because the other CI depths end before the first full start-up (see
  Results).
* The finish bound and the election bound, whose deep tasks were not run
  to their depth.
* Any property without a bound. The ``unique`` task tries ``abc pdr`` on
  the start task, and an undecided run counts as a failure of
  ``make formal-long``.
* Two faults in one run, except in ``faults_long`` and ``reelect_lose``,
  which were not run.
* Clock rates, delivery of one frame to different dies in different
  cycles, a frame lost at several receivers, hops over 1 cycle in the
  tasks as set (the harness takes ``HOP_MAX`` and ``SEQ_MAX`` up to 4),
  ``enable_i`` low and live phases that change after reset.
* Heartbeat, deafness and commit timing with the product's ratios. The
  re-election task scales only the interval tick. The deaf count, the join
  waits and the commit lead keep their product values, so no die goes deaf,
  sends JOIN or switches a configuration within the depth.
* Equal tags, which the specification excludes by assumption, and nonces
  of 8 or more, which change no order that 8 values do not already give.
* The bus hands the next frame to a request that was already waiting one
  cycle after a delivery, before a die that reacts to the delivery has
  loaded its own. The link waits three idle bit times first, so the
  harness allows orders that the line does not, which can only add
  failures, not hide them.
