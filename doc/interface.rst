Die interface
=============

A Keynsham-VR die has one clock, one reset, an APB3 register port, the power
stage and ADC pins of its phases, three open-drain lines shared by every die
of the stack and a ring input and output. Everything the die does is seen at
these pins, in the frames on DATA and in the registers below. ``P`` is
``PHASES_PER_DIE`` (1 to 4).

Ports
-----

==================  ====  ============  ===============================================
port                dir   width         meaning
==================  ====  ============  ===============================================
``clk``             in    1             control clock, 425 MHz
``rst_n``           in    1             asynchronous reset, active low
``paddr``           in    12            APB byte address
``psel``            in    1             APB select
``penable``         in    1             APB enable
``pwrite``          in    1             APB write
``pwdata``          in    32            APB write data
``prdata``          out   32            APB read data
``pready``          out   1             APB ready
``pslverr``         out   1             APB error
``pwm_o``           out   2 P           power stage code of phase n in bits [2n+1:2n]
``isense_i``        in    10 P          current sample of phase n in bits [10n+9:10n]
``isense_valid_i``  in    P             sample strobe of phase n
``verr_i``          in    9, signed     reference minus output
``verr_valid_i``    in    1             error sample strobe
``data_i``          in    1             DATA line
``data_pull_o``     out   1             high pulls DATA low
``sync_i``          in    1             SYNC line
``sync_pull_o``     out   1             high pulls SYNC low
``alert_i``         in    1             ALERT line
``alert_pull_o``    out   1             high pulls ALERT low
``rin_i``           in    1             ring input from the previous die
``rout_o``          out   1             push-pull ring output to the next die
==================  ====  ============  ===============================================

Timing
------

* APB runs on ``clk`` with no wait states out of reset. ``pready`` is high in
  every access phase (``psel`` and ``penable`` high) once the register file
  is out of reset, and low everywhere else. ``prdata`` and ``pslverr`` are
  valid while ``pready`` is high, and ``prdata`` is 0 outside a read access.
  A write takes effect at the clock edge that completes the access, and the
  new value reaches the units in the next cycle.
* ``isense_valid_i`` and ``verr_valid_i`` are one-cycle strobes synchronous
  to ``clk``, and the data is sampled with its strobe. A current sample is
  expected every 32 cycles per phase and an error sample every 16 cycles.
  The current code 1023 means the stage reports itself absent or faulted.
  Samples enter the units with no register in front of them.
* DATA, SYNC, ALERT and RIN are asynchronous. Each enters through a two-flop
  synchronizer, so a die sees a line change 2 to 3 cycles after it reaches
  the pin, plus the line delay. The pull outputs and ROUT come from flops,
  and a shared line is low whenever any die pulls it.
* ``pwm_o`` codes are 00 tri-state, 01 low side on and 10 high side on. The
  code 11 is never driven. A change between 10 and 01 flips both bits at one
  clock edge, with no 00 between them, so a stage that samples the two pins
  on its own clock can see 11 or 00 for the skew between them. The pins come
  from flops, and every pin obeys the minimum on and off times of MIN_TIME.
* An error sample reaches the PWM edge it changes in 6 cycles, and an
  overcurrent sample taken in an on-time takes the high side off in 2 cycles
  once the minimum on time has passed. One taken in the off-time limits the
  next on-time to the minimum on time. The voltage loop and protection specifications give
  the cycle-level rules.
* A SYNC pulse is ``SYNC_WIDTH`` cycles long and starts in the cycle after
  the sender's frame start. The leader marks a pulse by sending it
  ``2 x SYNC_WIDTH`` cycles long. A follower reads a low time of
  ``2 x SYNC_WIDTH`` - 1 to + 1 cycles from the fall it accepted as marked,
  ``SYNC_WIDTH`` - 1 to + 1 as plain and any other as unknown, and while the
  full set is due an unknown pulse makes it hold its phases off (lock
  specification, Marked pulse). Every die that sends or takes the mark
  switches to the full set of its phases at its next frame start (see the
  current share and lock specifications). A mark needs ``SYNC_WIDTH`` of 4
  to 127. An ALERT pull starts with a load step and ends
  at the first error sample inside the step window or after STEP_CTRL.LIMIT
  cycles, whichever is first.

