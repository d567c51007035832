Formal proofs of enumeration
============================

We prove the start-up of three ``kvr_enum`` instances with SymbiYosys. The
harness ``formal/kvr_enum_formal.sv`` connects the dies through a
frame-level bus and a ring, and ``make formal`` runs the three tasks of
``formal/kvr_enum.sby`` in ``build/formal/``. Every proof is a bounded model
check. None of them is unbounded.

Harness
-------

Each die is built with ``PHASES_PER_DIE`` = 2 and ``MAX_DIES`` = 4 and runs
on one shared clock. The dies see the same bus and ring models:

* The bus carries one frame at a time. Among the dies that request, the
  lowest type, id and payload wins. The frame reaches every die in the same
  cycle, two cycles after arbitration, with ``rx_own_i`` and ``tx_done_i``
  at the sender, and one idle cycle follows.
  ``link_bus_active_i`` is high while the frame is in flight and
  ``link_bus_idle_i`` is high outside the frame and its idle cycle.
* ROUT of die k feeds RIN of die k+1, and die 2 feeds die 0. A token
  requested on ``ring_tx_req_o`` reaches the next die 1 or 2 cycles later,
  chosen freely on every hop.
* A sequencer stand-in raises ``seq_done_i`` two cycles after each charge
  start and reports the die's own N as M (``seq_phases_i``). ``enable_i``
  is high. The phase enables, absences and faults are free at reset and
  held afterwards. ``dpwm_frame_start_i`` is free.
* ``share_interval_i`` is 128, as after reset. The run module's interval
  timer then needs 32,768 cycles to tick, so no heartbeat, silence or
  re-election rule can act within the depth, and the proofs cover
  start-up only.

A frame takes 1,152 cycles and a token hop about as long in the design. The
harness shortens both to one or two cycles. Only the order of events matters
to the start-up rules, so the shortening keeps every ordering of frames and
hops that the models allow, but it compresses time.

Start state and assumptions
---------------------------

The listen window (36,864 cycles) and the backoff (up to 2,040 cycles) are
far too deep for a bounded check. They are local parameters of ``kvr_enum``,
so the harness cannot scale them. The proof script works around them as
follows:

* Reset is held in the first step only. The listen timer of every die is
  then left free and assumed to lie in the last 2 cycles of its window. This
  state is reached by dies that leave reset up to 2 cycles apart on a quiet
  bus.
* The entropy pool is a free 32-bit value in every cycle, which covers
  every value the LFSR can hold.
* The backoff is assumed to be 0.
* The nonces are distinct, as the protocol assumes. Only their order
  matters to the rules, and the ring and bus treat every die alike, so two
  rankings cover all six orders of three dies up to rotation. Task ``rise``
  gives die k the nonce k, and task ``fall`` gives dies 0, 1 and 2 the
  nonces 0, 2 and 1. Distinct nonces below 4096 also give distinct tags.

The ring timeout, follow timeout and charge timeout cannot expire within the
depth, so no proof covers a run in which one of them fires.

Properties
----------

The properties are immediate assertions in the harness, checked in every
cycle after reset.

==================  ========================================================
property            statement
==================  ========================================================
a_index_unique      no two dies with ``enum_index_valid_o`` hold one index
a_one_leader        at most one die in RUN has ``enum_leader_o``
a_agree             dies in RUN agree on D and N
a_below_dies        a die in RUN has an index below its D
a_finished          every die is in RUN 48 cycles after reset release
a_stack_complete    with every die in RUN, D = 3 and N is the sum of the
                    sampled live phases
a_frames_within     at most 6 frames on the bus and 3 token hops
a_frames_distinct   no two dies request the same frame at once
c_all_run           cover, all three dies in RUN
==================  ========================================================

The frame-count property gives the bound in terms that do not depend on the
shortened timing. A start-up on a closed ring of three dies takes one
CLAIM, three ANNOUNCE, ENUM and START, and three token hops. With the
design's timing the bound from reset release is therefore the listen
window, the backoff, six frames with their gaps, three hops and the charge
walk. ``a_frames_distinct`` checks an assumption of the bus model, which
hands a tie to the lower die where the wired-AND line would let both
senders win.

Results
-------

Every task runs to a depth of 60 steps, 12 steps beyond the bound.

=========  ===============  =====  =================================  ========
task       engine           depth  result                             run time
=========  ===============  =====  =================================  ========
rise       abc bmc3         60     pass, no property fails            220 s
fall       abc bmc3         60     pass, no property fails            214 s
cover_run  smtbmc (yices)   60     ``c_all_run`` reached at step 35   83 s
=========  ===============  =====  =================================  ========

``make formal`` runs the tasks two at a time and took 300 s on 2 cores of
a machine shared with other jobs, with the run module in the design. The
shortest start-up in the harness takes 35 cycles, and every start-up ends
within the 48-cycle bound.

Simulation
----------

``formal/kvr_enum_props.sv`` holds the same properties as concurrent
assertions, for any number of dies. It is bound into the enumeration
testbench and sampled on the bus model's clock. Its finish check accepts
RUN or JOIN, because the testbench also runs stuck rings, resets and lost
frames, and requires the end state within 196,608 cycles of the release of
the last reset. That bound covers a follow timeout, then a full start-up
with the listen window, the longest backoff and a ring timeout, one SHARE
interval, 16 frames, 8 token hops and the sequencer stand-in's 7,000 cycles.
The follow timeout is needed in case P1, where the followers of a reset
starter time out and enumerate again. The one-leader and agreement properties are
checked until a run-time test injects its fault, because re-election and
commits then change the leader and N on purpose.

We ran the eleven enumeration tests in the event simulator with the
checker bound, and every property held. With a first bound of 131,072
cycles, which left out the follow timeout, ``a_finished`` fired in
``enum_p1``. The tests have not been run in Verilator with the checker.

What is not proved
------------------

* Anything beyond 60 steps, and an unbounded proof of any property. An
  attempt with ``abc pdr``, on an earlier and looser harness, had not
  converged after three minutes.
* Backoffs other than 0, listen windows that end more than 2 cycles apart,
  and a die that leaves reset while the others enumerate.
* Timeouts, stuck ring inputs, lost frames, resets after start-up and
  ``enable_i`` low.
* Every run-time rule: heartbeats, DATA silence, re-election, commits and
  epochs. These have simulation tests only.
* N = M with M below the ENUM's N.
* Different clock rates, delivery of one frame to different dies in
  different cycles, and hops longer than 2 cycles.
* Equal tags. The specification excludes them by assumption.
* Live phases that change during start-up.

To scale the timers in the proof instead of assuming a start state, the
design would need ``LISTEN_CYCLES``, ``RING_QUIET_CYCLES``,
``FOLLOW_QUIET_CYCLES`` and ``CHARGE_QUIET_CYCLES`` as parameters, and the
backoff unit (``BACKOFF_SHIFT``) or the backoff width (``BACKOFF_W``) as
well.
