Verification models
===================

The voltage loop has one transaction-level model, written from the voltage
loop specification alone, and a floating-point model in Python. The unit
testbench holds ``kvr_vloop`` to the first bit for bit, and the Python tests
hold the fixed-point arithmetic to the second within one on-time LSB. A
monitor reuses the transaction-level model at the top level to check pulse
widths on the PWM pin.

Transaction-level model
-----------------------

The model is the package ``kvr_pid_tlm_pkg`` in ``dv/model/kvr_pid_tlm.sv``.
Its state is a struct that holds the integrator, ``e_prev``, the soft-start
offset and its pending load, the two detector histories, the flag that keeps
the step detector disarmed after a limit end, local and remote all-on, the
all-on cycle count with the limit taken at its start, the skip state, and
one register set with a valid bit for each pipeline stage, so a sample can
be taken in every cycle. We use it in two ways:

* ``kvr_pid_sample`` takes one valid sample through soft-start, the error,
  the products, the sums, the clamp and the integrator, and returns the
  on-time (10.8) with the intermediate values. The caller states whether
  all-on is active at the integrator edge. The Python vector file is checked
  against this call.
* ``kvr_pid_edge`` is called once per clock edge with the port values held
  before the edge. It runs the same stage functions at edges 1 to 4 of the
  samples in flight, the detectors at edge 1, the all-on limit, the remote
  ALERT path and the integrator preload. The unit testbench and the monitor
  use this call.

The arithmetic is done in 64-bit integers, so every product and sum is
exact. The integrator is kept to 32 bits and the model raises
``integ_overflow`` if a sample would carry it further, which the testbench
treats as a failure of its own stimulus.

The specification does not give the edge of every flag or input. The model
fixes the following, and a change to the specification must be carried into
it:

========================  ============================================================
item                      model
========================  ============================================================
on-time                   new value after edge 4
``share_err_i``           value held before edge 2
gains                     values held before edge 2
``period_i``              value held before edge 4
``integ_hold_i``          value held before edge 4
detectors                 look at ``verr_s0`` and update at edge 1
``alert_pull_o``          high from the detecting edge while local all-on lasts
step and release events   one-cycle pulses at the detecting edge
all-on limit              local all-on is high for exactly ``step_limit`` cycles
remote all-on             registered once from ``alert_sync_i``, only while regulating
``vloop_force_on_o``      local or remote all-on
integrator freeze         uses ``vloop_force_on_o`` as held before edge 4
preload                   at the edge at which ``vloop_force_on_o`` falls, added to
                          the result of a sample that reaches edge 4 at that edge
regulating                ``enum_run_i`` high, no request pending and offset zero
soft-start request        loads the offset at edge 1 of the next taken sample
``vloop_skip_o``          skip state, low while all-on or ``enum_run_i`` is low
========================  ============================================================

Further readings of the specification that the model takes:

* "Regulates" for the detectors and the remote ALERT path means
  ``vloop_regulating_o``, so no detector acts during soft-start.
* A detector history is a flag per sample. While the die does not regulate,
  both histories, the disarm flag, local all-on and skip are cleared, so
  the detector is armed again when regulation resumes.
* At an edge that both reaches the limit and has a sample, the limit is
  counted first. The detector then stays disarmed unless that sample is
  inside the window (``verr <= step_window``), which re-arms it.
* The skip state is kept under all-on and only its output is masked, and
  ``vloop_release_event_o`` pulses when the skip state starts, masked or
  not.
* A limit end by the end of regulation with ``enum_run_i`` high (a new
  soft-start request) still preloads the integrator.

Unit testbench
--------------

``dv/tests/tb_vloop_tlm.sv`` instantiates ``kvr_vloop`` by its ports and
compares the on-time and every flag with the model at every cycle. The ALERT
line is modelled from the pull that the model predicts, delayed by 2 to 8
cycles, together with pulls of other dies, so the die also sees its own
ALERT. The test runs these phases in order:

#. A model self-check. Three hand-worked samples and the 4,000 rows of
   ``dv/tests/cases/vloop_vectors.txt`` go through ``kvr_pid_sample`` with
   no DUT involved.
#. Directed cases. Soft-start, a step ended by a sample, a step ended by the
   limit, a single sample beyond the window, release, a remote ALERT, hold,
   both clamps, ``share_err_i`` changing every cycle, a reset two cycles
   after a sample with a new sample in the first cycle after reset, and
   ``enum_run_i`` dropped and raised.
#. The vector file through the DUT with the detectors parked.
#. 30,000 random samples with random gains (realistic and full range),
   periods, windows, limits, bumps, soft-start steps, hold, share errors,
   ALERT episodes, gaps of 16 to 40 cycles, ``enum_run_i`` changes and
   resets in mid-stream.

The directed cases also cover a detector kept disarmed after a limit end and
re-armed by one sample in the window, a limit of 0, a release under another
die's ALERT, a soft-start request while stopped and one at the loading edge,
``enum_run_i`` dropped in mid-sample, and 200 cycles with a sample in most
cycles. The test fails if any of these cover counts stays at zero: steps,
releases, all-on ended by a sample, all-on ended by the limit, remote-only
all-on, a preload, high and low clamps, a completed soft-start, a re-arm and
a masked skip. The list
``dv/tests/vloop_tlm.list`` runs seeds 1, 2 and 3 in both simulators.

Tolerances and masks of the unit testbench:

* The on-time and every flag, ``vloop_regulating_o`` included, must match
  exactly in every cycle, also around changes of ``enum_run_i``.
* During reset ``alert_pull_o`` and ``vloop_force_on_o`` must be low and the
  on-time zero. Reset falls between clock edges, and these outputs are also
  checked half a cycle later, before any clock edge.

Floating-point model
--------------------

``dv/model/pid_float.py`` holds a sample-level fixed-point model written
from the specification and a floating-point PID. The float model runs
``scipy.signal.lfilter`` with

.. math::

   C(z) = K_p + \frac{K_i}{1 - z^{-1}} + K_d (1 - z^{-1})

where each gain is the register value divided by 4096, and adds the running
sum of the share error. The integrator includes the current sample, as the
specification forms ``u`` from the integrator before the sample plus the
sample's own step.

One LSB is the on-time LSB, 1/256 count. We compare the float output in
counts times 256 with the fixed-point on-time. The check runs 20 closed-loop
streams of 10,000 samples with random gains (Kp below 0x2000, Ki below
0x200, Kd below 0x1000), random periods over the legal range, a random
share error within 64 and noise on the error. Every sample stays inside
the unsaturated range (0 to ``period << 4``), which the test asserts, so no
freeze acts. The fixed-point on-time is the float value rounded down, and
the difference must lie in [0, 1) LSB. The largest difference seen is
0.9375 LSB, since the integrator LSB is 1/16 of an on-time LSB.

``dv/model/test_pid_float.py`` also checks nine hand-worked samples, and
that the vector file is exactly what ``make_vectors`` produces. To rewrite
the vector file after a change of the specification:

.. code-block:: sh

   python3 dv/model/pid_float.py --write dv/tests/cases/vloop_vectors.txt

The tests need NumPy, SciPy and pytest, and run with:

.. code-block:: sh

   python3 -m pytest dv/model

Top-level monitor
-----------------

``kvr_pid_monitor`` in ``dv/model/kvr_pid_monitor.sv`` runs the model on
the die's sample port and checks the width of every comparable pulse of
phase 0. It is built only for ``PHASES_PER_DIE`` = 1 and ``DITHER_BITS`` =
0, and stops with a failure in any other build. Its expected width in
cycles is

``floor(clamp(ontime, min_on << 8, period - (min_off << 8)) / 256)``

with the on-time taken from the model and delayed to edge 5. The share trim
of a single phase is zero, so it is left out.

