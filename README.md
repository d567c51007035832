# Keynsham-VR

Keynsham-VR is a stackable digital multiphase buck controller die. One die
drives four phases, and up to eight identical dies share one rail for 32
phases. The dies enumerate themselves with no master, agree on the phase
count and a ripple-aware slot order, and interleave their phases from one
timing leader, which any die can replace. The voltage loop takes six cycles
from an error sample to the updated PWM edge at 425 MHz.

```
            APB        verr       isense
             |           |           |
        +---------+ +---------+ +---------+
        |kvr_regs | |kvr_vloop| |kvr_share|----------+
        +---------+ +---------+ +---------+          |
             |           |on-time    |trims          |
 SYNC <-> +--------+ period +----------------+       |
          |kvr_lock|------->|    kvr_dpwm    |--> PWM (2 bits a phase)
          +--------+offsets |timebase, chans |       |
              ^slots        +----------------+       |
          +--------+ charge   ^          ^cut, low   |
          |kvr_seq |----------+     +----------+     |
          +--------+                | kvr_prot |     |
 RIN/ROUT +--------+     frames     +----------+     |
 DATA <-> |kvr_link|<------- enum, seq, share, prot -+
          +--------+
          +--------+
          |kvr_enum|  die state, index, D, N, leader, epoch
          +--------+
```

## Features

- Four DPWM channels with 10.8 fractional periods, offsets and on-times,
  0 to 4 bits of dither, minimum on and off times held against every
  request, and force-on, force-low and tri-state overrides. A cycle-by-cycle
  overcurrent cut ends a switching pulse or a forced all-on alike, and a
  sample over the limit taken in the off time cuts the next on-time at the
  minimum on time.
- Fixed-point PID with clamping anti-windup, soft-start, a two-sample
  load-step detector that pulls the shared ALERT line, and load-release
  pulse skipping.
- Manchester frames on the wired-AND DATA line with bitwise arbitration,
  withdrawal of a late start, CRC-8 and echoed error flags, and a ring port
  for enumeration.
- Masterless start-up: contention on random nonces, ring enumeration of
  dies and live phases, and START aligning every die's frame timer with N
  equal to the phases present after charging.
- Run-time membership: SHARE heartbeats, re-election by LEADER_CLAIM, the
  newer-epoch rule, and two-phase configuration commits (ACTIVE and CONFIG,
  ACKs, GO) that switch N, the permutation and the slot length at one
  frame. A die checks that its own frames read back as sent. Only a die
  that cannot read back its own frames tri-states, so a die that drops out
  never takes the others off the rail, and a die that hears the line again
  asks for a commit that puts it back. A die that receives a frame with its
  own index that it did not send leaves RUN and joins.
- Join: a die that leaves reset into a running stack aligns its frames on
  the leader's SYNC, asks for an index with JOIN, learns the frame number
  from two GRANT frames, takes the charge-time table from TABLE frames and
  reports its checksum, and the leader adds its phases by commit. Joiners
  whose JOIN ids collide draw again, and the leader's give-up time is
  ordered after the joiner's grant limit, so an index is never granted
  twice.
- Charge-time estimation of every phase and a ripple-aware slot order
  (ranking, pairing and a bounded swap descent, against the natural order)
  computed alike on every die, over the active phases of each configuration.
- Leader SYNC, follower phase lock with a digital frequency compensator,
  acquisition for a joining die, and fallback to interval alignment when
  SYNC is lost, on a period measured over the longest unbroken span of
  SYNC falls (up to 256 periods). With the SYNC line itself dead, the dies
  take frame timing from the leader's timed SHARE heartbeats on DATA. After
  a leader change a die in fallback follows the new leader's SYNC at once.
  A new period and its slot offsets, and a commit's new offsets, take
  effect at one frame start.
- Per-phase current averaging over every sample of a frame, the die share
  error (its own mean against the stack average, over the phases active in
  the configuration in force) into the integrator at every error sample,
  with an integral gain that scales with the voltage loop's KI and a
  proportional term, and per-phase trims.