Reset
-----

``rst_n`` resets the whole die. Its assertion acts at once and its release
is synchronized to ``clk``. The units leave reset at the second rising clock
edge at which ``rst_n`` is high, and ``pready`` can first be high in the
cycle after the third. That cycle is the first out of reset for APB: a held
transfer completes in it. While in reset the die:

* releases DATA, SYNC and ALERT and drives every ``pwm_o`` to tri-state;
* drives ROUT high;
* holds ``pready`` low, so no APB transfer completes and no write takes
  effect;
* returns every register to the reset value in the tables below, clears
  every fault bit and event counter, and drops every frame request.

A transfer whose access phase is held across the reset completes in the
first cycle out of reset for APB, with the register values of that cycle.
A write held in this way takes effect. A master may also abandon a transfer
while the die is in reset. An access whose setup phase falls in the first
cycle after reset completes with no wait state. The reset of one die leaves
the rest of the stack running, and the die rejoins it as the enumeration
specification describes.

Frames
------

Frames on DATA are 48 bit times long. The link specification gives the bit
coding, arbitration, error flags and retries (sections "Bit coding",
"Frame", "Arbitration" and "Receiver"), and the ring in its section "Ring".
Every frame has a 4-bit type, an 8-bit id and a 24-bit payload, sent in that
order, most significant bit first. The lowest type, then the lowest id, then
the lowest payload wins arbitration. An indexed id is ``{index[2:0],
epoch[4:0]}``. Unused payload bits are 0, and the charge time 0x3FFFF is the
absent code. The starter nonce tag is ``nonce[11:0]`` of the starter that
the sender follows.

=====  ============  ===========================  ==========================================  ===========================
type   frame         id                           payload                                     sent by
=====  ============  ===========================  ==========================================  ===========================
0      FAULT         sender index and epoch in    [23:20] fault code, 1 for overvoltage       a die whose OV sets
                     force, at the request
0      FAULT         0                            [23:20] fault code 15, the probe, never     a die whose receiver is
                                                  delivered                                   cut off
1      CONFIG        leader index, new epoch      [23] GO, [22:15] member map (bit k for      the leader, repeated until
                                                  index k), [14:7] table checksum, [6:0]      every member acknowledged
                                                  ``F[9:3]`` of the activation frame F
2      ACK           own index, epoch in force    [23:19] epoch acknowledged, [18:16]         each member, once a CONFIG
                                                  leader index                                is pending
3      START         own index, epoch 0           [23:20] D, [19:14] N, [11:0] starter        the leader after charging
                                                  nonce tag
4      SKIP          own index, epoch in force    [23:19] global phase                        the leader, for a phase
                                                                                              whose owner is silent
5      CHARGE        own index, epoch in force    [23:19] global phase, [18:1] charge time    the owner of the phase
                                                  in cycles or the absent code
6      LEADER_CLAIM  own index, epoch in force    [23:19] newest epoch used or heard          a follower after three
                                                                                              missed leader heartbeats
7      ANNOUNCE      own index, epoch 0           [23:19] first global phase, [18:16] live    a die that took the token
                                                  count, [15:12] live mask, [11:0] starter
                                                  nonce tag
8      ENUM          own index, epoch 0           [23:20] D, [19:14] N, [11:0] starter        the starter
                                                  nonce tag
9      GRANT         leader index, epoch in       [23:16] joiner ``nonce[7:0]``, [15:13]      the leader, to a joiner
                     force                        granted index, [12:8] first global phase,
                                                  [7:0] frame number rule (enumeration
                                                  specification)
10     JOIN          ``nonce[7:0]``               [23:20] live mask, [19:0] ``nonce[27:8]``   a die joining a running
                                                                                              stack
11     CLAIM         ``nonce[7:0]``               [23:0] ``nonce[31:8]``                      a contender at start-up
12     SHARE         own index, epoch in force    [23:12] die current sum, [11:9] active      every running die, once a
                                                  local phase count, [8:6] live count, [5]    SHARE_INTERVAL, the leader
                                                  timed start                                 at its timed point
