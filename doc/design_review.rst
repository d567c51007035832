Design review
=============

The plan was reviewed against the requirements before design work. Each
finding below was worked as a concrete case, and the plan was changed as
stated. A second review of the plan added cases R1 to R5. The last column
names the test or run that covers the case, or says plainly that it has not
been run yet.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Dies released from one reset drew equal seeds and nonces, so every
       die won CLAIM as index 0.
     - serious
     - CLAIM and JOIN arbitrate on a 32-bit nonce drawn again on every try.
       Entropy comes from RIN timing against the die's own clock and from
       its current samples. Distinct nonces are a stated assumption.
     - ``tb_enum`` multi-die start-up from one reset (frame-level bus);
       ``make model`` (colliding claims); ``make formal`` (unique indices at
       three dies, bounded); ``stack_startup_d2``, ``_d4`` and ``_d8`` on
       the RTL stack (indices, D and N agree with the model);
       ``stack_twins`` shows the outcome outside the assumption. One
       earlier 4-die run with clocks 8, 7, 4 and 77 ppm gave two dies
       index 0. With those offsets set by plusarg, 36 start-ups of 4 dies
       in the event simulator (1, 2 and 4 phases a die, seeds 1 to 20)
       each gave one index-0 die, so the case was not reproduced. A later
       sweep of start-ups with clocks within 10 ppm found the cause and a
       fix (row S4 below).
   * - 2
     - A 3-cycle glitch in the error window was a flag to one die and not
       to another, so a commit split the stack.
     - serious
     - Flags count only when dominant for a whole bit and are echoed.
       Commits are two-phase (CONFIG, ACK from every member, CONFIG with
       GO), and a die holding CONFIG without GO at frame F tri-states.
     - ``tb_link_glitch_*`` (every glitch length and offset in the error
       window against the rule in the link specification, which states the
       cases where dies can disagree); ``enum_go_lost`` and ``enum_p4``
       (a lost GO or CONFIG); ``make model``; ``stack_commit_glitch``
       (3-cycle glitches in the error window of the CONFIG and GO frames of
       a drop commit on the RTL stack, five positions in ``make sweep``).
   * - 3
     - A local charge-time timeout with clocks 400 ppm apart left a phase in
       one die's table and out of another's.
     - serious
     - Absence is decided by frames: the owner sends the absent code and the
       leader sends SKIP.
     - ``tb_seq`` timeout and SKIP cases; ``stack_absent_phase`` and
       ``stack_absent_single`` with clocks drawn within ±200 ppm.
   * - 4
     - A load step that cancelled shedding locally reached dies on both
       sides of a commit's frame start.
     - serious
     - A load step changes no configuration by itself. It acts through
       force-on, and after all-on every die switches to the full set at one
       frame start on the leader's marked SYNC pulse (row R1). A pending
       shed commit is cancelled on every die, so the full set wins.
     - ``enum_shed`` and ``tb_share_shed_gating`` at unit level;
       ``stack_shed_step_at_f`` (a 20 A step at F) in ``make test``;
       ``sweep_reslot_step_*`` and ``sweep_shed_step_*`` in ``make sweep``
       (a 20 A step at each frame from F-4 to F+4 around a 4 to 3 shed
       commit, with the agreement, slot and re-slot checks): all nine
       offsets of each pass in the event simulator. The earlier 3 A steps
       moved the error less than the 40 LSB window and tested nothing.
   * - 5
     - Shedding left the last active phases on the leader, and a leader
       reset left no active phase while re-election waited.
     - serious
     - The leader's phases are shed first and the active set spans at least
       two dies.
     - ``tb_share_shed_members`` (two-die minimum) and ``seq_order_active``
       (shed order, leader's phase first); ``stack_shed_leader_reset``
       (3 dies, ``make test``) reaches the count of 2, keeps the output
       inside the UV limit, sees the new leader commit and passes (row S2).
       ``sweep_shed_leader_reset_d8`` in ``make sweep`` keeps every
       turn-on within its limit (worst 2.56 counts) and never shows
       switching dies on different configurations, and stays a known
       failure on the shedding monitor's leader-index check (row S2).
   * - 6
     - The lock correction was applied one frame late at full gain, so the
       phase loop rang up to MAX_SLEW.
     - serious
     - The correction is applied to the frame in progress.
     - ``tb_lock_follow_50ppm``, ``_200ppm``, ``_314ppm`` and ``_400ppm``
       (2,000 periods, worst 2.29 counts) and ``tb_lock_tlm_*`` against the
       compensator model. ``stack_slots_400ppm`` on the RTL stack
       (200 frames) and the 2,000-period runs at 50, 200, 314 and 400 ppm in
       ``make sweep`` (2.41, 2.38, 2.20 and 2.49 counts, before this
       landing's stack settings).
   * - 7
     - The divider started only when N changed at frame F, so frame F used
       new slots with the old slot length.
     - serious
     - The slot length and permutation are computed in the commit lead and
       switch with N at F.
     - ``tb_lock_commit`` (16 to 32 and 32 to 16 slots, moves to and from
       offset 0, the new offsets in force from the frame-start cycle of F)
       and ``seq_order_commit``; re-slots on the RTL stack in
       ``stack_shed_ramp_d2`` (4 to 2 and back), ``stack_leader_reset`` and
       ``stack_commit_glitch`` (drop and add commits). In ``make sweep``,
       ``sweep_reslot_jump_d8p4`` takes 8 dies of 4 phases from 32 to 16
       one commit at a time and back to 32 at one F with every re-slot and
       slot check passing, and ``sweep_reslot_ramp_d8p4`` goes from 32 to 7
       and back to 32 over 51 configurations with every shed and re-slot
       check passing but one leader turn-on off its slot (known failure).
   * - 8
     - A 1 LSB ADC offset between two dies drove their integrators apart.
     - serious
     - The die share error (its own mean from the latest frame against the
       stack average) is added into its own integrator at every error
       sample, with a proportional term for damping (share specification).
     - ``tb_share`` and ``tb_vloop`` at unit level, and the share loop
       model in ``dv/model``; on the RTL stack with ADC offsets of +1 and
       -1 LSB at the registers' reset values (KI 64, SHARE.GAIN 4),
       ``stack_share_offsets_d2`` (16.4 codes apart against the stated 20)
       and ``stack_share_accuracy`` (13.6 against 25) in ``make test``, and
       ``sweep_share_offsets_*`` in ``make sweep`` (16.0, 64.0 and 16.8
       codes against 20, 68 and 20, event simulator). The share gain now
       scales with KI, so its figure holds at any KI.
   * - 9
     - At 16 cycles a bit with a 10 ns line the loser of arbitration had
       already driven its second half.
     - serious
     - Default BIT_CYCLES 24, minimum twice the line delay plus 8.
     - ``tb_link_skew_*`` (2 to 8 dies, start skews up to the line delay
       plus two cycles, ±200 ppm); ``stack_simultaneous_d8`` on the RTL
       stack, and 2 to 8 dies at 16 and 24 cycles with a 5 ns line in
       ``make sweep``. The minimum was raised to a half bit of
       twice the line delay plus 3 cycles (24 cycles a bit at 10 ns), because
       the plan's figure covered a skew of one cycle only.
   * - 10
     - The pairing rule of *Plug-and-Play Digital Controllers for Scalable
       Low-Power Switch-Mode Power Supplies* (section 3.3.3) alone reached 1.12
       times the best ordering.
     - serious
     - The cheaper of the paired and zigzag orders starts a bounded swap
       descent on the ripple cost, and the natural order is kept unless the
       search beats it by 1/64.
     - ``dv/model/test_ordering.py`` (Python model) and
       ``seq_order_vectors`` (the RTL equals the model on 150 draws at 8
       phases, worst 1.026 times the exhaustive best).
   * - 11
     - Each clamp put a 32-bit add and a compare in series.
     - minor
     - Each clamp computes the sum and the sum minus the limit side by side.
     - ``make synth``.
   * - 12
     - With N odd, pair partners cannot sit half a period apart.
     - minor
     - Partners sit floor(N/2) slots apart when N is odd.
     - ``tb_seq`` permutations at N of 3 and 31; on the RTL stack,
       ``sweep_reslot_odd_d2p2`` (N = 3) and ``sweep_reslot_odd_d8p4``
       (N = 31) in ``make sweep``, with every die's slots equal to the
       ordering model.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 32 30

   * - #
     - case
     - outcome
     - covered by
   * - R1
     - After a load step the shed phases have no slot and stop, leaving a
       few phases with the full load until a commit completes.
     - Built. Every die holds the full-set slots of the members in force
       and the lock unit their offsets. The leader sends its SYNC pulse at
       twice SYNC_WIDTH at the first frame start after all-on, and every
       die switches to the full set at the next frame start without a
       commit. A pending shed commit is cancelled on every die, and the
       leader confirms the full set by a commit. A die in fallback, or one
       that cannot read the mark, holds its phases off until that commit or
       a later mark it reads (row S5).
     - ``tb_lock_mark``, ``tb_lock_mark_follow`` and ``tb_share_shed_mark``;
       ``stack_full_step_d8p4`` (8 dies of 4, 30 of 32 active, all 32 high
       sides on within 9.1 cycles, every phase in its full-set slot from the
       switch) and ``stack_shed_step_at_f`` in ``make test``;
       ``sweep_reslot_full_step_d8p4`` (2 of 32 active) in ``make sweep``
       passes, with six turn-ons of the switch frame skipped by the dies'
       own load release.
   * - R2
     - The integrator of a die with no active phase winds up on its share
       error.
     - The integrator holds while the die has no active phase. A die whose
       first phase becomes active at a switch is preloaded with the on-time
       the leader sends in ACTIVE.
     - ``tb_vloop`` hold case and ``tb_vloop_ontime_preload``;
       ``stack_stuck_low_join`` (a joiner's preload on the RTL stack, in
       ``make sweep``).
   * - R3
     - A failed SYNC line made the stack elect and drop healthy leaders one
       after another.
     - SYNC loss starts fallback only, LEADER_CLAIM needs three missed
       leader heartbeats, and a commit drops only a die whose heartbeats
       stopped. Built in the lock and enumeration RTL.
     - ``make model`` (SYNC line failure); ``tb_lock_loss_k2`` and ``_k3``;
       ``enum_p3``, ``enum_drop3`` and ``enum_drop8``; ``stack_sync_stuck_low``
       and ``stack_sync_open`` (no election, every die in fallback). With the
       line dead the followers take frame timing from the leader's timed
       SHARE heartbeats on DATA, and ``sweep_sync_*`` in ``make sweep`` keep
       every turn-on within 5% of the period over 2,000 periods at 2, 4 and
       8 dies (worst 10.2 counts, event simulator).
   * - R4
     - A rejoining die ranked a different charge-time table.
     - Settled in the protocol: TABLE transfer before the join re-slot and a
       table checksum in every CONFIG. The checksum is built and carried in
       CONFIG. Join, TABLE and REPORT are built.
     - ``make model`` (join with a stale table); ``enum_join_*`` and
       ``enum_checksum``; ``seq_join``; ``stack_leader_reset`` on the RTL
       stack.
   * - R5
     - A die deaf to DATA kept its old slots after a commit dropped it.
     - GO after every ACK, and a die that reads back none of its own frames
       for two SHARE_INTERVAL tri-states (row S1). Built in the enumeration
       RTL.
     - ``make model`` (open DATA pin); ``enum_p9`` and ``enum_go_lost``. ``stack_data_open`` on the RTL stack (tri-stated
       before the drop CONFIG).

Review of the stack landing
---------------------------

A review of the first stack landing added the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - In a two-die stack whose follower resets, the leader heard no other
       die for two SHARE intervals and tri-stated every phase for about 800
       frames until its drop commit. A die tri-stated for DATA silence
       stayed off until some unrelated commit.
     - serious
     - Silence is judged by the die's own frames read back as sent. A die
       that reads back its own frames keeps switching and drops silent
       members by commit. A deaf die that reads back again asks for a
       commit with a re-add ACK (a deaf leader recommits by itself), and is
       back on at its F, or joins if it was dropped. A deaf die that hears
       others while its own frames fail leaves RUN and joins.
     - ``stack_follower_reset_d2`` (every phase of the survivor active at
       every frame poll, worst error 23 LSB against the UV limit of 128),
       ``stack_data_outage`` and ``stack_data_open`` in ``make test``;
       ``enum_survivor2``, ``enum_outage``, ``enum_leader_outage``,
       ``enum_pull_cut`` and ``tb_link_d4``; ``sweep_follower_reset_d2p4``
       and ``sweep_data_outage_d8p2`` in ``make sweep``. The run model
       covers the open pin only.
   * - S2
     - After the leader's reset the followers stayed in fallback until the
       new leader's first switch, about 680 frames, and turned on up to
       3.56 counts (3 dies) and 5.68 counts (8 dies) off their slots.
     - serious
     - The lock unit takes the leader in force from enumeration. A die in
       fallback leaves at its next frame start after the leader changes,
       stops its own pulses and follows the new leader's pulse through its
       capture window, with LOCKED low until its first compensator window
       closes.
     - ``tb_lock_relock_*``; ``stack_leader_reset`` and
       ``stack_shed_leader_reset`` in ``make test``, with the 3-count limit
       while a die reads LOCKED and 5% while it reads FALLBACK, and a
       frame monitor that checks at every leader frame that switching dies
       hold one N and permutation, the one the stack model gives.
       ``sweep_shed_leader_reset_d8``: 0 of 22,034 frame polls with
       switching dies on different configurations, worst turn-on 2.56
       counts. STACK.LEADER may differ between dies from the election to
       the new leader's first CONFIG, as the enumeration specification
       allows, and the shedding monitor accepts that (passes, 21,938 polls,
       event simulator).
   * - S3
     - Two dies holding one index both stayed in RUN, led and switched on
       the same slots.
     - serious
     - A running die that receives SHARE, ACK, LEADER_CLAIM, ACTIVE or
       CONFIG with its own index that it did not send leaves RUN and joins.
       Twins arbitrate on the payload, so the one with the higher payload
       leaves. Frames identical bit for bit and sent in the same cycle are
       one frame on the line and cannot be told apart.
     - ``enum_own_index``; ``stack_twins_adc`` (twins with their own ADC
       offsets part after 1,010 frames). ``stack_twins``, whose dies are
       identical in every input, is a known failure for that reason.
   * - S4
     - A 4-die start-up with clocks within 10 ppm gave two dies index 0 in
       10 of the first 11 runs. Their entropy pools were equal because the
       RIN counts move only after a whole cycle of drift and every stage
       sampled in the same cycle, so both sent one CLAIM and both saw it
       delivered as their own.
     - serious
     - The entropy pool also takes the arrival cycle of every current
       sample, and the testbench draws each stage's sample cycle from the
       seed. One-phase dies that sample in the same cycle of 32 can still
       draw equal nonces, outside the distinct-nonce assumption.
     - ``dv/tests/sweep/startup_sweep.list`` in ``make sweep`` (event
       simulator): 197 of 200 start-ups within 10 ppm and 60 of 60 at 8,
       7, 4 and 77 ppm give unique indices. The 3 failures, one-phase dies
       only, are known failures. S3 ends a duplicate at run time where the
       dies' frames differ.
   * - S5
     - The leader's DATA pin opened until the others had elected index 1,
       whose drop commit took epoch 1 and had sent its GO. When the pin
       closed the old leader committed at once under epoch 1, the next
       epoch it knew, so two configurations of two leaders were on the bus
       under one epoch. Members holding the GO ignored it, but a die that
       had missed that GO could take either.
     - serious
     - A leader back from deafness drops its own commit unless its GO has
       been read back, and starts no commit until the third interval tick
       after 680 frames, by which time any commit of another leader has
       passed its F and its epoch has been heard from the members' SHARE
       stamps. Epochs are heard from ACTIVE and CONFIG ids as well. While
       it waits it takes another leader's CONFIG as a member does. The
       enumeration specification (Back on the rail) states the rule and its
       bound.
     - ``enum_leader_return_claim``, ``_go``, ``_switched`` and ``_d8`` in
       ``make test`` (the same lines fail on the RTL without the rule);
       the run model with the leader's pin closing and the invariant of one
       configuration per epoch (``make -C model kvr_run``, no error in
       1,449,725 states, after two of its counterexamples became rules).
   * - S6
     - At eight dies and the reset SHARE interval, the leader holds its
       heartbeat for a timed point with a clear bus and sends it untimed at
       the end of the next interval. Sixteen frames of other dies in one
       interval (a join, a commit's ACKs and the other SHAREs) leave no
       clear timed point, so the leader's read-backs came two intervals and
       a bus wait apart and its two-interval deaf rule tri-stated it while
       it lived.
     - serious
     - The leader's deaf limit is three intervals. The enumeration
       specification (Heartbeat timing) bounds the read-back at (3D - 1) x
       1,224 cycles after the request, so every rule holds for
       ``SHARE_INTERVAL`` of 110 or more at eight dies (reset value 128).
       A leader that loses the line is still off before any die can claim,
       and after two intervals without a read-back no die commits or
       claims, so a leader that lost its line cannot drop every member
       before it is deaf.
     - ``enum_leader_outage`` and ``enum_leader_return_*`` (the leader is
       off after three intervals and no die claims before); the eight-die
       top-level case is not run in this landing.
   * - S8
     - Two one-phase dies with clocks within 10 ppm sampled current in the
       same cycle of 32, drew equal pools, sent one CLAIM and both started
       as index 0. On a four-die ring with the two starters side by side,
       one closed with D = 1 and the other with D = 3, and the stack ran
       as two stacks with index 0 twice (3 of 200 close-clock start-ups).
     - serious
     - A starter or leader that receives another die's ENUM, ANNOUNCE of
       index 0 or CLAIM with its own tag or nonce sends a void ENUM (D = 0),
       folds the frame it heard into its pool and returns with every die
       of the tag to LISTEN, so the dies enumerate again with distinct
       nonces. Charging and the join of a left-out die wait for a quiet
       bus after ENUM, so the void comes first. Token holds and a close
       wait drawn per die keep the two starters' ENUMs apart on symmetric
       rings. Twins that stay alike are parted in RUN by the own-index rule
       within the bound that the enumeration specification states.
     - ``enum_twin_starters``; ``sweep_startup_close_*`` in ``make sweep``
       (event simulator), 200 of 200 unique with 1 LSB converter noise, and
       200 of 200 noiseless on the RTL before its last change (forgetting a
       voided tag at the end of the listen window), where the three former
       failures each voided once;
       ``stack_twins_drift10`` (parted in 1,070 frames against a bound of
       2,823 at 10 ppm); ``stack_twins_1ppm``; ``make model`` (twin
       start). ``stack_twins``, identical in every input, stays a known
       failure.

Review of the start-up void rule
--------------------------------

A review of the void ENUM for twin starters worked the cases below by hand
through the enumeration specification, on a ring 0, 1, 2, 3 with dies 0 and
2 as twin starters.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - Dies 1 and 3 both took index 1, one in each twin's half. Die 0's
       ENUM (D = 2) sent dies 0, 1 and 3 to CHARGE, and only die 2 could
       void. With die 2 reset before its void, or the void delivered at die
       2 only, die 0 sent START and dies 1 and 3 ran at index 1 together.
     - serious
     - A follower in RING, CHARGE or START that hears another die's
       ANNOUNCE with its own tag and index voids, and so does a starter or
       leader that hears a second ANNOUNCE for an index it has recorded.
     - ``enum_twin_reset`` (die 2 reset once its token is out) passes in
       both simulators. Die 3 voided on die 1's ANNOUNCE, and the dies
       enumerated again with unique indices. The void lost everywhere but
       at die 2 has no test.
   * - V2
     - Die 0's ENUM was lost at die 2 only. Dies 0, 1 and 3 passed the
       charge guard and started the walk, die 2's later ENUM made die 0
       void, and all four returned to LISTEN while the walk went on. The
       next charge start was ignored by the sequencer, and the CHARGE
       frames of dies 1 and 3 sent every LISTEN die to JOIN with no
       leader. A late claimant with an equal tag can void a charging stack
       in the same way.
     - serious
     - A die that leaves CHARGE or START for anything but RUN pulses
       ``seq_charge_abort_o``, which stops the walk and drops a CHARGE or
       SKIP frame not yet sent. LISTEN and CONTEND ignore CHARGE and SKIP
       frames while a tag is voided.
     - ``enum_twin_enum_lost`` passes in both simulators, with the walk
       stopped at three dies. Its sequencer is the testbench stand-in, so
       the RTL walk abort is exercised only in the stack start-up tests,
       where no void occurs mid-walk.
   * - V3
     - The start-up model built a starter's token with the die number as
       its nonce, so twin die 2's token carried nonce 2, die 0 dropped it,
       and a twin never took the other's token home. A redrawn twin sent a
       token with a stale nonce.
     - serious
     - The token carries ``own_nonce``. The model then found two dies at
       index 0 in RUN when a twin leader in READY took the other twin's
       START, so a leader in CHARGE or START now voids on another die's
       START of its tag.
     - ``make -C model kvr_bus``, no error in 162,830 states in 34 s.
       ``enum_twin_start_first`` passes in both simulators.
   * - V4
     - The start-up model could not show V1. A twin start has no reset, a
       three-die ring holds no two followers at one index, a void
       delivered at its sender only is not modelled, and ``merged_enum``
       was never cleared at a void.
     - minor
     - ``merged_enum`` is cleared at every void. A four-die twin start
       was not tried, and the protocol specification (What the models
       leave out) lists the rest.
     - ``enum_twin_reset`` in simulation.
   * - V5
     - Three dies with equal pools can take two voids, not one.
     - minor
     - The enumeration specification states up to k - 1 voids for k equal
       dies.
     - text only, no test
   * - V6
     - The rejoin and unique-index bounds assumed every JOIN is answered,
       but a JOIN delivered within 32 cycles of a frame start is not (about
       one in eight). The twins' parting bound counted from zero skew,
       while twins can enter RUN a line delay apart.
     - minor
     - The join and rejoin times are stated as typical, with one interval
       added for every JOIN not answered. The parting bound is
       (2 x line delay + 4) / d cycles, 13 / d at a 10 ns line.
     - ``stack_twins_drift10`` checks the new 10 ppm bound, not run again
       with it
   * - V7
     - ``enum_twin_starters`` expected die 3 to close with D = 1, which
       the rules give in only about 70% of draws.
     - minor
     - The twin tests expect a void, one leader, unique indices and
       agreement, whichever die voids, and check the reference ring only
       when every die runs.
     - ``enum_twin_starters`` passes in both simulators

Found in later work
-------------------

The case below was found during design work on the full switch, not in a
review. Its fix, which changes how a die acts on the SYNC mark, was
reviewed afterwards, and the cases of that review follow in the next
section.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S7
     - After a load step with phases shed, a follower in fallback, or one
       whose SYNC input missed the leader's marked pulse or read it short,
       kept its shed set while the other dies switched to the full set, so
       its active phases could meet full-set phases in a slot for a commit
       lead (672 frames). By reasoning, a drop commit pending at the switch
       was also applied by that die alone, and its newer epoch would then
       have turned off the phases of every other die until the confirming
       commit.
     - serious
     - Every die knows when the full set is due. A follower that cannot read
       the pulse of a frame in which the leader may have marked takes the
       next frame start as a full switch with its phases held off, repeats
       it at every frame start (which cancels a shed commit it holds) and
       holds until a commit switch or a mark it reads (share and lock
       specifications). A marked pulse cut to between the plain width less
       one cycle and the mark threshold still reads as plain, a stated
       limit.
     - 8 dies of 4 phases, 30 of 32 active before a 10 A a phase step,
       with the slot-sharing, bijection and shedding monitors on (event
       simulator). ``stack_full_step_fallback_d8p4`` (SYNC pin of one die
       open before the step, the die in fallback) in ``make test`` passes:
       the die holds from the switch to F of the confirming commit and then
       switches at its full-set slots. ``sweep_full_step_mark_lost_d8p4``
       (SYNC input of one die cut in every leader pulse until the marked
       one, seed 39) in ``make sweep`` passes in the same way.
       ``stack_full_step_mark_lost_d8p4`` (seed 40) in ``make test`` holds
       the die and keeps every monitor silent. It ran repeated all-ons
       after the switch on an earlier design, and passes on the design
       with the later share unit work, with or without the rules of H3
       and H5.

Review of the full switch hold
------------------------------

A review worked the hold of S7 by hand through the share and lock
specifications and added the cases below. H3 to H5 are fixed. H1 and H2
are open, so a lost leader or a dead SYNC line just after a load step can
still leave the rail with almost no phase switching for a commit lead.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - The leader is reset during an all-on at 8 dies of 4 with 2 of 32
       phases active. The full set is due on every follower, no leader
       pulse comes at the next frame start, so every follower reads
       unknown and holds until the new leader's first commit switch (3 to
       6 intervals to claim and a lead of 672 to 680 frames, about 860 to
       1,050 frames). No phase switches in a slot meanwhile, where before
       the hold the 2 active phases kept switching, so one lost die takes
       the rail down.
     - serious
     - Open. The fix we plan bounds the hold. Every die reports a full
       switch and its frame number in the free bits of its SHARE payload,
       and a die in doubt waits about one interval, then takes the full set
       if any die reports the switch, or resumes its shed set if none does.
       Resuming needs the shed configuration kept through the blind switch,
       which today sets A to 0, N to the full set and cancels a held shed
       commit in enumeration and the sequencer.
     - ``stack_full_step_leader_reset_d8p4`` (8 dies of 4, 30 of 32 active,
       leader held in reset from the middle of the all-on, ``make test``,
       event simulator) fails as the case predicts: every other die holds
       with N of 32 and no active phase, and the rail is carried only by
       repeated all-ons (647 ALERT pulls in 300 frames). Since the wait for
       the mark (review W5) it passes, with a turn-on in every frame. At 2 of
       32 active (``sweep_full_leader_reset_low_d8_p4``) the rail keeps
       switching, and with the timebase's hold on a positive adjustment
       every turn-on lies within its limit (worst 2.12 counts).
   * - H2
     - The SYNC line is dead (stuck low or open) with phases shed, and a
       load step comes. The leader marks a pulse that no die can see and
       switches itself, while all 7 followers are in fallback, read unknown
       and hold until F of the confirming commit (at least 672 frames).
       Only the leader's phases switch, and they were shed first.
     - serious
     - Open. The fix we plan has the leader read its own marked pulse back
       through its synchronizer and make no full switch when the line did
       not show it, so the full set comes by commit, together with the
       report of H1 for a die whose own pin is open. The read-back alone
       does not end the followers' hold, so it was not added without H1.
     - None.
   * - H3
     - Die Z is in fallback on a working line 10 counts off the leader. Its
       plain pulse merges with the leader's (low for 26 cycles, at or above
       the former 24-cycle mark threshold), so every tracking follower
       reads a mark and makes a full switch while the leader and Z do not,
       and Z's shed-set turn-ons land within a full-set slot of another
       phase.
     - serious
     - A pulse reads as plain only within one cycle of the plain width and
       as marked only within one cycle of twice that width, and anything
       else is unknown. Two counted falls in the window of one pulse make
       it unknown too. A follower takes a mark only in a frame whose due
       flag is set (lock specification, Marked pulse). A merged pulse whose
       two falls lie 15 to 17 cycles apart still reads as a mark, a stated
       limit.
     - ``tb_lock_mark_follow`` (both simulators): pulses of 22 and 27
       cycles, a mark outside a due frame and a mark with a second pulse in
       its window. The stack case of a die in fallback on a working line
       is not run. In ``stack_full_mark_lost_d8p4`` the marked pulse is cut
       at one die after 20 cycles, which read as plain before and now reads
       as unknown, so that die holds its phases off instead of keeping its
       shed set (event simulator). The line stays a known failure because
       its testbench predates the hold.
   * - H4
     - With shedding disabled (the count always full), a load step that
       ends while any commit with A of 0 is pending (a join, a drop, a
       table entry, a re-add) raised the full-set-due flag, so a die in
       fallback held its 4 phases until that commit's F for no change of
       set.
     - minor
     - The flag is raised only while the count in force is below the live
       count or a shed commit (members in force, A not 0) is held, which
       enumeration reports (share specification, All-on and load release).
     - ``tb_share_shed_*`` (event simulator), whose model checks the flag at
       every frame start. The former rule fails ``tb_share_shed_random``
       and ``tb_share_shed_mark``.
   * - H5
     - The due flag could be set in the frame that a full switch begins,
       because ``share_full_i`` falls only in the cycle after the switch,
       and one missed capture window in that frame then cost a commit lead
       of held phases.
     - minor
     - No due flag is set at a frame start that is a full switch or later
       in the frame it begins, unless the die holds (lock specification,
       Hold after an unseen switch). The RTL already left the flag clear in
       the switch cycle, which the specification did not state, but an
       all-on that ended in that cycle could still set it later in the
       frame.
     - No unit test misses a window in the switch frame. The stack lines of
       S7 pass with the rule.

Review of the returning leader
------------------------------

A review of the returning-leader rules (Back on the rail in the enumeration
specification), worked by hand, and the top-level deaf-leader lines added
the cases below. The rule of L3, a returning leader that joins at its first
read-back, replaced the return wait that L2, L4 and L5 were worked on.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - The deaf leader kept pulling SYNC at its own frame starts after
       another die was elected. The followers locked to the old leader's
       frames while the new leader ran on its own, and phases of locked
       dies turned on about half a slot apart (42 to 44 counts at N 6, 7 to
       8 counts at N 32).
     - serious
     - A deaf leader releases SYNC (lock unit off) from the cycle in which
       it is deaf, three intervals after its last read-back. A new leader
       pulls at the earliest when its claim window ends, more than four
       intervals after that frame, so one interval of margin is left. The
       leader's own two-interval quiet rule is not used for SYNC, because a
       live leader whose heartbeat waits for a clear timed point can read
       back two intervals and a bus wait apart (row S6), and its followers
       would fall back.
     - ``enum_leader_outage`` and ``enum_leader_return_*`` check the
       release at the tri-state and that no leader in force holds SYNC
       released. ``stack_leader_deaf_d3`` and ``stack_leader_deaf_d8p4``
       check the deaf leader's SYNC pulls against three intervals and the
       slot monitors, and pass in the event simulator (180 and 181 pulls
       while deaf, no shared slot).
   * - L2
     - After the old leader took the stack back, the former new leader
       stayed in fallback 73 to 117 counts off its slot against the
       fallback limit of 26.6 counts. The old leader's frames had run on
       its own clock while it was deaf and through its return wait, so its
       first SYNC pull lay outside the followers' capture window.
     - serious
     - A leader back from deafness joins at its first read-back (L3), so
       it acquires the SYNC on the line as every joiner does, and its
       phases are off until the switch of its add commit.
     - ``enum_leader_outage`` checks that the old leader has
       ``enum_acquire_o`` high in JOIN. ``stack_leader_outage`` in ``make
       test`` opens the leader's pin for 3.25 intervals, and the old
       leader is back on its slots 1,421.5 frames after the close in the
       event simulator and 1,421.7 in Verilator, with no slot monitor
       firing. In ``stack_leader_deaf_*`` no turn-on in fallback was left.
   * - L3
     - Stale table checksum. Three dies, the leader's DATA pin open for 3.25
       intervals. Meanwhile a phase of die 2 latches OC and dies 1 and 2
       take its absent-entry TABLE write. After its return wait the old
       leader commits with its old checksum, so dies 1 and 2 tri-state and
       join. Nothing switches until the leader drops them (about 860
       frames), and two joins follow.
     - serious
     - A leader back from deafness leaves RUN at its first own frame read
       back and joins with its old index in the nonce. The others have not
       heard it for three intervals or more and elect a new leader, whose
       first commit drops it and carries the members' table. The old
       leader then joins with the table of the stack (enumeration
       specification, Back on the rail).
     - ``enum_leader_entry`` writes the absent entry at index 2 while the
       leader is deaf. No member that took it leaves RUN or tri-states, the
       old leader passes through JOIN, and every die ends with one
       checksum. The test fails on the design before the fix.
   * - L4
     - The returning leader's index was granted to a joiner while it was
       deaf. Four dies, leader 0 deaf, index 1 leads, drops index 0 and
       grants it to a joiner. Leader 0 returns and takes index 1's add
       commit, which names index 0 with the same checksum, and the own-index
       check does not fire on it. Both dies switch on index 0's slots until
       SHARE arbitration parts them.
     - serious
     - As L3. The old leader joins at its first read-back and never takes
       a CONFIG of the new leader in RUN. The own-index rule was not
       extended to GRANT and REPORT.
     - ``enum_leader_return_*`` check that the old leader passes through
       JOIN and that index 1 leads at the end. The four-die case with a
       granted index has no test.
   * - L5
     - Returning leader with a higher index than the new leader. After its
       wait it commits epoch e+2 with all members, the new leader answers
       with LEADER_CLAIM, and the old leader yields and withdraws. Die 2,
       which sent its ACK, tri-states at F without GO and holds the same
       epoch as the new leader, so nothing turns it on again until an
       unrelated commit.
     - serious
     - As L3. The returning leader joins at its first read-back and sends
       no CONFIG.
     - As L4. The case with the returning leader at the higher index has no
       test of its own.
   * - L6
     - The run model kept a return wait and a commit of the returning
       leader, which the design no longer has (L3), so it did not check the
       join at the first read-back.
     - minor
     - The run model follows Back on the rail in the enumeration
       specification, which has no return wait. A leader whose pin closes
       after it was deaf leaves RUN at its first own frame read back, which
       still reaches the others, and joins with its old index. The model
       still does not reach L3 to L5. L3 needs an OC latch during the
       outage, which the model does not combine with a pin fault, and with
       one fault per run only die 0 leads when a pin opens, so neither a
       granted index (L4) nor a higher returning index (L5) arises.
     - ``make -C model`` (the recipe of ``make model``, one model at a
       time) found no error in 3,698,483 states in 147 s for ``kvr_run``.
       Copies of the model with one added invariant each show the leader's
       join and its return to RUN reached (verification models, Protocol
       models).

Review of the cut wait and the wait for the mark
------------------------------------------------

A review of the cut wait (link specification, Own frames read back), the
wait for the mark, the commit after a late switch and the SYNC pulse rules
(lock specification) worked the cases below by hand and ran no test. The
fixes of W1 to W4 were reviewed in the same way before they were built (next
section).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - The cut wait is fixed in bit times while the heartbeat counts run in
       intervals. At SHARE_INTERVAL 1,024 and the reset bit time the wait is
       1.5 intervals (2 at BIT_CYCLES 16 and SHARE_INTERVAL 512, both
       accepted by BUS), so the frame that a die with its DATA input stuck
       high sends after each wait keeps every missed-heartbeat count of that
       die below 4. A cut leader is then never replaced, and a cut follower
       is never dropped, so every later commit waits for its ACK.
     - serious
     - A die whose receiver is cut off sends none of its ports' frames until
       its receiver synchronizes on a start fall. After each wait it sends a
       probe (FAULT with code 15), which no die delivers, so it counts as no
       heartbeat and the cut die is dropped after four missed ticks as any
       silent member (link specification, Own frames read back).
     - ``stack_cut_follower_d3``, ``stack_cut_follower_si1024_d3`` and
       ``stack_cut_leader_si1024_d3`` (drop or re-election within four
       ticks and a commit, a later commit completes), ``tb_link_cut_d3_odd``
       and ``tb_link_probe_wait_d2``, all in both simulators.
   * - W2
     - Every die's DATA input reads high for half an interval around the
       heartbeats, which leave together, so each die sends its SHARE into
       the cut and starts its wait. No die starts a frame, so no start fall
       ends a wait, for 12 intervals after the line returns. The followers
       are deaf two intervals after their last read-back and the leader
       after three, and every phase of the stack stays off until the return
       rules put the dies back, at least a commit lead after the first wait
       ends. Without the wait the dies read back at the return and none was
       deaf.
     - serious
     - In RUN the wait for the next probe is a quarter interval, never less
       than 256 bit times nor more than 16,384, so the first probe after the
       line returns ends every die's wait. Before RUN it is 16,384 bit times
       (row R1).
     - ``stack_cut_common_d3`` (3 dies, half an interval at the reset
       values): no die tri-states, and every die reads back 0.10 to 0.17
       interval after the line returns. Both simulators. Row R2 gives the
       limit at small intervals.
   * - W3
     - Three dies, die 1's DATA input sticks high and die 2 is reset later.
       Die 1 is dropped but hears nothing, so it stays in RUN and sends its
       held SHARE with index 1 once every wait. Die 2 rejoins with no old
       index, is granted index 1 as the lowest index that is not a member,
       and leaves RUN by the own-index rule at die 1's next SHARE, which
       repeats every 12 intervals at the reset values.
     - serious
     - As W1. The dropped die sends only probes while its input is stuck,
       so no frame of its old index reaches the die granted that index. When
       the input returns, its held frame goes out once under the old index,
       and the own-index rule sends both dies to JOIN once.
     - ``stack_cut_rejoin_d3`` (the reset die rejoins at index 1 and stays
       in RUN for 14 intervals), both simulators. The return of the stuck
       input has no test.
   * - W4
     - Two dies at the full count. The leader's shed CONFIG reaches the
       follower just after the follower's first frame start after an
       all-on, where the follower has already cleared its due mark (count
       full, no commit pending), while the leader's own commit keeps the
       leader's mark. At BIT_CYCLES 16 the ACK and the GO take about 1,650
       cycles, so the GO is out before the leader cancels the commit at its
       mark or its held switch at D + 5. The follower has no due flag, makes
       no full switch, and switches to N = L - 1 at F while the leader stays
       at N = L.
     - serious
     - The due mark is set at the end of the all-on only while A in force
       is not 0 or a shed commit is held, and a commit counts as held from
       the delivery of its CONFIG on every die, the leader included. The
       mark is cleared with A at 0 whatever the die's table holds. A drop
       whose CONFIG was not out then switches on both dies and the full set
       follows by commit. The leader asks for no shed count before the ninth
       frame start after an all-on (share specification, All-on and load
       release). Clearing the mark only at a full switch for six frame
       starts was not taken, because a CONFIG queued past them still reaches
       a follower whose mark is clear. The held term was later taken out
       (P1).
     - ``tb_share_shed_w4``, in both simulators, with a follower that lacks
       a member's first SHARE in one case. A CONFIG delivered within a few
       cycles of the end of the all-on is not covered.
   * - W5
     - The wait for the mark held in the other cases worked. With D one
       frame apart the early die is held at the late die's D + 4 and takes
       the full set at the late die's D + 5, where that die is held. A leader
       reset in the all-on and a die in fallback on a dead SYNC line read
       unknown and hold from D to D + 6. A joiner has no due flag, and its
       add commit wins over a hold at its F. A second all-on leaves D and
       the count as they are, and a load release acts through pulse skipping
       only.
     - none
     - none needed
     - ``stack_hold_leader_reset_d3``, ``stack_hold_dead_sync_d3``,
       ``stack_full_step_fallback_d8p4``, ``tb_lock_mark`` and
       ``tb_lock_mark_follow``. None was run for this review. With
       the stack model brought to the wait afterwards,
       ``stack_full_step_leader_reset_d8p4`` passes.
   * - W6
     - The commit after a late switch held. With ready 10 cycles before the
       first frame start after the switch, the set is not ready at the move,
       no phase is enabled there, and the set is applied one frame start
       later. A set from the cleared valid bits that is armed when ready
       rises is applied first with no used bit. A PERIOD write between the
       switch and ready reaches P before the commit set is computed, or
       follows the move as a current set.
     - none
     - none needed
     - ``tb_lock_commit_late`` and ``stack_join_late_table_d3``, not run for
       this review.
   * - W7
     - The SYNC pulse rules held. A frame start that the START align
       places inside the pull sends no pulse and the running pulse ends at
       its width, while one placed just after the pull starts a pulse after
       one high cycle, whose second counted fall makes the reading unknown.
       Aligns come only at START, before any due frame, and widths 4 to 7
       under a blackout of 8 measure w or 2 x w to the first rise.
     - none
     - none needed
     - ``tb_lock_align``, ``tb_lock_mark_narrow``, ``stack_plain_short_w4``,
       ``stack_plain_short_w6`` and ``stack_start_align_d2``, not run for
       this review.

Review of the probe and the due-mark fixes
------------------------------------------

The fixes of W1 to W4 were reviewed by hand before they were built, as
proposed then: probes every quarter interval in every state, and a leader
that makes no shed request while its own due mark is set. The rows give the
faults found and what was built instead.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Three dies on a ring, die 2's DATA input stuck high from power-up.
       Its probes every quarter interval restart the other dies' start-up
       timers (listen window, follow timeout, ring timeout) before any of
       them expires, so no die reaches RUN.
     - serious
     - The quarter-interval wait applies in RUN only. Before RUN the wait
       is 16,384 bit times, between which the timers expire as before.
     - ``stack_cut_power_up_d3`` (the other two dies reach RUN) and
       ``tb_link_probe_wait_d2`` (the wait at SHARE_INTERVAL 128 outside
       RUN), both simulators.
   * - R2
     - The 256-bit-time floor brings W2 back at small intervals. Two dies at
       SHARE_INTERVAL 32 and BIT_CYCLES 24, a common cut of a quarter
       interval over the follower's SHARE: the follower probes at T + 7,296
       and reads back at T + 9,600, after it went deaf at T + 9,320.
     - minor
     - None. It holds at SHARE_INTERVAL 33 or less at BIT_CYCLES 24 (22 or
       less at 16), below the enumeration specification's heartbeat bound
       from three dies on. The floor keeps a die that cannot hear, and so
       starts its probes over other dies' frames, off the line most of the
       time. The limit is stated in the link specification.
     - No test.
   * - R3
     - A die whose input is stuck high latches OV. The wait holds every
       port, and the probe's code reaches no unit, so its FAULT frame is
       never sent.
     - minor
     - A pending protection frame is sent in place of the probe, as a
       normal frame.
     - ``tb_link_cut_d3_odd``, both simulators.
   * - R4
     - Two dies at BIT_CYCLES 16. A drop request passes the gate just
       before an all-on, and its CONFIG reaches the follower after the
       follower's first frame start after the all-on. The follower clears
       its mark there, while the leader keeps its own for its pending
       commit, marks after its GO has gone out and full-switches. The
       follower switches to N = L - 1 at F.
     - serious
     - A commit counts as held only from the delivery of its CONFIG, on
       the leader from its own read-back, and the mark is set at the end of
       the all-on only while A in force is not 0 or a shed commit is held
       (row W4). In this case neither die is due, the drop switches on
       both, and the full set follows by commit. The held term was later
       taken out (P1).
     - ``tb_share_shed_w4`` (round 0), both simulators, and
       ``stack_shed_mark_sweep_d2p2`` (event simulator).
   * - R5
     - The clear of the mark needed the die's own table complete. A
       follower that missed a new member's first SHARE keeps its mark,
       takes the leader's shed CONFIG and cancels it alone at its D + 5,
       while the leader switches to L - 1 at F.
     - serious
     - The mark is cleared at a frame start where A in force is 0 and no
       shed commit is held, whatever the table holds.
     - ``tb_share_shed_w4`` (round 3), both simulators.
   * - R6
     - A shed CONFIG delivered within a few cycles of the end of the
       all-on can be held at the end of the all-on on one die and not on
       another, because the all-on ends a few cycles apart on the dies.
       The die that held it is due and cancels the drop at its full switch,
       while the other switches to the drop at F.
     - serious
     - Closed by P1 below. A pending commit no longer makes a die due.
     - See P1.

Review of the pending drop at the end of an all-on
--------------------------------------------------

Case R6 was found at the die's pins in a stack of three dies, and its fix
was reviewed by hand before it was built. Three proposals were broken in
review and not built, and the fourth was built with the changes of its own
review. The all-on model (``make model``, kvr_allon) was written alongside
and checks the rule that was built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - Three dies of four phases, the full set in force, a drop from the
       leader pending. The CONFIG reaches die B 7 to 11 cycles after the
       end of its all-on, while the leader, at the far end of both lines,
       reads it back before the end of its own. The leader is due and B is
       not. At BIT_CYCLES 24 the GO follows after the leader's D + 5, so
       the leader cancels the drop alone by its wait, and B and the third
       die switch to it at F. B's SHARE of the newer epoch then tri-states
       the others. In the opposite order B cancels alone.
     - serious
     - Replaced by the rule of Q1 to Q5 below: every die is due at the
       end of every all-on, and a full switch overrides a pending drop, so
       the order of the CONFIG and the end no longer decides anything.
     - ``stack_allon_config_d3``, ``stack_allon_config_d3p1`` and
       ``stack_allon_config_rev_d3``, which split on the old design and
       pass, ``tb_share_shed_w4`` and ``tb_share_shed_w5``, and the all-on
       model.
   * - P2
     - First proposal: a follower is also due when the CONFIG reaches it
       within a bus bit time after its end, and at the full count only a
       full switch after a mark cancels. A die in fallback reads every
       pulse as unknown, and its hold cancelled the drop at D while the
       others waited without cancelling and switched at F. With the leader
       unable to mark and F inside the wait of two dies whose D is a frame
       apart, one switched the drop at F and then the full set at its
       D + 6, in one epoch with the drop.
     - serious
     - Not built.
     - Worked by hand, and shown by the first run of the all-on model.
   * - P3
     - Second proposal: due from a shed commit held with its GO, no cancel
       at the full count, and a commit switch ends the wait. A hold clears
       the due flag at D, the wait at D + 5 and a mark one frame start
       later, so with F between them the dies that kept the flag took the
       full set after F and the others kept the drop, in one epoch.
     - serious
     - Not built.
     - Worked by hand, and shown by the all-on model at that rule.
   * - P4
     - Third proposal: the leader also due at its first two frame starts
       after the end where A turns not 0, and followers taking a mark for
       nine frame starts. A leader that cannot mark counted the wait alone
       and switched the full set alone. A merged fallback pulse read as a
       mark in such a frame switched the followers with no wait to bring
       the dies back together.
     - serious
     - Built first as a take flag with windows of 128 and 256 cycles
       around F, which still split the dies where the leader could not
       mark. Replaced by the rule of Q1 to Q5 below, which takes nothing
       from the order of F and the end.
     - ``tb_share_shed_w5`` (F swept from 5 cycles before to 300 after the
       end), ``tb_lock_mark`` and ``tb_lock_mark_follow`` (take rounds),
       and the all-on model with its residual constants.
   * - P5
     - A follower that missed a shed GO keeps A 0 in force while the others
       hold A 11. The leader's recommit carried the A in force. After an
       all-on the others were due, took the mark and cancelled the
       recommit, while the die that missed the GO was not due, kept it and
       switched to it alone at F in a newer epoch.
     - serious
     - A recommit, after a missed GO or a re-add ACK, commits A of 0, so it
       is never a shed commit and switches at F on every die.
     - ``enum_recommit_old_epoch`` and ``enum_recommit_readd``, and the
       all-on model (RECOMMIT_SHED shows the old split).
   * - P6
     - Take windows of 64 and 128 cycles assumed a skew below 64 cycles. At
       LINE_DELAY 61, with ALERT as slow as SYNC and DATA, the time from
       the end of the all-on to F differs between two dies by up to 65
       cycles, so a follower could miss a mark the leader sent.
     - minor
     - Windows of 128 and 256 cycles. The interface states that LINE_DELAY
       covers ALERT too.
     - ``tb_share_shed_w5`` checks both window edges.
   * - P7
     - The all-on model: a second all-on that starts within a few cycles of
       a frame start at which the leader marks, after it on the leader and
       before it on the followers, lets the mark out while the followers'
       frame is not due. The followers ignore it until their own wait
       ends. This holds with phases shed and before this change too.
     - minor
     - The due mark stays set through a later all-on and falls only at
       the end of the wait, so the frame of the mark is flagged on every
       due follower (Q1).
     - ``stack_allon_second_d3`` and ``stack_allon_second_late_d3``, and
       the all-on model with a second all-on.

Review of the full set after an all-on, decided alike on every die
------------------------------------------------------------------

Three cases found at the die's pins showed that the take flag of P4 and the
due flag still left each die to decide from its own order of events: with
the leader unable to mark, a drop whose F fell next to the end split the
dies (``stack_allon_nomark_d3``), a merged fallback pulse read as a mark in
a take frame switched one follower alone (``stack_allon_merge_d3``), and a
second all-on at the leader's mark frame hid the mark from a follower with
phases shed (P7). Any rule that reads A, F or a delivered frame at a die's
own end of the all-on, or at its own D + k, has a boundary where two dies
one frame or a line delay apart choose differently. The rule was therefore
rebuilt so that its outcome depends on the end of the all-on alone, and two
proposals were broken in review before it was built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - Q1
     - The cases above: due only with A not 0 at the die's own end, a take
       flag from the die's own F, and a due output cut by a later all-on.
     - serious
     - Every die is due at the end of every all-on, through a later
       all-on, until the end of its wait. A die needs the switch while its
       set in force is shed or it holds a pending shed commit not yet
       overridden, which changes at the same frame start on every die. The
       leader marks only with need, and every due die runs the wait to
       D + 6 and switches there with need (share specification, All-on and
       load release).
     - ``stack_allon_nomark_d3``, ``_rev_d3``, ``_d3p1``,
       ``stack_allon_merge_d3``, ``stack_allon_second_d3``, the unit tests
       of the share and lock units, and the all-on model.
   * - Q2
     - First proposal: a full switch cancels a pending drop. Holds and
       waits put two dies' first full switches a frame apart, so with the
       drop's F between them (SYNC_WIDTH 3 and F at one die's D + 5, or a
       follower holding after an unknown reading at F while the leader
       switches the drop and marks), one die cancelled and stayed in the
       old epoch while another took the new one, and the newer-epoch rule
       kept the old one off for a commit lead.
     - serious
     - A full switch overrides the drop: the die keeps its CONFIG and GO
       and takes its epoch at F with the full set and no slot moved
       (share specification, Full switch). A held switch no longer ends
       the due mark, so a holding follower still takes the mark.
     - ``enum_shed_full1`` and ``enum_shed_full2``, and the all-on model.
   * - Q3
     - Second proposal, leader reset between a drop's CONFIG and its GO
       inside an all-on: the followers override the drop, no GO comes, and
       at F they tri-stated, which left no phase switching until the new
       leader's first commit.
     - serious
     - At F an overridden commit without its GO is dropped with no
       tri-state.
     - ``enum_shed_full1`` and ``enum_shed_full2``, and the all-on model.
   * - Q4
     - Second proposal, a merged fallback pulse read as a mark in a frame
       in which the leader could not mark ended a follower's wait. The
       follower took the drop's CONFIG after that switch, could not
       override it, and switched the drop alone at F.
     - serious
     - A mark no longer ends the wait. Every due die makes its last full
       switch at its own D + 6, so the last switches of two dies lie a
       frame apart, and the leader keeps its own drop overridden only if
       every ACK was in a frame before its switch, and cancels it otherwise
       (lock specification, Wait for the mark).
     - The all-on model (FALSE_MARK) and the lock unit's test of the wait.
   * - Q5
     - A die whose ALERT input is open never sees the all-on, keeps a drop
       that the others override, and switches N 11 against their N 12 in
       one epoch until the leader's commit of the full set.
     - minor
     - None. Listed in the share specification (Dies that cannot see the
       switch). The same die misses the force-on of every load step.
     - The all-on model (DEAD_ALERT, fails as listed). No simulation.