- Phase shedding: the leader adds or drops one phase at a time against
  per-phase thresholds with hysteresis and a dwell, keeps active phases on
  two dies, and commits each count. Every die derives the same active set
  from a fixed shed order. Shed phases are tri-stated but take the load-step
  force-on. After every all-on while phases are shed or a drop is pending,
  the leader marks its SYNC pulse and every die switches to the full set at
  the next frame start, with no commit, and the pending drop is overridden
  on every die. A die that cannot read the mark holds its phases off, and
  every die counts a wait from the end of the all-on that brings it to the
  full set by the eighth frame start after it, so no die holds for more
  than six frames and the outcome does not depend on where the end of the
  all-on fell at each die. A die whose first phase returns starts from the
  leader's on-time.
- APB3 registers with status, lock status and event counters,
  cycle-by-cycle overcurrent, overvoltage with a stack-wide FAULT frame, and
  undervoltage. A phase whose overcurrent fault latches leaves the stack by
  a table entry write and a commit, and returns the same way when software
  clears the fault.

## Layout

| folder | contents |
|---|---|
| rtl/ | the RTL, its include files and `kvr_top.f` |
| dv/ | bus-functional models, bound checkers, tests, reference models, mutants |
| doc/ | specification (`doc/index.rst`), `interface.rst`, review and verification notes |
| model/ | Murphi models of the bus protocol |
| formal/ | bounded proofs of enumeration and re-election |
| syn/ | timing constraints |
| sw/ | C register header |
| tools/ | tool commands and versions (see `tools/README.rst`) |

## Running

The test command, which CI runs, is:

```
make ci
```

It runs, in order:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on four builds |
| `make elab` | the synthesis tool's elaboration check |
| `make test` | the Python model tests, the register header check, and every list in `dv/tests/`, each line in the event simulator and in Verilator unless it ends in `@event` or `@verilator`, which names its one simulator; the Verilator builds are instrumented for coverage, so this one pass gives both the verdicts and the coverage data |
| `make coverage` | merges the coverage data of `make test` and checks 90% of lines and branches and every cover point; it runs `make test` first when a source is newer than the results |
| `make formal` | the short bounded proofs of enumeration at three dies (`doc/formal.rst` lists the tasks) |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each on a copy of the RTL against its named test, in one simulator |

Verilator runs the lines of one to three parameter sets of each testbench
(24 builds, 165 Verilator runs beside 271 event runs in CI), and the other lines, which end in
`@event`, run in the event simulator only. A Verilator build takes about
1 CPU-minute for a unit testbench and 2 to 4 for the stack, die and
sequencer testbenches, whose largest file (one initial block with its tasks
inlined) is compiled unoptimized by `dv/verilator.mk`. The runner prints
the CPU seconds of every build and run and their total.

A clean-clone run of `bash .ci/run` on the code of this landing (commit
bc4ebad), with an empty HOME on a machine with 8 cores, passed in 19
minutes 18 seconds of wall time and 137 CPU-minutes (user and system time),
package installation included. `make test` took 16.2 minutes of wall time
and 127 CPU-minutes (builds 35, Verilator runs 49 and event runs 44
CPU-minutes) and gave 433 runs passed, 3 known failures and none failed.
`make coverage` gave 98.8% of lines, 98.7% of branches and 59 of 59 cover
points, `make formal` passed its four tasks in 18 to 49 seconds each, run
side by side, and `make mutants` killed 29 of 32 rows, with one proved
equivalent and two waived.
Later commits of this landing change documents only. The budget is 30 minutes on 8 cores and
180 CPU-minutes, to fit CI's 120 minutes on 2 cores. A run on 2 cores was
not measured.

Outside CI, `make sweep` runs the longer lists in `dv/tests/sweep/` (the
stack matrix of dies 1 to 8, phases 1 to 4 and dither 0 to 4, 300
start-ups with clocks within 10 ppm, the 2,000-period slot and fallback
runs, the shedding ramps and re-slots at 8 dies of 4 phases, the load step
at each frame from F-4 to F+4, the longest stack fault and rejoin runs,
and longer lock, link, share and sequencer runs). Its lines run in both
simulators unless marked, so the stack matrix alone needs 160 Verilator
builds. It has not been run in full. On the final RTL of this landing the
event-simulator half of these lists was run:

| list | lines | event simulator |
|---|---|---|
| `link_sweep.list` | 20 | 20 passed |
| `lock_sweep.list` | 16 | 16 passed |
| `seq_sweep.list` | 17 | 17 passed |
| `share_sweep.list` | 4 | 4 passed |
| `stack_fault.list` | 9 | 9 passed |
| `stack_shed.list` | 41 | 36 passed, 5 failed: `sweep_shed_dropout_d2p2` on a pin monitor race at a die's reset, since mended in the testbench (passes after it); `sweep_shed_oc_d4p2` and `sweep_reslot_release_d2p2`, because the stack testbench wrote the shedding settings while the share table still held soft-start currents, since mended in the testbench (both pass after it); `sweep_shed_ramp_d8p4`, on a follower frame that started early, mended by the timebase's hold on a positive adjustment (passes after it), and `sweep_reslot_full_step_d8p4` on a re-slot monitor race at the start of its watch, since mended in the testbench (passes after it) |
| `stack_sweep.list` | 235 | not run on this landing, except `sweep_full_leader_reset_low_d8_p4`, which passes with the timebase's hold on a positive adjustment |
| `startup_sweep.list` | 300 | not run on this landing |

The sweep lines were not run in Verilator, except single lines named in
`doc/verification.rst`. The fallback lines of `stack_sweep.list` were run
on their own branch (all ten passed), and the 8-die ramps and the 2 of 32
full-set step on theirs. The 2,000-period slot runs were made in an
earlier landing and were not run again. `make formal-long` runs the deep
proofs (the full start-up with its finish bound, the faults together,
re-election, and an unbounded attempt at index uniqueness), which were not
run to their depth. `make model` runs the protocol models (see
`doc/verification_models.rst`) and `make synth` the synthesis of the
full-size die. `JOBS` sets
the number of parallel runs. The tools each step uses are listed in
`tools/README.rst`.

## Measured results

Default build unless the row says otherwise. A figure marked unit-level was
measured on one unit with a stand-in for the rest of the die. The stack
figures come from the multi-die testbench (`tb_stack`).