13     TABLE         owner index, epoch in force  [23:19] global phase, [18:1] charge time    the leader's sequencer, one
                                                  or the absent code, [0] last entry          frame an entry, in global
                                                                                              order
14     REPORT        own index, epoch             [23:16] table checksum, [15:12] live mask   a joiner once locked
15     ACTIVE        leader index, new epoch      [23:18] active count A (0 for every live    the leader, just ahead of
                                                  phase of the members), [17:0] leader        every CONFIG without GO
                                                  on-time in 10.8 counts
ring   token         starter ``nonce[7:0]``       [23:20] die count, [19:14] phase count,     the starter, then each die
(0)                                               [13:0] ``nonce[21:8]``                      that takes it, on ROUT
=====  ============  ===========================  ==========================================  ===========================

A member takes a CONFIG as pending only once it holds the ACTIVE of the same
leader and epoch. Every die in RUN, and a joiner that holds a grant, writes
every TABLE entry it receives into its charge-time table. The bus protocol
specification gives the order of the frames in a commit, a join and a
re-election.

Register map
------------

Offsets are byte addresses of 32-bit words. Access types are RW (read and
write), RO (read only) and W1C (write one to clear). Every address not in
the table is unmapped.

* A read or write of an unmapped address, including one that is not a
  multiple of 4, completes with ``pslverr`` high and reads 0.
* A write to an RO register completes with ``pslverr`` high and has no
  effect.
* Bits outside the fields of an RW register are reserved. They read 0 and
  ignore writes. Every written field reads back the value written, except
  PERIOD, which is clamped, and the BUS and LOCK fields that a write can
  refuse (below).
* Bits 31:7 of FAULT read 0, and writes to them have no effect.
* A read never changes a register, a fault bit or a counter.

The C header ``sw/kvr_regs.h`` gives every offset, field position, width,
mask, write mask and reset value below.

======  ==============  ======  ============  ===============================
offset  name            access  reset         content
======  ==============  ======  ============  ===============================
0x000   ID              RO      0x4B565201    die identification
0x004   CTRL            RW      0x000000F1    enable and phase enables
0x008   PERIOD          RW      0x00021340    switching period
0x00C   MIN_TIME        RW      0x00000A08    minimum on and off times
0x010   KP              RW      0x00000800    proportional gain
0x014   KI              RW      0x00000040    integral gain
0x018   KD              RW      0x00000400    derivative gain
0x01C   STEP_WINDOW     RW      0x00280028    load-step and release windows
0x020   STEP_CTRL       RW      0x04000800    all-on limit and integrator bump
0x024   SOFTSTART       RW      0x00000010    soft-start step
0x028   SHARE           RW      0x02000404    current share gains
0x02C   SHED            RW      0x00000000    shedding thresholds
0x030   BUS             RW      0x00800418    bus bit time and share interval
0x034   LOCK            RW      0x10082024    frequency lock settings
0x038   LOCK_BIN        RW      0x00080201    interval alignment settings
0x03C   CHARGE          RW      0x00400040    charge-time measurement
0x040   CHARGE_TIME     RW      0x10000400    charge-time settle and timeout
0x044   PROT            RW      0x401803C0    protection limits
0x048   PROT_COUNT      RW      0x00001004    protection counts
0x04C   SHED_DWELL      RW      0x00000100    frames between shed decisions
0x080   STATUS          RO      note 1        die state
0x084   STACK           RO      note 1        stack size, epoch and leader
0x088   FRAME_NUM       RO      note 1        frame number
0x08C   SLOTS           RO      note 1        slots of the local phases
0x090   FAULT           W1C     0x00000000    latched faults
0x094   ONTIME          RO      note 1        voltage loop on-time
0x098   LOCAL_CHARGE0   RO      note 1        charge time of local phase 0
0x09C   LOCAL_CHARGE1   RO      note 1        charge time of local phase 1
0x0A0   LOCAL_CHARGE2   RO      note 1        charge time of local phase 2
0x0A4   LOCAL_CHARGE3   RO      note 1        charge time of local phase 3
0x0A8   EVENTS          RO      0x00000000    loop and link event counters
0x0AC   LOCK_STATUS     RO      note 1        compensator trim, lock, SYNC losses
0x0B0   STACK_EVENTS    RO      0x00000000    stack event counters
======  ==============  ======  ============  ===============================

