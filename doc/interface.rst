Die interface
=============

A Keynsham-VR die has one clock, one reset, an APB3 register port, the power
stage and ADC pins of its phases, three open-drain lines shared by every die
of the stack and a ring input and output. Everything the die does is seen at
these pins and in the registers below. ``P`` is ``PHASES_PER_DIE`` (1 to 4).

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

* APB runs on ``clk`` with no wait states. ``pready`` is high in every
  access phase (``psel`` and ``penable`` high) and low everywhere else, and
  ``prdata`` and ``pslverr`` are valid while ``pready`` is high. ``prdata``
  is 0 outside a read access. A write takes effect at the clock edge that
  completes the access.
* ``isense_valid_i`` and ``verr_valid_i`` are one-cycle strobes synchronous
  to ``clk``, and the data is sampled with its strobe. A current sample is
  expected every 32 cycles per phase and an error sample every 16 cycles.
  The current code 1023 means the stage reports itself absent or faulted.
* DATA, SYNC, ALERT and RIN are asynchronous. Each enters through a two-flop
  synchronizer, so a die sees a line change 2 to 3 cycles after it reaches
  the pin, plus the line delay. The pull outputs come from flops, and a line
  is low whenever any die pulls it.
* ``pwm_o`` codes are 00 tri-state, 01 low side on and 10 high side on. The
  code 11 is never driven. The pins come from flops, and every pin obeys the
  minimum on and off times of MIN_TIME.
* Bus frames on DATA, their bit coding, arbitration, error flags and frame
  types are given in the link specification, sections "Bit coding",
  "Frame", "Arbitration", "Receiver" and "Frame types". Ring frames on
  RIN and ROUT are in its section "Ring".

Reset
-----

``rst_n`` resets the whole die. Its assertion acts at once and its release
is synchronized to ``clk``, so the die leaves reset 2 cycles after the
release edge. While in reset the die:

* releases DATA, SYNC and ALERT and drives every ``pwm_o`` to tri-state;
* drives ROUT high;
* holds ``pready`` low, so no APB transfer completes, and no write takes
  effect;
* returns every register to the reset value in the tables below and clears
  every fault bit.

A transfer whose access phase is held across the reset completes in the
first cycle in which the register file is out of reset, with the register
values of that cycle. A master may also abandon a transfer while the die is
in reset. An access whose setup phase falls in the first cycle after reset
completes with no wait state. The reset of one die leaves the rest of the
stack running, and the die rejoins it as the enumeration specification
describes.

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
  ignore writes. Every written field reads back the value written.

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
0x080   STATUS          RO      note 1        die state
0x084   STACK           RO      note 1        stack size and epoch
0x088   FRAME_NUM       RO      note 1        frame number
0x08C   SLOTS           RO      note 1        slots of the local phases
0x090   FAULT           W1C     0x00000000    latched faults
0x094   ONTIME          RO      note 1        voltage loop on-time
0x098   LOCAL_CHARGE0   RO      note 1        charge time of local phase 0
0x09C   LOCAL_CHARGE1   RO      note 1        charge time of local phase 1
0x0A0   LOCAL_CHARGE2   RO      note 1        charge time of local phase 2
0x0A4   LOCAL_CHARGE3   RO      note 1        charge time of local phase 3
0x0A8   EVENTS          RO      note 1        event counters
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
BUS               7:0      BIT_CYCLES    24      bus bit time
BUS               15:8     LINE_DELAY    4       SYNC line delay, cycles (10 ns)
BUS               31:16    SHARE_INT.    128     share interval in 256 cycles (32,768)
LOCK              3:0      LOG2_M        4       M = 16 reference periods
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

A PERIOD write below 283.33 counts (0x11B55, 1.5 MHz) or above 708.33
counts (0x2C455, 600 kHz) stores the nearer limit.

Status and faults
~~~~~~~~~~~~~~~~~