================================  =====  =====================================
port                              dir    connect to
================================  =====  =====================================
clk, rst_n                        in     die clock and reset
verr_i, verr_valid_i              in     the die's ports of the same name
pwm_i                             in     ``pwm_o[1:0]`` of the die
kp_i, ki_i, kd_i                  in     KP, KI and KD register values
step_window_i, release_window_i   in     STEP_WINDOW fields
step_limit_i, step_bump_i         in     STEP_CTRL fields
softstart_step_i                  in     SOFTSTART field
period_i                          in     PERIOD, 10.8 counts
min_on_i, min_off_i               in     MIN_TIME fields
run_i, softstart_i                in     the voltage loop's run and soft-start inputs
share_err_i, integ_hold_i         in     the voltage loop's inputs of the same name
alert_sync_i                      in     the voltage loop's synchronized ALERT input
check_en_i                        in     low while the testbench forces an override
pulses_checked_o                  out    pulses compared
pulses_skipped_o                  out    pulses that were not comparable
errors_o                          out    width mismatches
================================  =====  =====================================

The run, soft-start, share, hold and ALERT inputs are produced inside the
die by other units, so the testbench connects them by hierarchical
reference to the ``kvr_vloop`` instance. They are stimulus of the loop, not
its results. The monitor parameter ``MIN_PULSES`` (default 1) sets how many
pulses must be compared for the run to pass.

The monitor follows the channel's live compare. In each cycle of a pulse it
expects the pin to leave high at the next edge once the cycles already high
reach both the width and the minimum on time, so a width that changes inside
the pulse is followed. A pulse is compared when the pin goes from low side
on (01) to high side on (10) and returns to 01, the model shows no all-on
and no skip, and ``run_i`` and ``check_en_i`` are high from six cycles
before the turn-on to the turn-off.

A mismatch prints an ``ERROR`` line and one ``TEST FAILED`` line. At the end
of simulation the monitor prints its counts and fails the test when fewer
than ``MIN_PULSES`` pulses were compared.

What the models do not cover
----------------------------

* A change of a gain, ``period_i``, ``integ_hold_i`` or the soft-start step
  inside the pipeline of a sample. The random phase changes them between
  samples only.
* An integrator that passes 32 bits.
* The Python model has no detectors and no cycle timing. The float check
  covers the linear range only, without soft-start, clamps or freezes,
  because the floor of the soft-start offset and the clamps are not linear.
* The event simulator starts the DUT from X and Verilator from random
  values. Neither loads a random integrator state, since the state is
  reached only through reset.
* The monitor checks widths only. Turn-on times, dither, several phases,
  share trims, skipped pulses and all-on pins are left to other checks.

Protocol models
---------------

The bus protocol has two Murphi models at three dies, written from the
protocol specification and checked by rumur. ``make model`` runs them
outside CI, each verifier with two threads and cut at 300 s. The
specification gives their abstractions and counterexamples (bus protocol
specification, Model abstractions). The start-up model
(``model/kvr_bus.m``) covers contention, the ring, ANNOUNCE, ENUM and START.
The run model (``model/kvr_run.m``) covers heartbeats, commits, join,
re-election, a latched OC phase and the line faults.

Both models lose frames at single receivers, while the sender sees its
frame delivered:

* The start-up model loses one frame of any type at one receiver, and lets
  one delivered frame be sent again, once each per run.
* The run model loses one frame other than SHARE at one receiver at any
  time, and one more LEADER_CLAIM, ACTIVE or CONFIG at one receiver during
  an election. An election lasts while a running die has missed the leader
  for three intervals, has LEADER_CLAIM pending or is a candidate.

A die with an open DATA pin in the run model neither hears the line nor
reaches it. Its requests stay pending, and no die receives its SHARE or any
other frame of it. This is what the others see of a die whose receiver is
cut off, because such a die sends only probes, which no die delivers (link
specification, Own frames read back). The pin of a deaf leader can close
once. The leader then leaves RUN at its first own frame read back and joins
with its old index in the nonce (enumeration specification, Back on the
rail). That frame still reaches the other dies, and it can be any frame the
leader has pending, also one requested after the pin closed. A die that has
read back no own frame for two intervals sends no LEADER_CLAIM, not even in
answer to another die's. The missed-heartbeat counts are cleared by SHARE
and by every ACTIVE, CONFIG, ACK and LEADER_CLAIM of that index, but not by
TABLE, GRANT or the OC report. The enumeration specification does not list
ACTIVE as a heartbeat, but ACTIVE always goes out just ahead of a CONFIG.