Note 1: status registers show the live state of the die, which is the reset
state of the unit that drives them while the die is in reset. Fields of a
phase that the build does not have read 0.

Settings
~~~~~~~~

The reset values give an 800 kHz stack with the timing of the link and lock
specifications. Times are cycles of ``clk`` unless a unit is given.

================  =======  ============  ======  ==========================================
register          bits     field         reset   meaning
================  =======  ============  ======  ==========================================
CTRL              0        ENABLE        1       die may join or start a stack
CTRL              7:4      PHASE_EN      0xF     local phase enables
PERIOD            17:0     VALUE         531.25  period in 10.8 counts (800 kHz)
MIN_TIME          7:0      ON            8       minimum on time
MIN_TIME          15:8     OFF           10      minimum off time
KP, KI, KD        15:0     VALUE         note 2  unsigned gain, 2^-12 count per error LSB
STEP_WINDOW       7:0      STEP          40      load-step window, error LSB
STEP_WINDOW       23:16    RELEASE       40      load-release window, error LSB
STEP_CTRL         15:0     LIMIT         2048    longest all-on
STEP_CTRL         31:16    BUMP          0x400   integrator preload after all-on
SOFTSTART         15:0     STEP          16      offset step a sample, 2^-8 error LSB
SHARE             7:0      GAIN          4       share gain
SHARE             15:8     TRIM_GAIN     4       trim gain
SHARE             27:16    TRIM_LIMIT    0x200   trim limit, 1/256 count
SHED              11:0     DROP          0       drop threshold, die current sum LSB
SHED              27:16    ADD           0       add threshold, die current sum LSB
SHED_DWELL        15:0     DWELL         256     frames between shed decisions
BUS               7:0      BIT_CYCLES    24      bus bit time, 4 x LINE_DELAY + 8 or more
BUS               15:8     LINE_DELAY    4       SYNC, DATA and ALERT line delay, cycles (10 ns)
BUS               31:16    SHARE_INT.    128     share interval in 256 cycles (32,768), not 0
LOCK              3:0      LOG2_M        4       M = 16 reference periods, 2 or more
LOCK              7:4      LOSS_COUNT    2       K, missed SYNC edges for loss
LOCK              15:8     CAPTURE       32      SYNC capture half window
LOCK              23:16    SLEW          8       largest period step a frame
LOCK              31:24    SYNC_WIDTH    16      SYNC pulse width
LOCK_BIN          7:0      ZERO          1       zero-error bin
LOCK_BIN          15:8     FALLBACK      2       fallback bin
LOCK_BIN          23:16    BLACKOUT      8       blackout window
CHARGE            9:0      ONTIME        64      charge on-time, counts
CHARGE            24:16    THRESHOLD     64      charge threshold, signed error LSB
CHARGE_TIME       15:0     SETTLE        1024    settle time
CHARGE_TIME       31:16    TIMEOUT       4096    timeout in 16 cycles (65,536)
PROT              9:0      OC            960     OC limit, current code
PROT              20:12    OV            -128    OV limit, signed error LSB
PROT              31:23    UV            128     UV limit, signed error LSB
PROT_COUNT        3:0      OC            4       OC frames in a row that latch
PROT_COUNT        15:8     UV            16      UV samples in a row that latch
================  =======  ============  ======  ==========================================

Note 2: KP 0x800, KI 0x40, KD 0x400.

Every turn-on waits out MIN_TIME.OFF, the all-on of a load step included,
so a remote phase whose pulse ended just before the all-on reached its
channel turns on only MIN_TIME.OFF cycles after that turn-off. The all-on
reaches a remote channel at most 8.25 cycles after the start of the
detecting die's sample cycle, with 1 cycle for the ALERT flop, 4.25 for a
10 ns line, up to 1 for the first synchronizer flop to sample the line, 1
for the second and 1 for the all-on register. The load step therefore
reaches the high side of every phase of the stack within 24 cycles for OFF
up to 15, because 8.25 + 15 = 23.25 cycles, while an OFF of 16 can take
24.25 cycles.