| figure | target | measured | make target |
|---|---|---|---|
| error sample to updated PWM edge, at the pin | 6 cycles at most | 6 cycles | `make test` (`tb_die_flow*`) |
| load-step detection to high side on, detecting die | 24 cycles at most | 2 cycles | `make test` (`tb_die_flow*`) |
| ALERT pulled to high side on, min off 10 and 12 | 24 cycles at most | 11 and 13 cycles | `make test` (`tb_die_alert_min_times`) |
| first load-step detection to high side on for every phase of the stack, 10 ns ALERT, MIN_TIME.OFF 10 (the target holds for OFF up to 15, see the die interface, Settings) | 24 cycles at most | 8.3 cycles, 4 dies of 2 (event simulator) | `make test` (`stack_load_step`) |
| the same over all 32 phases of 8 dies of 4, 30 of 32 active before the step | 24 cycles at most | 9.1 cycles (event simulator) | `make test` (`stack_full_step_d8p4`) |
| the same with 2 of 32 phases active before the step | 24 cycles at most | 9.2 cycles (event simulator) | `make sweep` (`sweep_reslot_full_step_d8p4`) |
| full set in force after all-on, 8 dies of 4 | at the frame start after the marked SYNC pulse | at the second frame start after all-on, every turn-on in its full-set slot (worst 2.41 counts, event simulator) | `make test` (`stack_full_step_d8p4`) |
| full switch with one die in fallback, 8 dies of 4 | no two phases in one slot, no live phase without a slot | the die's phases held off from the switch for 6 frames, to D + 6 of its wait, then in their full-set slots; every other phase in its full-set slot every frame, no shared slot (event simulator) | `make test` (`stack_full_step_fallback_d8p4`) |
| full switch with the mark cut at one die, 8 dies of 4 | as above | the die's phases held off from the switch for 6 frames, to D + 6 of its wait, no shared slot (event simulator) | `make test` (`stack_full_step_mark_lost_d8p4`) |
| phases of every die back after an all-on that no die can read, the leader reset inside the all-on or SYNC dead at one die, 3 dies of 2 | in the full-set slot by the eighth frame start after the all-on (lock specification, Wait for the mark), no shared slot | first turn-on 8.51 and 8.17 periods after the all-on, no shared slot (event simulator) | `make test` (`stack_hold_leader_reset_d3`, `stack_hold_dead_sync_d3`) |
| the same at 8 dies of 4, leader reset inside the all-on, 30 of 32 active | as above | no frame without a turn-on, every stack monitor passes (event simulator) | `make test` (`stack_full_step_leader_reset_d8p4`) |
| other dies' own read-back while one die's DATA input is stuck high, 3 dies, SHARE_INTERVAL 40 | within two SHARE intervals | longest gap 1.14 intervals, worst error 43 LSB, the faulty die off after 2.00 intervals (event simulator) | `make test` (`stack_data_deaf_d3`) |
| phases of a follower back after a commit switch that came before the pending configuration was ready, 3 dies of 4 | first or second frame start after ready | first turn-on 2.88 periods after the last TABLE entry, 207 cycles before F (event simulator) | `make test` (`stack_join_late_table_d3`) |
| turn-on within its slot, 2 dies at 400 ppm, 300 frames | 3 counts | 1.82 counts (event simulator), 1.93 (Verilator); with the timebase's hold on a positive adjustment every line of `stack.list` passes its 3-count check in the event simulator and its 12 Verilator lines pass, every line of `stack_fault.list` and `stack_shed.list` passes there, and `stack_load_step` passes in the event simulator | `make test` (`stack_slots_400ppm`) |
| turn-on within its slot over 2,000 periods, 2 dies at 50, 200, 314 and 400 ppm, event simulator | 3 counts | 2.41, 2.38, 2.20 and 2.49 counts | `make sweep` (`sweep_slots_*ppm`) |
| overcurrent sample to high side off, switching or all-on | stated 2 cycles | 2 cycles | `make test` (`tb_dpwm*`, `tb_die_overcurrent*`) |
| turn-on within its slot, follower at 50, 200, 314 and 400 ppm, 2,000 periods, unit-level | 3 counts | 2.03, 1.87, 2.29 and 1.75 counts | `make test` (`tb_lock_follow_*`) |
| last slot's pin turn-on after a positive adjustment, less its offset, against the leader's frame start, same runs | 1.02 counts (lock specification, Phase loop) | 0.99, 0.87, 0.99 and 0.75 counts (event simulator) | `make test` (`tb_lock_follow_*`) |
| turn-on within its slot, fallback with 2 and 3 dies, unit-level | 5% of the period (26.6 counts) | 1.08 and 2.21 counts | `make test` (`tb_lock_merge_*`) |
| turn-on within its slot, fallback on the stack with the SYNC line stuck low or open, 300 periods | 5% of the period (26.6 counts) | 4.27 and 4.37 counts (event simulator), 3.21 and 2.93 (Verilator) | `make test` (`stack_sync_stuck_low`, `stack_sync_open`) |
| the same over 2,000 periods, SYNC lost about 27 periods after lock, 2, 4 and 8 dies, event simulator | 5% of the period | 3.34 to 4.27 counts | `make sweep` (`sweep_sync_stuck_low_*`, `sweep_sync_open_*`) |
| the same, SYNC lost about 300 and 115 periods after lock, event simulator | 5% of the period | 3.10 to 10.17 counts | `make sweep` (`sweep_sync_*_locked_*`, `sweep_sync_*_locked110_*`) |
| turn-on within its slot after a leader reset, 3 dies | 3 counts while LOCKED, 5% of the period while in fallback | 2.63 counts (event simulator), 2.56 (Verilator); the survivors follow the new leader 16 periods after it is known | `make test` (`stack_shed_leader_reset`) |
| the same at 8 dies of 4 | as above | 2.56 counts over 373,827 turn-ons, no frame with switching dies on different N or permutations in 22,034 polls (event simulator) | `make sweep` (`sweep_shed_leader_reset_d8`) |
| survivor of a follower reset in a two-die stack | every phase switching, error inside the UV limit (128 LSB) | every phase active at every frame poll, worst error 23 LSB (event simulator) | `make test` (`stack_follower_reset_d2`) |
| die cut off by a DATA outage of 2.5 SHARE intervals, back on the rail | stated one interval plus a commit lead and 16 frames (703 frames) | 686.5 frames (event simulator) | `make test` (`stack_data_outage`) |
| start-ups of 4 and 8 dies with clocks within 10 ppm giving unique indices | every start-up | 200 of 200 with 1 LSB converter noise and 200 of 200 noiseless (3 of them after one voided enumeration), and 60 of 60 at 8, 7, 4 and 77 ppm before the void rule (event simulator) | `make sweep` (`sweep_startup_close_*`, `sweep_startup_8_7_4_77_*`) |
| twins that drift 10 ppm apart in RUN, to unique indices | the enumeration specification's 1,901,776 cycles | 569,240 cycles (event simulator) | `make test` (`stack_twins_drift10`) |
| leader cut off by a DATA outage of 3.25 SHARE intervals, back on the rail | stated election, drop commit and join, eight intervals, two leads of 680 frames, the join frames and 8 frames (1,516.5 frames) | 1,421.5 frames (event simulator), 1,421.7 (Verilator) | `make test` (`stack_leader_outage`) |
| joiner acquisition to follower lock, M = 16 and M = 4, unit-level | stated M + 3 periods | 18.1 to 19.0 and 6.4 to 6.7 periods | `make test` (`tb_lock_acquire_*`) |
| die with an open DATA pin tri-stated before the drop CONFIG | two SHARE intervals | 1.62 intervals (event simulator) | `make test` (`stack_data_open`) |
| current share at KI's reset value, 2 dies with ADC offsets of +1 and -1 LSB | the share specification's figure, 20 codes | 16.2 codes (event simulator), 16.8 (Verilator) | `make test` (`stack_share_offsets_d2`) |
| current share at KI's reset value, 2 dies with stage gain mismatch, inductance spread and ADC offsets | the share specification's figure, 25 codes | 14.0 codes (event simulator) | `make test` (`stack_share_accuracy`) |
| current share at the register reset values, 4 dies of 2 with stage gain mismatch, inductance spread and ADC offsets of +1 and -1 LSB | the share specification's figure, 25 codes | 16.5 codes (event simulator), 18.4 (Verilator, run from a list in the build folder) | `make test` (`stack_share_reset_d4p2`) |
| the same at 8 dies of 4 | the share specification's figure, 25 codes | 17.1 codes (event simulator) | `make test` (`stack_share_reset_d8p4`) |
| overcurrent latch at the rail's own duty (on-time shorter than the sample interval) | OC_COUNT frame starts after the first event | latched within the OC count plus two frames | `make test` (`stack_shed_oc`, `tb_prot`) |
| frequency compensator against the reference model | bit exact | bit exact at 50, 200, 314 and 400 ppm | `make test` (`tb_lock_tlm_*`) |
| PID compensator against the reference model | bit exact | bit exact, three seeds, about 34,000 samples each | `make test` (`tb_vloop_tlm_*`) |
| fixed-point loop against the floating-point model | within 1 LSB | within 0.9375 of 1/256 count | `make test` (`dv/model`) |
| ordering model against the exhaustive best, 200 random groups of 50 draws at 8 phases | 1.1 at most and never worse than natural, every draw | worst 1.0585, none worse than natural in 10,000 draws | `make test` (`test_ordering_target_on_random_draws`) |
| RTL order against the exhaustive best, 50 draws at 8 phases, three seeds | 1.1 at most, never worse than natural | 1.023, 1.018 and 1.026; equal to the Python model on all 150 | `make test` (`seq_order_vectors`) |
| ordering search, worst case at N = 32 | stated | 149,416 cycles from the zigzag start (149,449 from the paired start, by the stated formula) | `make test` (`seq_order_vectors`) |
| worst setup slack at 425 MHz, ASAP7 slow corner, before layout | 0 ps or more | +100.5 ps (netlist), +169.0 ps (estimate), worst path in the sequencer's ripple cost | `make synth` |
| cells, full-size die | none | 45,174 (9,503 registers) | `make synth` |
| layout of the full-size die, corners WC and BC, 20 fF on every output and a BUFx2 driving every input but the clock | every net routed, no router DRC violation, no negative setup or hold slack | 60,526 of 60,526 nets routed, 0 DRC violations, no slew, capacitance or fan-out violation after extraction, setup +157.3 ps (WC) and +546.5 ps (BC), hold +71.2 ps (WC) and +8.3 ps (BC), 60,165 cells | `make pnr` |
| routed netlist against the RTL | equivalent | equivalent, with the checker's control rule off (see `tools/README.rst`) | `make equiv` |
| synthesized and routed netlists in one die test (start-up, regulation, load step), and from X through reset | test passes, every control output known after reset | both pass `tb_die_flow` (6 cycles sample to edge, 2 cycles step to high side); no unknown on PWM, the line pulls, ROUT or APB outputs for 60,029 cycles after reset | `make gates` |
| protocol models at three dies | no error in 5 minutes | no error: start-up model 162,830 states in 9 s, run model 3,698,483 states in 159 s, all-on model 731,566 states in 65 s (run alone, with every die due at the end of every all-on), two models at a time on two threads each (the run model took 294 s in an earlier build under a load of about 20) | `make model` |
| enumeration proofs at three dies | proved | no failure to depth 30 (start-up with skewed resets) and 32 (a stuck ring, a lost frame, a die reset) with scaled timers; every task ends before the first full start-up, so the RUN properties hold only vacuously | `make formal` |
| finish and re-election bounds, unbounded uniqueness | proved | not run to their depth | `make formal-long` |
| RTL line and branch coverage, the Verilator runs of `make test` | 90% each | 98.8% lines, 98.7% branches, 59 of 59 cover points | `make coverage` |
| one-line mutants killed | 30, at most two waived | 29 killed of 32 (30 of the first draw, 2 of a later draw for the registers), 1 proved equivalent (M18), 2 waived as equivalent (M20, M27); the draw over every unit was not made | `make mutants` |