=========  =======  =============  =========================================
register   bits     field          meaning
=========  =======  =============  =========================================
STATUS     2:0      STATE          die state, as in the enumeration spec
STATUS     6:4      INDEX          die index
STATUS     7        INDEX_VALID    the index is assigned
STATUS     8        LEADER         the die is the timing leader
STATUS     9        LOCKED         frequency lock holds
STATUS     10       FALLBACK       interval alignment in use
STATUS     11       REGULATING     the loop regulates with soft-start done
STATUS     12       ALL_ON         all-on requested
STATUS     13       SKIP           pulses skipped after a load release
STATUS     19:16    LIVE           live local phases
STATUS     23:20    ACTIVE         switching local phases
STACK      3:0      DIES           D
STACK      9:4      PHASES         N
STACK      14:10    EPOCH          configuration epoch
STACK      15       PERM_VALID     the slot permutation is valid
FRAME_NUM  15:0     VALUE          frame number
SLOTS      8n+4:8n  SLOT           slot of local phase n
FAULT      3:0      OC             OC fault latched, one bit a phase
FAULT      4        OV             overvoltage
FAULT      5        UV             undervoltage
FAULT      6        REMOTE         FAULT frame from another die
ONTIME     17:0     VALUE          loop on-time, 10.8 counts
LOCAL_CH.  17:0     VALUE          charge time of the phase, 0x3FFFF absent
EVENTS     7:0      STEPS          load steps, saturating
EVENTS     15:8     RELEASES       load releases, saturating
EVENTS     23:16    RETRIES        frames retried, saturating
EVENTS     31:24    FLAGS          error flags seen, saturating
=========  =======  =============  =========================================

FAULT reads the latched bits. Writing a 1 to a bit clears it in the second
cycle after the access, and a 0 leaves it alone. The protection
specification gives the conditions that set each bit. Force low follows
bits 4 and 6 and the UV tri-state follows bit 5, so both end when software
clears their bits.

Requests that meet
------------------

================================================  ==============================================
case                                              outcome
================================================  ==============================================
Software clears a FAULT bit in the cycle          The set wins, and the bit stays set.
that hardware sets it
A FAULT bit is cleared while its condition        The next sample or frame that meets the
persists                                          condition sets it again.
Two APB transfers                                 Never at once, because APB has one master
                                                  and one transfer at a time.
A read of a status or FAULT register in the       The read returns the value of the cycle in
cycle that it changes                             which the access phase completes.
Local OV and a remote FAULT frame in one cycle    Both bits 4 and 6 are set.
OV sets again while a FAULT frame is pending      No second frame is sent.
Two dies start frames together                    Bitwise arbitration on DATA, lowest type then
                                                  lowest id wins, and the loser retries (link
                                                  specification, "Arbitration").
Protection and another unit request a frame       Link port 0 (protection) is served first.
in one cycle
================================================  ==============================================

A write to a setting reaches its unit in the cycle after the access. The
table below says when the unit acts on it. A field marked "at once" acts on
the new value in the first cycle in which the unit uses it, which can be in
the middle of a frame or pulse.

=========================  ==================================================
field                      taken
=========================  ==================================================
CTRL.ENABLE, PHASE_EN      at once, the stack takes a live-set change through
                           enumeration
PERIOD                     at the next frame start
MIN_TIME                   at once, in the next pin decision
KP, KI, KD, STEP_WINDOW,   at the next error sample
STEP_CTRL, SOFTSTART
SHARE                      at the next share computation, and a trim limit
                           at the next frame start
SHED                       no effect, shedding is not built yet
BUS.BIT_CYCLES,            at once; write them only while CTRL.ENABLE is 0,
LINE_DELAY                 because a change in a frame corrupts it and every
                           die must use the same values
BUS.SHARE_INTERVAL         at once
LOCK.SYNC_WIDTH            at the next frame start
other LOCK, LOCK_BIN       at once
CHARGE, CHARGE_TIME        at once; write them before the die leaves LISTEN
PROT.OC, OV, UV            at the next sample
PROT_COUNT.OC              at the next frame start
PROT_COUNT.UV              at the next error sample
=========================  ==================================================

Verification
------------

``tb_regs`` checks every register against a reference map typed from the
tables above: reset values, read-back through the write masks, the PERIOD
clamp, ``pslverr`` on unmapped addresses and on writes to RO registers, the
FAULT clear pulse, status reads, transfers held across a reset, a transfer
abandoned in reset, a transfer in the first cycle after reset and 3,000
random transfers with resets among them. ``kvr_apb_checker`` is bound to
the register file and checks the APB3 handshake. ``check_regs_header.py``
checks the software header against the register map include. The die-level
rules above that belong to other units (frame arbitration, when a unit
takes a setting) are not tested by these unit tests.