A PERIOD write whose VALUE field is below 283.33 counts (0x11B55, 1.5 MHz)
or above 708.33 counts (0x2C455, 600 kHz) stores the nearer limit. The
limits are compared with the field alone, so reserved bits set in a write
never move the value (a write of 0xFFFDECBF stores 0x1ECBF).

A BUS or LOCK write can be refused field by field. A refused field keeps
the value it had, the other fields of the same write are stored, and the
access completes without ``pslverr``. The rules are compared with the
written fields alone:

* BIT_CYCLES and LINE_DELAY are refused together when BIT_CYCLES is below
  4 x LINE_DELAY + 8. The link specification asks for a first half bit of at
  least twice the line delay plus 3 cycles, and LINE_DELAY is the line delay
  rounded to a whole cycle, so the line can be up to half a cycle longer
  (24 cycles for a 10 ns line at LINE_DELAY 4, 16 for a 5 ns line at 2).
  Both fields are kept, so the pair in the register always meets the rule,
  and a LINE_DELAY above 61 is never stored.
* SHARE_INTERVAL is refused when it is 0. An interval of 0 would send no
  SHARE frames, so there would be no heartbeats, re-election, join or deaf
  rule.
* LOG2_M is refused when it is 0 or 1 (M = 1 or 2). With windows that short
  the compensator's one-LSB steps follow the median of the window count,
  which at 531.25 counts lies up to 64 LSB from the clock rate (lock
  specification, "Limits of this version"). From M = 4 the window holds a
  whole number of the leader's 531, 531, 531 and 532-cycle frames.

Status, faults and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

============  =======  =============  ==============================================
register      bits     field          meaning
============  =======  =============  ==============================================
STATUS        2:0      STATE          die state, as in the enumeration spec
STATUS        6:4      INDEX          die index
STATUS        7        INDEX_VALID    the index is assigned
STATUS        8        LEADER         the die is the starter or timing leader
STATUS        9        LOCKED         frequency lock holds
STATUS        10       FALLBACK       interval alignment in use
STATUS        11       REGULATING     the loop regulates with soft-start done
STATUS        12       ALL_ON         all-on requested
STATUS        13       SKIP           pulses skipped after a load release
STATUS        19:16    LIVE           live local phases
STATUS        23:20    ACTIVE         local phases enabled in the configuration in
                                      force, with an offset in force and not held
                                      off after an unseen full switch. A phase
                                      whose OC fault has latched counts,
                                      tri-stated, until the switch of the commit
                                      that removes it.
STACK         3:0      DIES           D
STACK         9:4      PHASES         N in force
STACK         14:10    EPOCH          configuration epoch in force
STACK         15       PERM_VALID     the slot permutation is valid
STACK         18:16    LEADER         index of the leader in force
STACK         25:20    ACTIVE_COUNT   active count A in force, 0 for no shedding
FRAME_NUM     15:0     VALUE          frame number
SLOTS         8n+4:8n  SLOT           slot of local phase n
FAULT         3:0      OC             OC fault latched, one bit a phase
FAULT         4        OV             overvoltage
FAULT         5        UV             undervoltage
FAULT         6        REMOTE         FAULT frame from another die
ONTIME        17:0     VALUE          loop on-time, 10.8 counts
LOCAL_CH.     17:0     VALUE          charge time of the phase, 0x3FFFF absent,
                                      0 for a phase that was not live at the token
LOCK_STATUS   17:0     TRIM           compensator trim, signed 10.8 counts
LOCK_STATUS   20       LOCKED         frequency lock holds
LOCK_STATUS   21       FALLBACK       interval alignment in use
LOCK_STATUS   31:24    SYNC_LOSSES    SYNC losses, counter
EVENTS        7:0      STEPS          load steps, counter
EVENTS        15:8     RELEASES       load releases, counter
EVENTS        23:16    RETRIES        own frames sent again, counter
EVENTS        31:24    FLAGS          frames discarded, counter
STACK_EVENTS  7:0      COMMITS        configuration switches taken, counter
STACK_EVENTS  15:8     JOINS          GRANT frames seen, counter
STACK_EVENTS  23:16    OC_CUTS        overcurrent cuts, counter
============  =======  =============  ==============================================