The lock rows other than the compensator model give the figures the tests
printed in their own runs, and the share, stack load-step and slot rows
were read from runs of the same test lines outside the CI run.

## Known issues

Failing tests are listed with their reasons in `dv/tests/known_failures.txt`,
one line for each simulator in which a test fails. The runner counts such a
failure as known only in the simulator named, never counts a build error as
known, and names the listed tests that passed.

Targets and checks that are missed:

- After an all-on the full set is decided alike on every die, but these
  cases still let two dies switch different sets for a while (share
  specification, Dies that cannot see the switch). A marked pulse that a
  fault cuts to the plain band at one die leaves that die on its shed set
  until its own D + 5. A merged pulse of a die in fallback that reads in the
  marked band, in a frame in which the leader could not mark, switches that
  follower to the full set up to five frames early. A die whose ALERT input
  is open never sees the all-on and switches a drop that the others
  override, in one epoch, until the leader's commit of the full set. The
  all-on model shows the first two and the third behind their own
  constants, and no simulation drives them.
- When the leader is reset under load with phases shed or a drop pending,
  every follower holds its phases off from D to D + 6 of its wait, so the
  rail has no switching phase for six frames and the load step detector
  fires again (`stack_allon_leader_gone_d3`, 13 ALERT pulls;
  `stack_full_step_leader_reset_d8p4`).
