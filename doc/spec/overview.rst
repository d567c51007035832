Die overview
============

Keynsham-VR is one controller die of a stack of up to eight. Every die runs
its own voltage loop on its own sample of the shared output, drives its own
phases, and agrees with the other dies on the phase count N, the slot
permutation and the frame timing through four wires. One die is the timing
leader at any time, and any die can take that role over.

The die has one clock, ``clk`` at 425 MHz, and one asynchronous active-low
reset. The reset is released through ``kvr_rst_sync``, and DATA, SYNC, ALERT
and RIN enter through ``kvr_sync`` two-flop synchronizers.

Build parameters
----------------

================  ======  =======  ==========================================
parameter         range   default  meaning
================  ======  =======  ==========================================
PHASES_PER_DIE    1 to 4  4        phase channels on the die
MAX_DIES          1 to 8  8        dies the stack tables are sized for
DITHER_BITS       0 to 4  4        fractional bits realized by dither
================  ======  =======  ==========================================

Periods, offsets and on-times are 10.8 counts of ``clk`` in every build.

Units
-----

::

                 APB                 verr          isense
                  |                   |              |
             +----------+        +---------+    +---------+
             | kvr_regs |        |kvr_vloop|    |kvr_share|---+
             +----------+        +---------+    +---------+   |
                  | settings      | on-time      | trims      |
   SYNC <--> +---------+  period  +-------------------+        |
             |kvr_lock |--------->|     kvr_dpwm      |---> PWM
             +---------+ offsets  | timebase, 4 chans |        |
                  ^ slots         +-------------------+        |
             +---------+  overrides  ^        ^                 |
             | kvr_seq |-------------+        | cut, force low  |
             +---------+                 +----------+           |
                  ^                      | kvr_prot |           |
   RIN/ROUT  +----------+   frames      +----------+           |
   DATA <--> | kvr_link |<-------------- enum, seq, share, prot-+
             +----------+
                  ^
             +----------+
             | kvr_enum |  die state, index, D, N, leader, epoch
             +----------+

=============  ===========================================================
unit           job
=============  ===========================================================
kvr_dpwm       die timebase and one ``kvr_dpwm_channel`` a phase
kvr_vloop      PID, soft-start, load step and load release
kvr_link       Manchester frames on DATA with arbitration, ring frames
kvr_enum       die state, indices, leader, membership, frame number
kvr_lock       leader SYNC, compensator, slot offsets, fallback
kvr_share      current averaging, SHARE frames, share error, trims
kvr_seq        charge-time estimation and the slot permutation
kvr_regs       APB registers and status
kvr_prot       overcurrent, overvoltage and undervoltage
=============  ===========================================================

Channel requests
----------------

The top level combines the units' requests for each channel. A phase
switches in its slot while the enumeration unit marks it active. The
sequencer's charge and discharge requests drive one phase at a time during
start-up. All-on from the voltage loop reaches every live phase, shed phases
included, and a load release skips pulses only on switching phases. An
overvoltage forces every live phase low, and an undervoltage, a latched phase
fault or a phase that is not live tri-states it. While the die has no active
phase its integrator holds.

Reset of one die
----------------

While ``rst_n`` is low the die releases DATA, SYNC and ALERT, holds every
PWM pin tri-stated, drives ROUT high and completes no APB transfer
(``pready`` is low). After release it listens and then starts a stack or
joins the running one.