FAULT reads the latched bits. Writing a 1 to a bit clears it in the second
cycle after the access, and a 0 leaves it alone. The protection
specification gives the conditions that set each bit. An error sample sets
OV in the cycle of its strobe, so the bit reads 1 from the next cycle. Force low follows
bits 4 and 6 and the UV tri-state follows bit 5, so both end when software
clears their bits.

Every counter is 8 bits wide, counts at most one event a cycle, stops at
255 and returns to 0 only in reset. The register file counts pulses from
these sources:

==============  =============================================================
counter         one count for each
==============  =============================================================
STEPS           load step detected by the voltage loop
RELEASES        load release detected by the voltage loop
RETRIES         own frame that lost arbitration, withdrew a late start or
                failed to read back, and will be sent again
FLAGS           frame discarded by the link (flag counted or frame abandoned)
COMMITS         frame start at which the die switched to a new configuration
                (``enum_cfg_switch_o`` high)
JOINS           GRANT frame delivered by the link, the die's own included, so
                every die counts each grant of the stack once
OC_CUTS         cycle in which an overcurrent cut rises on one or more phases
SYNC_LOSSES     rise of LOCK_STATUS.FALLBACK, which the lock unit enters only
                on SYNC loss
==============  =============================================================

TRIM is 0 in the off and leader modes of the lock unit and is kept through
fallback, except that on a dead SYNC line each timed heartbeat of the leader
can move it (lock specification, "Timed heartbeats"). FALLBACK falls at a
configuration switch or, after a leader reset, at the first frame start
after the die learns of the new leader. In the second case LOCKED stays 0
until the die's first compensator window against the new leader has closed
(the lock specification, Fallback, gives the steps and the turn-on limit of
each). LEADER reads the leader in force on every member, and ACTIVE_COUNT
reads A of the configuration in force. Both come from the enumeration unit.

When settings are taken
~~~~~~~~~~~~~~~~~~~~~~~

A write to a setting reaches its unit in the cycle after the access. The
table below says when the unit acts on it. A field marked "at once" acts on
the new value in the first cycle in which the unit uses it, which can be in
the middle of a frame or pulse.

=========================  ==================================================
field                      taken
=========================  ==================================================
CTRL.ENABLE, PHASE_EN      ENABLE is read in LISTEN only, so clearing it
                           stops a later start or join but not a die in any
                           other state. PHASE_EN enters the live mask only
                           when the die takes the token, becomes the starter
                           or sends its first JOIN.
PERIOD                     at the next frame start
MIN_TIME                   at once, in the next pin decision
KP, KI, KD, STEP_WINDOW,   at the next error sample
STEP_CTRL, SOFTSTART
SHARE                      at the next share computation, and a trim limit
                           at the next frame start
SHED, SHED_DWELL           at the leader's next shed decision (current share
                           specification, "Shedding"); they must be equal on
                           every die, because any die can lead
BUS.BIT_CYCLES,            at once; write them only while CTRL.ENABLE is 0,
LINE_DELAY                 because a change in a frame corrupts it and every
                           die must use the same values. A die with ENABLE 0
                           still sends a FAULT frame when OV sets, and a
                           write during that frame cuts it.
BUS.SHARE_INTERVAL         when the interval already running ends, so the
                           first gap after a write has the old length
LOCK.SYNC_WIDTH            at the next frame start
other LOCK, LOCK_BIN       at once
CHARGE, CHARGE_TIME        at once; write them before the die leaves LISTEN
PROT.OC, OV, UV            at the next sample
PROT_COUNT.OC              at the next frame start
PROT_COUNT.UV              at the next error sample
=========================  ==================================================

Requests that meet
------------------

Where two requests can reach one register, bit, line or unit in the same
cycle, the outcome is fixed as below. "Order is free" means that either
outcome is allowed and nothing depends on it.