- Identical twins (`stack_twins`), equal in clocks, reset timing, sense
  timing and ADCs, send identical frames, which are one frame on the line,
  so no rule that watches the bus can part them. Twins whose SHARE payloads
  differ part by the own-index rule (`stack_twins_adc`). Twins that reach
  RUN on one index and then drift 1 ppm apart had not parted after
  15,068,715 cycles in a run made before the void ENUM was merged
  (`sweep_twins_one_index_1ppm_d2_p2`), against the enumeration
  specification's bound of 13,601,776 cycles at 1 ppm. It was not run
  again.
- Two starters with one tag whose two halves of the ring are alike can
  still send one ENUM between them (about 1 in 200 such rings), and two
  twins with no die between them always do. They reach RUN with one index
  twice and are parted by the own-index rule within the enumeration
  specification's bound (1,901,776 cycles at 10 ppm), not at start-up.
- The four proof tasks of `make formal` end at depth 30 or 32, before the
  first full start-up, so their RUN properties hold only vacuously. The
  deep tasks of `make formal-long` (finish bound, faults together,
  re-election and the unbounded attempt at index uniqueness) were not run
  to their depth, and none was run on the merged start-up rules.
- The own-index rule is not applied to GRANT and REPORT (design review,
  L4).
- The new mutant draw over every RTL file of each unit was not made. The
  script is ready (`dv/verification.rst`, mutants), and a trial of its 25
  rows on a scratch copy before the merges left 7 survivors.