The run model checks ownership (only members switch, and no two switching
dies share a slot), order (switching dies count frames with the leader and
switch only to a newer epoch) and agreement (one configuration per epoch in
RUN, and the first leader kept while it is healthy). Rumur's deadlock check
always passes there, because the interval step is always enabled, so two
liveness checks stand for it. One leader must be agreed, and every die with
a working DATA pin must end in RUN. Both are waived once a leader has used
epoch 2. The bus protocol specification lists every check (Checks).

What the start-up model leaves out:

* Join. A die that joins stops there.
* Clock rates and timer values. A long timer expires only when no frame is
  waiting for the bus.
* More than one loss, one retry and one die reset per run, and a frame lost
  at several receivers.
* The charge sequence, which is one step of the leader.

What the run model leaves out:

* A SHARE lost at a single receiver. Heartbeats are sent and heard once an
  interval by every die with a working DATA pin.
* More than one fault per run, and a fault combined with two joiners or
  with the OC phase.
* Epochs above 2, so paths that need three commits. When the leader had
  started a commit before its pin opened, the new leader's drop commit uses
  epoch 2, and the old leader's add commit is not reached.
* A returning leader at a higher index than the new leader, and one whose
  index was granted to a joiner while it was deaf (design review, rows L4
  and L5). With one fault per run only die 0 leads when a pin opens, and
  three dies leave no joiner to take its index.
* A follower's DATA pin that closes again, the re-add ACK and the own-index
  rule, which are tested in simulation only.
* A receiver cut off while the die still drives the line. Such a die's
  first frame after the cut reaches the others and goes out again once the
  line returns, and a pending FAULT frame of its protection unit goes out
  in place of a probe. The model's open pin cuts both directions, and the
  model has no overvoltage FAULT frames.
* Clock rates, the values of A and of the on-time, and the leader's wait
  until 544 frames before F to replace a commit.
* A lasting split of the stack into two groups that cannot hear each other.

Copies of the run model, each with one invariant added and run with one
verifier thread, show that the leader's return is reached. The invariant
that no returning leader joins fails after 1,647 states. The one that the
old leader never runs again fails after 2,986,049 states, through its drop,
join and add commit. A third copy shows a GO of the returning leader going
out as its first frame read back (47,515 states), after which the members
switch with its slots empty. No other counterexample was found.

The figures below are from ``make -C model``, which runs the recipe of
``make model`` one model at a time, so that no more than two verifier
threads run. The run took 3 min 0 s on the shared machine under a load of
about 3 to 10 on 8 cores.

=========  =========  =====  ========
model      states     time   result
=========  =========  =====  ========
kvr_bus    162,830    8 s    no error
kvr_run    3,698,483  147 s  no error
=========  =========  =====  ========

The run model's time depends on the load. A build of its verifier with
packed states and about 3.7 million states, run by itself under a load of
about 20, took 294 s, close to the limit. The Makefile therefore has rumur
keep states unpacked and size the state set up front. Run by themselves
under a load of about 5, the two builds took 175 s (packed) and 162 s
(unpacked).

A copy of the run model with a fourth start state, which combines an open
pin or a die reset with an OC latch (the stimulus of design review row L3),
first stopped at a fault of the model after 9.3 million states. A GRANT was
still pending at the switch that ended its join, and the model drops it at
that switch. Run again by itself with two threads and cut at 1,400 s, the
copy found no error in the 22,460,000 states it reached, with 466,000 still
queued, so it is not a pass. That combination is left out of ``make
model``.

The formal harness found that a die that missed the winning CLAIM can
stand as a second starter at index 0 (see the formal notes), which the
start-up model allows, and ``enum_claim_missed`` runs that case in
simulation.