Registers and faults
~~~~~~~~~~~~~~~~~~~~

================================================  ==============================================
case                                              outcome
================================================  ==============================================
Two APB transfers                                 Never at once, because APB has one master and
                                                  one transfer at a time.
Software clears a FAULT bit in the cycle that     The set wins and the bit stays set. The clear
protection sets it                                acts in the cycle after the access, so this is
                                                  the cycle in which it is judged.
An OC latch at a frame start meets the clear of   The latch wins, and the phase's count restarts
that phase's bit                                  from 0.
A FAULT bit is cleared while its condition        The next sample or frame that meets the
persists                                          condition sets it again, and a new OV sends a
                                                  new FAULT frame.
A write of 0 to a FAULT bit                       No effect on that bit.
Software clears one FAULT bit in the cycle that   Each bit takes its own request. The cleared
protection sets another                           bit clears and the other sets.
A read of a status, FAULT or counter register     The read returns the value before the clock
in the cycle that the value changes               edge that completes the access. A count made in
                                                  that cycle shows in the next read.
Two events of one counter in one cycle            Counted once. Only OC_CUTS has several sources
                                                  (one a phase).
An event at a count of 255                        The count stays at 255.
A counter event or a fault condition while the    Reset wins. Counters and fault bits are 0 from
die is in reset                                   the assertion of reset, and count or latch
                                                  only from the first cycle in which the die is
                                                  out of reset.
A write to a setting in a cycle in which a unit   The unit uses the old value in that cycle and
reads it                                          the new one from the next.
A transfer held across reset, or started in the   The units leave reset at the second rising
first cycle after reset                           clock edge at which ``rst_n`` is high, and
                                                  ``pready`` can first be high in the cycle
                                                  after the third. That cycle is the first out
                                                  of reset for APB: a held transfer completes
                                                  in it, with no wait state, and a write takes
                                                  effect.
================================================  ==============================================

Protection and the channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================  ==============================================
case                                              outcome
================================================  ==============================================
Local OV and a remote FAULT frame in one cycle    Both bits 4 and 6 are set.
OV sets again while a FAULT frame is pending      No second frame is sent.
OV is cleared while its FAULT frame is pending    The frame is still sent, and the request holds
                                                  until the link reports it done.
The die's own FAULT frame is delivered            It sets no remote bit (``rx_own`` marks it).
Several requests on one channel                   One wins, in the DPWM order: tri-state (UV,
                                                  phase fault, not live), force low (OV or
                                                  remote FAULT, skip, discharge), force on (load
                                                  step), charge, switching.
UV and OV latched together                        Tri-state wins, so the die's phases are off.
An OC cut during force on or a switching pulse    The high side goes off once the minimum on time
                                                  has passed. Force on stays off until the next
                                                  frame start.
A load step with a phase shed or a phase          A shed phase takes the force on if it is live,
faulted                                           present and not latched faulted. A faulted
                                                  phase stays tri-stated.
================================================  ==============================================

Lines and frames
~~~~~~~~~~~~~~~~

================================================  ==============================================
case                                              outcome
================================================  ==============================================
Two dies start frames together                    Bitwise arbitration on DATA, lowest type, then
                                                  id, then payload wins, and the loser retries
                                                  when the bus is next idle (link specification,
                                                  "Arbitration"). FAULT, type 0, beats every
                                                  other frame.
A die starts a frame after another die's start    It withdraws in the first 2 cycles and
bit has reached its pin                           retries, even if its own frame would have won.
Two units of one die request a frame in one       The link serves them in the order
cycle                                             protection, enumeration, current share,
                                                  sequencer. The others wait for the next idle bus.
A unit withdraws its request as another frame     The link specification, "Transmit ports",
is delivered                                      gives the outcome by the time of the drop.
A frame is received in the cycle a timer of the   The timer does not fire in that cycle.
enumeration unit expires
Several dies pull SYNC or ALERT                   The line is low while any die pulls it. Dies in
                                                  fallback pull SYNC together on purpose.
Two LEADER_CLAIM frames                           Arbitration orders them on DATA. A candidate
                                                  that hears a lower claim follows it, and one
                                                  that hears a higher claim sends its own again.