- The stack testbench at 8 dies of 4 still builds in the event simulator
  only, so its 8-die lines of `make test` add no Verilator coverage.
- Two lines of `make test` fail their scenario checks since the start-up
  rules of an earlier landing and are listed as known failures. In
  `enum_claim_missed` the die that missed the winning CLAIM no longer
  becomes a second starter, and in `stack_twins_adc` the twins take
  distinct indices at start-up, so the run-time parting those lines
  exercise is not reached. Neither was traced further.

Weaknesses found and left open:

- The share unit keeps its applied share difference through an all-on, so
  the integrator that held through it is not stepped twice. When the share
  error is off for another reason (a dropped stack average, no other die
  active) the applied difference still returns to 0, and the same double
  step may follow when it comes back. This was found by reading the path
  and was not traced in a run.
- A die whose DATA input sticks high cannot hear, so it starts its probes
  (one every quarter interval in RUN, one every 16,384 bit times before)
  over other dies' frames, and each probe can destroy one frame, which is
  then retried. When the input returns after the die was dropped, its held
  frame goes out once under its old index, and the own-index rule sends it
  and the die now at that index to JOIN once (design review, W3). A common
  cut of every die's input can still leave a follower deaf at
  SHARE_INTERVAL 33 or less at the reset bit time (R2), below the heartbeat
  bound. A cut receiver that returns in the middle of another die's frame
  was not tested.
- A die sent from RUN to JOIN has one cycle with acquire and SYNC enable
  both low as it enters JOIN, so the lock unit clears its lock and trim
  there, and the die acquires again. This was found by reading the path,
  not in a run.
- The worst ordering search at N = 32 (149,449 cycles by the stated
  formula, from the paired start) leaves 49 cycles of the search lead at
  the shortest period. No random 32-phase table was found that starts from
  the paired order and runs every pass, so that case was not measured.
- The Verilator run of the 3-die, 4-phase stack at seed 71 stops at 10 us
  on the frame checker ("DATA pulled for 3 cycles") from a random initial
  state, so the plain-pulse line runs at seed 72. The cause was not traced.
- `tb_die_share_own_drop` places its error samples at the cycles where a
  lone die's share error was seen to step on the previous design. A design
  that moved that window by a few cycles could pass it while still faulty.
  `tb_share` checks the lone die's share error every cycle at unit level.
- The stack testbench does not bind the lock unit's bound checker, so the
  width of the first SYNC pulse in `stack_start_align_d2` is measured at
  the pins only.
- A die that cannot read the marked SYNC pulse (in fallback, a missed
  capture window, a low time off the plain and marked bands, or a second
  fall in the window) holds its phases off for up to six frames, which
  costs the rail those phases. A marked pulse cut at one die to the plain
  width still reads as plain there, and that die keeps its shed set until
  the fifth frame start of its wait, so until then its phases can meet
  phases of the full set. A plain pulse merged with the pulse of a die in
  fallback whose falls lie 15 to 17 cycles apart still reads as a mark
  while the full set is due.
