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
  request, and force-on, force-low and tri-state overrides.
- Fixed-point PID with clamping anti-windup, soft-start, a two-sample
  load-step detector that pulls the shared ALERT line, and load-release
  pulse skipping.
- Manchester frames on the wired-AND DATA line with bitwise arbitration,
  CRC-8 and echoed error flags, and a ring port for enumeration.
- Masterless start-up: contention on random nonces, ring enumeration of
  dies and live phases, and START aligning every die's frame timer.
- Charge-time estimation of every phase at start-up and a slot permutation
  computed alike on every die.
- Leader SYNC at every frame start and slot offsets of T/N.
- Per-phase current averaging, SHARE heartbeats, the die share error into
  the integrator and per-phase trims.
- APB3 registers, cycle-by-cycle overcurrent, overvoltage with a stack-wide
  FAULT frame, and undervoltage.

## Layout

| folder | contents |
|---|---|
| rtl/ | the RTL, its include files and `kvr_top.f` |
| dv/ | bus-functional models, bound checkers, tests, reference models |
| doc/ | specification (`doc/index.rst`), `interface.rst`, review and verification notes |
| model/ | Murphi models of the bus protocol |
| syn/ | timing constraints |
| sw/ | C register header |
| tools/ | tool commands and versions (see `tools/README.rst`) |

## Running

The test command, which CI runs, is:

```
make ci
```

It runs `make lint` (Verilator and slang on four builds), `make elab` (the
synthesis tool's elaboration check), `make test` (the Python model tests,
the register header check, and every test list in `dv/tests/` in the event
simulator and in Verilator), `make formal` (bounded proofs of enumeration),
`make mutants` (the 30 one-line faults of `dv/mutants/table.tsv`, each on a
copy of the RTL) and `make coverage` (line and branch coverage in
Verilator). On 8 cores the whole run takes about 40 minutes. `make model`
runs the protocol models and `make synth` the synthesis of the full-size
die, and both stay outside CI. The tools each step uses are listed in
`tools/README.rst`.

## Measured results

Figures from one die, with the default build unless the row says otherwise.
The stack figures (slot accuracy across dies, fallback, stack-wide load-step
latency and the ordering target on the RTL) need the multi-die work and have
not been measured.

| figure | target | measured | make target |
|---|---|---|---|
| error sample to updated PWM edge, at the pin | 6 cycles at most | 6 cycles | `make test` (`tb_die_flow*`) |
| load-step detection to high side on, detecting die | 24 cycles at most | 2 cycles | `make test` (`tb_die_flow*`) |
| ALERT pulled to high side on, min off 10 and 12 | 24 cycles at most | 11 and 13 cycles | `make test` (`tb_die_alert_min_times`) |
| compensator against the reference model | bit exact | bit exact, three seeds, about 34,000 samples each | `make test` (`tb_vloop_tlm_*`) |
| fixed-point loop against the floating-point model | within 1 LSB | within 0.9375 of 1/256 count | `make test` (`dv/model`) |
| ordering search against the exhaustive best, Python model only | 1.1 at most over 50 draws | 1.062 worst of ten seeds | `make test` (`dv/model`) |
| worst setup slack at 425 MHz, ASAP7 slow corner, before layout | 0 ps or more | +69.4 ps (netlist), +120 ps (estimate) | `make synth` |
| cells, full-size die | none | 18,181 (3,865 registers) | `make synth` |
| protocol models at three dies | no error in 5 minutes | 80,882 and 439,658 states, 11 s and 29 s | `make model` |
| enumeration proofs at three dies | proved | bounded to depth 60, finish bound 48 harness cycles | `make formal` |
| RTL line and branch coverage, all tests | 90% each | 98.1% lines, 97.4% branches, 16 of 16 cover points | `make coverage` |
| one-line mutants killed | 30, at most two waived | 27 killed, 1 proved equivalent, 2 waived as equivalent | `make mutants` |

## Known issues

See `dv/tests/known_failures.txt` for failing tests, and the list below.

Features not built yet:

- The follower side of lock: capture window, phase detector, frequency
  compensator, SYNC loss and fallback with the interval counter. A die alone
  is always the leader, so the single-die path does not use them.
- The run-time protocol of the stack: heartbeat counting, re-election,
  join, two-phase configuration commits, the TABLE transfer and the
  DATA-silence rule. The rules are settled in the protocol section of the
  specification and checked by `make model`. A die that hears stack traffic
  at start-up enters JOIN and stays tri-stated there.
- The swap descent and the natural-order candidate of the ordering search
  in RTL. The sequencer ranks and pairs. The search is fixed in the Python
  model (`dv/model/ordering.py`).
- Shedding, the full-set activation after a load step and the on-time
  preload of a die whose first phase returns.

Weaknesses found and left open:

- An overcurrent cut ends switching pulses only, not a forced all-on, so a
  stage in overcurrent during a load step is held on until all-on ends.
- The minimum bit time (twice the line delay plus 8 cycles) guarantees
  arbitration only when contenders start within about one cycle of each
  other. A later starter can cause a flag and a retry. Not tested.
- A glitch of about one bit time that ends in the second half of the error
  window can count as a flag at some dies and not at others. Not tested.
- Dies compare the 12-bit starter nonce tag, so two starters with equal tags
  could give duplicate indices. The distinct-nonce assumption covers it.
- When phases report absent during charging, the sequencer places the M
  present phases in slots 0 to M-1 while lock divides the period by N.
  Enumeration must commit N = M with the stack work.
- The protection unit has no `rx_own` input and recognizes its own FAULT
  frame by its pending request and id.
- If the leader is lost during charging, the followers wait for their
  charge timeout (4,194,304 cycles).
- After a period write, one or two frames run with the new period and the
  old slot offsets.
- Before layout the worst setup slack is 69 ps (enumeration timer and the
  integrator stage). Hold at the fast corner, layout and equivalence have
  not been run.
- The event simulator starts from X. Random initial state is exercised in
  the Verilator runs only.
- `sw/kvr_regs.h` was first drafted from the register map by a script that
  is not kept, then reviewed. It is maintained by hand, and
  `dv/tests/check_regs_header.py` checks it against the RTL on every test
  run.