Drop commit at the end of an all-on
-----------------------------------

The run model has no all-on, no SYNC mark and no wait for the mark, so a
third Murphi model (``model/kvr_allon.m``) checks how the stack returns to
the full set when an all-on ends with a commit pending. It has a leader and
two followers, one commit and one all-on. The start chooses:

* the configuration in force: the full set, phases shed, or phases shed on
  two dies while the first follower kept the full set because it missed the
  GO of the last shed commit (that follower tri-states, and the pending
  commit is the leader's recommit, which every die holds with its GO);
* what was delivered long before the all-on: the CONFIG and the GO, and F can
  then fall at any frame start, before the ends of the all-on, among them or
  inside the wait of any die; the CONFIG alone, and the GO then comes at any
  time, near the ends included; or nothing, and the CONFIG and then the GO
  come at any time;
* whether the leader holds its GO from the GO's start or from its read-back;
* whether the second follower is in fallback, where it reads every pulse as
  unknown;
* whether the leader can mark at all.

Without the GO held long before, F comes after every wait, because the GO
goes out at least 16 frames before F. In the model the pending commit is a
drop (A not 0) except for the recommit after a missed GO.

The rule the model checks by default is the following:

* Every die becomes due at its own end of every all-on, whatever A is in
  force and whatever commit is pending. It stays due through a later
  all-on, and due ends only at the end of its wait. The share unit's
  full-set output follows the due flag, inside an all-on too.
* A die needs the full switch while A in force is not 0, or while it holds
  a pending shed commit that no full switch has overridden. The leader holds
  its own commit from its start, a follower from the CONFIG.
* The leader marks at a frame start at which it is due and needs the switch,
  its exchange is idle and the frame start is not a full switch. A follower
  takes a marked pulse in a flagged frame, which is a frame in which its
  full-set input was high at the frame start or before the end of the
  margin. An unknown pulse in a flagged frame starts a hold only on a die
  that needs the switch.
* Every due die counts its wait from D, the first frame start that closes a
  flagged frame, the leader included. A mark gives a full switch with the
  phases enabled at the next frame start, and the wait goes on. At D + 5 a
  die that needs the switch holds. At D + 6 a die that needs the switch,
  holds, or has switched from a mark in this wait makes a full switch with
  the phases enabled. The wait and due end there in every case.
* A full switch overrides a pending shed commit and keeps its CONFIG and
  GO. The leader cancels its own commit instead when not every ACK was in
  at its frame start before the switch.
* At F an overridden commit with its GO gives its epoch with the full set
  and moves no slot, and one without its GO is dropped without a
  tri-state. A commit that was not overridden switches, or tri-states the
  die without its GO, as before.
* A follower that holds a commit the leader cancelled takes the leader's
  commit of the full set in its place, because the cancelled F lies more
  than 544 frames ahead.
* Share rule 2 waits while the leader is due, needs the switch and can mark.
  Rule 1 follows a full switch of the leader.
* A recommit after a missed GO commits A of 0.

Each die takes these events at its own time, in any order that the skews
allow:

* its end of the all-on
* the delivery of the CONFIG and of the GO, the leader's read-backs included
* its frame starts, and the end of the capture margin (count
  ``capture_window_i`` + ``LINE_DELAY`` + 16), which decides the frame of
  its due flag
* F, the same frame start on every die
* the leader's request for the full set by rule 1 or 2, and on a follower
  the CONFIG of that commit in place of a cancelled one
* with ``SECOND_ALLON``, the start and end of a second all-on

The ends of the all-on lie within a few cycles of each other, and so do the
deliveries of each frame, so each group may straddle one frame start or one
end of the margin but not two. The dies take their frame starts one at a
time, so D of two dies can differ by one frame. At each frame start the
model applies, in this order, the reading of the closing frame's pulse
(marked, plain or unknown), the wait and the hold, the override or the
leader's cancel at a full switch, the commit at F and the leader's mark.
The need, the mark and the leader's ACK state are taken as they were in
the frame start cycle, before the frame start acts on them.

By default the leader may mark at any frame start its rules allow or leave
the mark out, which covers a leader whose exchange is busy or that is
gone before its D + 5. With ``NO_MARK`` off it marks by its D + 4 if it
can.

The model takes these things as given rather than proving them:

* The margin of the due flag covers the skew of the ends of the all-on at
  any legal ``LINE_DELAY``, so a due follower has the flag of the frame in
  which the leader marks.
* Every ACK is in once ``ACK_FRAMES`` frame starts have passed after the
  CONFIG reached every die, and the leader sends its GO only after it has
  seen that at a frame start.
* The leader's cancel withdraws a CONFIG or GO that has not gone out. One
  already on the line reaches every receiver.
* The commit of the full set by share rule 1 or 2 keeps the leader's
  exchange busy from its request to the end of the run. Its CONFIG reaches
  every follower before the F of a commit it replaces, and its own F lies
  beyond the model.
* A second all-on is explored only from the starts with the CONFIG and the
  GO held long before, where F can fall anywhere. With every start the copy
  reached about 14,020,000 states in 408 s on two threads without an
  invariant error, and its liveness proof was stopped unfinished, so that
  run is no pass.

It checks that the dies that switch their phases at a frame start use one
set of slots, and that once the stack has settled every die holds the same
configuration and epoch with no commit pending and no die tri-stated. A
liveness check asks that the stack can settle from every state. The stack
has settled when the ends, the CONFIG and the GO are over, F has passed, no
die waits, holds or is due, no marked pulse is on the line and no follower
holds a commit that the leader cancelled.

Twenty-seven covers fail the run if they are never reached. They are the
mark, a mark before the leader's D, a mark inside the wait, a follower that
takes a mark while it holds, the switch at D + 6 after a mark, a D + 6 with
nothing to switch, a leader that ends its wait unmarked, D a frame apart, F
inside two waits a frame apart, F at one die's D + 6 after another's, a
commit switch inside a wait, an overridden commit taken at F inside a hold,
a hold after an unknown pulse, one in fallback, an unknown pulse that starts
no hold, share rule 2 held back by the leader's due flag, the leader keeping
its commit before its GO and cancelling it after the CONFIG went out, a
withdrawn CONFIG, a CONFIG that reaches a follower between two dies' D + 5
with phases shed and one that reaches it after its own wait, a second
all-on inside a wait and a die due again after its wait, and at the end the
drop cancelled, overridden and taken, or switched and followed by the full
set on every die, and the recommit switched on every die. A cover that the
chosen constants cannot reach counts as hit.

Constants select the stimulus. The last six are off by default. The first
five of them each turn on a case that the rule leaves open, and
``RECOMMIT_SHED`` brings back the recommit with A in force. The take-flag
rule that this one replaced is no longer modelled.

==================  =======  ================================================
constant            default  effect
==================  =======  ================================================
``UNREAD``          2        pulses of a flagged frame that a follower may
                             read as unknown, 0 none, 1 marked ones, 2 any
``ACK_FRAMES``      2        least frame starts from the CONFIG to the GO
``NO_MARK``         true     the leader may leave out every mark it could
                             send
``SECOND_ALLON``    false    a second all-on at any time after the first
``MISREAD``         false    a follower may read a marked pulse as plain in a
                             flagged frame (a mark cut at its SYNC pin)
``FALSE_MARK``      false    a follower may read a plain pulse as marked in a
                             flagged frame (a merged fallback pulse)
``DEAD_ALERT``      false    the second follower never sees an all-on
``LOST_GO``         false    the first follower may miss the GO of a commit
                             it has overridden
``LATE_CONFIG``     false    the F of a cancelled commit may come before the
                             commit of the full set replaces it
``RECOMMIT_SHED``   false    the recommit after a missed GO carries A in
                             force instead of 0
==================  =======  ================================================

``make model`` runs the defaults with two verifier threads.
``make -C model kvr_allon`` found no error in 731,566 states and took 65 s
with no other model running. The other rows are copies of the model with the
constants shown, run one at a time with the same options and one thread so
that the counts repeat. A run that fails stops at its first error, so its
count is the states explored up to it, and the trace is the shortest one.

=========================  ==============================  =========  =====
constants                  result                          states     time
=========================  ==============================  =========  =====
defaults                   no error                        731,566    65 s
``NO_MARK`` false          no error                        727,930    90 s
``SECOND_ALLON`` true      no error                        2,133,159  276 s
``RECOMMIT_SHED`` true     no error                        749,560    89 s
``MISREAD`` true           fails, a follower switches the  48,988     2 s
                           drop alone at F
``FALSE_MARK`` true        fails, a follower switches the  49,369     2 s
                           full set alone at F
``DEAD_ALERT`` true        fails, the dead die switches    10,686     1 s
                           the drop alone at F
``LOST_GO`` true           fails, the follower that        827,348    40 s
                           missed the GO keeps the older
                           epoch
``LATE_CONFIG`` true       fails, a follower tri-states    731,755    36 s
                           at F (the listed case)
=========================  ==============================  =========  =====

``RECOMMIT_SHED`` no longer fails. Every die is due whatever A is in force,
and the follower that missed the GO needs the switch because it holds the
recommit with A 11, so every die overrides the recommit and takes its epoch
with the full set at F.

The failing rows are the cases that the rule leaves open. Each trace starts
from the full set in force with the drop held by every die, except
``LATE_CONFIG``, which starts with nothing delivered.

* ``MISREAD``: every die ends its all-on before its next frame start, and
  the leader marks there. F is the frame start after. The leader switches
  the full set, which overrides the drop, and takes its epoch with the full
  set at F. The first follower reads the mark as plain, makes no switch and
  switches the drop at F, so its phases use the slots of A 11 while the
  leader's use the full set's, until the follower holds at its D + 5.
* ``FALSE_MARK``: every die ends its all-on before its next frame start,
  and the leader does not mark there. At the next frame start, which is F,
  the first follower reads the plain pulse as marked, switches the full set
  and takes the epoch with it, while the leader switches the drop.
* ``DEAD_ALERT``: the leader and the first follower end their all-on, the
  leader marks, and F is the next frame start. The leader switches the full
  set there, which overrides the drop, and takes the drop's epoch with the
  full set. The second follower, which was never due, switches the drop. The
  rule expects this split to last until the leader's commit of the full
  set.
* ``LOST_GO``: the CONFIG was held long before and the GO goes out after
  the end of the all-on. The first follower holds after an unknown pulse,
  which overrides the drop, and then misses the GO. No mark comes, the other
  dies hold at D + 5 and every die switches the full set at D + 6. At F the
  leader and the second follower take epoch e+1 with the full set, and the
  first follower drops the commit and stays at epoch e.
* ``LATE_CONFIG``: the followers' D is one frame before the leader's. The
  CONFIG reaches the leader and the first follower just before the leader's
  D + 5, where the leader holds and cancels its commit because no ACK was
  in. The first follower overrides it at its D + 6, and the second follower
  receives it just after its D + 6 and holds it, not overridden and without
  GO. F comes before the commit of the full set reaches it, and that
  follower tri-states.

What the model leaves out:

* Frame loss. Every die takes the CONFIG, the ACKs and the GO once, and no
  CONFIG is repeated. The missed GO is a start state, or ``LOST_GO``.
* Unknown pulses in frames that are not flagged, which change nothing.
* Leader loss or reset, a change of role, a join and a die with no full set
  held. A leader that stops marking is covered by the mark being optional,
  and a GO that never comes only by ``LOST_GO`` at one follower.
* A second commit other than the leader's commit of the full set, which is
  only started, and heartbeats and the newer-epoch rule.
* Clock rates, the frame count from the GO to F, and the values of A, N,
  ``BIT_CYCLES``, ``LINE_DELAY`` and ``SYNC_WIDTH`` beyond the margin
  assumption above.