A CONFIG from a lower index reaches a leader or   The die follows that leader and withdraws its
candidate                                         own CONFIG, GO and TABLE requests.
A CONFIG arrives while the die holds a GO         It is not taken until the F of the GO has
                                                  passed.
A CONFIG arrives without the ACTIVE of its        It is not taken as pending until that ACTIVE
leader and epoch                                  is held. The leader repeats both.
A shed request while a commit is busy             Enumeration ignores it, and the current share
                                                  unit asks again later.
An all-on ends while a drop commit is pending     Every die switches to the full set, at the
                                                  frame start after the leader's mark or at the
                                                  end of its wait for the mark, whichever order
                                                  F, the frame starts and the end of the all-on
                                                  take at each die. The drop is overridden: every
                                                  die takes its epoch at F with the full set. The
                                                  leader then commits the full set again.
A JOIN arrives during a commit that still         The leader replaces the commit with a new
counts the joiner                                 epoch.
A configuration switch while the die is in        The lock unit leaves fallback at the switch
fallback                                          frame start and sends no SYNC pulse there.
A frame align and the last cycle of a frame       The align closes the frame, and the frame start
                                                  follows in the next cycle.
A lock adjustment in the last cycle of a frame    It is added to the next frame.
================================================  ==============================================

Verification
------------

``tb_regs`` checks every register against a reference map typed from the
tables above: reset values, read-back through the write masks, the PERIOD
clamp on the field with and without reserved bits, ``pslverr`` on unmapped
addresses and on writes to RO registers, the FAULT clear pulse with the
FAULT bits set in the same cycle, status reads, the counters against a model
of their sources (counting, saturation, events during reset and reset),
transfers held across a reset, a transfer abandoned in reset, a transfer in
the first cycle after reset and 3,000 random transfers with event pulses and
resets among them. ``kvr_apb_checker`` is bound to the register file and
checks the APB3 handshake, read data outside a read and wait states out of
reset. ``check_regs_header.py`` checks the software header against the
register map include, and the map for word-aligned distinct offsets, fields
that do not overlap and write masks that equal the union of the fields.

At the pins of one die, ``tb_die`` takes offsets, masks and reset values
from the software header and checks:

* every register's reset value and access type, every unmapped word and
  every unaligned address (``tb_die_registers``);
* no ``pready`` in reset (bound pin checker) nor up to the first edge after
  the release, every output known after reset, and an access held across
  the release or set up in the first cycle out of reset after every reset;
* FAULT in LISTEN with ENABLE low (``tb_die_fault_listen``): an OV sample
  sets bit 4 and sends a FAULT frame with id 0, a write of 0, a read or a
  write of reserved bits changes nothing, a remote frame sets bit 6 beside
  bit 4, each bit clears alone, a W1C write whose clear acts one cycle
  before, in and after the cycle of an OV sample leaves the bit set, set and
  clear, a persisting OV sets the bit again with a new frame, and a reset in
  that frame clears the bits and drops the frame;
* OC latched in soft-start after OC_COUNT frames, STACK_EVENTS.OC_CUTS
  counting every pulse cut, a second read giving the same counts, and the
  counters at 0 after a reset there (``tb_die_oc_softstart``);
* PROT.OV at a written limit, PROT_COUNT.UV and PROT_COUNT.OC at written
  counts, and the SHARE frame spacing at the reset and a written
  BUS.SHARE_INTERVAL (``tb_die_prot_settings``).

The set-against-clear cases of the OC, UV and remote bits, and a clear of
one bit beside the set of another, are tested in ``tb_prot``. The rows above
that belong to other units (frame arbitration, commits, the channel order,
when a unit takes a setting) are tested, where they are, by those units'
tests and not by these unit tests. The STACK leader and active count fields
and the JOINS counter are not tested at die level, and neither are the
settings that act only in a stack or on the lock and charge timing (SHARE,
SHED, SHED_DWELL, BUS.BIT_CYCLES and LINE_DELAY, LOCK other than SYNC_WIDTH,
LOCK_BIN and CHARGE_TIME).