- Where the leader cannot mark by D + 4 of its wait (its GO still out, as
  when a drop's CONFIG crosses the end of the all-on), every die holds its
  phases off for the one frame at D + 5 and switches the full set at D + 6.
  In the all-on lines this happened in 14 of 15 and 11 of 12 drops, and
  once the held frame started another load step (`stack_allon_config_d3`,
  `stack_allon_config_rev_d3`).
- A mark sent while the confirming commit of an earlier full switch is
  pending (after a later all-on) makes the leader commit the full set once
  more, which delays the next shed decision by a commit lead.
- The leader's held heartbeat was once starved by its own TABLE stream to
  a rejoining die, and followers then claimed the lead while the leader
  was alive (`sweep_shed_dropout_d8p4`). The link now serves its share port
  ahead of the sequencer, and both 8-die dropout lines pass. Only the
  protection and enumeration ports can still hold a SHARE back.
- The deaf rule (two intervals, three at the leader) holds while a SHARE
  reaches the bus within one interval of its request, which needs
  SHARE_INTERVAL of at least 110 at 8 dies (the enumeration
  specification's bound). The 3-die stack tests run at 32, below it. A
  leader back from deafness joins and commits nothing. Two leaders that
  never hear each other's CONFIG can still commit at once, as in a split
  election. At eight dies only the deaf-leader line
  (`stack_leader_deaf_d8p4`, event simulator) covers them, and the run
  model checks them at three dies.
- On a dead SYNC line only the reset SHARE interval was run; the limit is
  expected to hold up to about 512. A timed heartbeat is taken from any
  sender, which matters only during an election. With SYNC and the leader
  both lost, a die on a dead line runs on its held trim until a new leader
  sends heartbeats.
- A die that leaves fallback for a new leader and misses its capture
  window enters fallback again until the next switch.
- A lost entry-write TABLE frame of an OC removal sends the die that missed
  it back to JOIN at the next commit. A phase absent or latched at charging
  is never re-added, and a die reset loses its saved charge times.
- A joiner takes TABLE from any die, the leader keeps only the last JOIN
  heard, and a TABLE lost at a joiner is not resent (recovery takes the
  2^21-cycle grant limit and a rejoin).
- A lasting two-way split of the stack, which the protocol model does not
  cover, can give two single-member configurations that both switch.
- The joiner's frame number is exact only while its frame starts stay
  within 32 cycles of the leader's. A die rejoining at an index that owns
  table entries is taken to have the same live phases.
- Fallback on a working line converges only while the dies' pulses
  overlap. Period changes are not coordinated across the stack.
- A glitch of about one bit time in the error window, or one that crosses
  its start or end, can be counted as a flag by some dies and not by
  others. The link specification lists the exact cases. The two-phase
  commit does not rely on all-or-none delivery.
- A die that starts a frame after another die's start bit has reached its
  pin withdraws and loses that frame, even if its own frame would have won.
- A phase whose last pulse or minimum off time runs into the frame start
  of a switch is held low for that frame, so it loses one pulse rather than
  turning on late.
- The share loop's integral term is GAIN x KI / 32 per code, so its speed
  follows KI, while its figure (current share specification, Current-share
  accuracy) depends on GAIN and no longer scales with KI. The stack current the leader sheds on can be one SHARE interval old,
  and a SHARE frame with a live count above the phase count is accepted.
- The per-phase trims' gain margin, about 6 at the reset TRIM_GAIN, was
  found in the share model on the testbench's plant only (Vin 12 V, 0.5
  mOhm). It falls as Vin rises or the inductor resistance falls, and no
  stack test raises TRIM_GAIN.
- The 8-die line of `make test` (`stack_full_step_d8p4`) runs in the event
  simulator only, because its Verilator build did not finish within an
  hour (one generated file past 32 CPU-minutes at -O1).
- `tb_die_alert_min_times` pulls ALERT 0 to 14 cycles after a turn-off,
  never in the cycles just before one, while the pull is still in the
  synchronizer and the all-on register. A turn-off there makes the phase
  wait the whole MIN_TIME.OFF after the all-on arrives, up to three cycles
  more than the 11 and 13 cycles the test reports. This was found by
  reading the path, not in a run. By the die interface (Settings) the
  24-cycle target still holds for OFF up to 15.
- The formal tasks of CI end before or just after the first full start-up,
  so they check index uniqueness mainly in the early states. The finish bound, agreement in
  RUN and the re-election bound are in `make formal-long`, which was not
  run to its depth. The run-time protocol is otherwise covered by the
  protocol model and by simulation. The run model checks
  epochs 0 to 2 and the open DATA pin, and the re-add, own-index and
  pull-cut rules are checked in simulation only.
- The nominal duty that the ordering cost uses is a constant, not a
  register field.
- The event simulator starts from X. Random initial state is exercised in
  the Verilator runs only.
- `sw/kvr_regs.h` was first drafted from the register map by a script that
  is not kept, then reviewed. It is maintained by hand, and
  `dv/tests/check_regs_header.py` checks it against the RTL on every test
  run.
