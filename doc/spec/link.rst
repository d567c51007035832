Link and frames
===============

The link (``kvr_link``) carries every frame on the DATA line and the
enumeration token on the ring. Both use one Manchester coder.

Bit coding
----------

A bit lasts ``BIT_CYCLES`` clocks (register BUS, default 24). The bit value
is driven in the first half and its inverse in the second half, so a 0 is
low then high and a 1 is high then low. Low is dominant on the wired-AND
line. With an odd ``BIT_CYCLES`` the first half is the shorter one. The idle
line is high. The first half (``BIT_CYCLES/2`` rounded down) must be at least
twice the line delay in cycles plus 3, so ``BIT_CYCLES`` must be at least 24
for a 10 ns line at 425 MHz. The reason is given under arbitration.

Frame
-----

=========  ======  ===============================================
field      bits    content
=========  ======  ===============================================
start      1       0
type       4       frame type, most significant bit first
id         8       index and epoch, or the low nonce byte
payload    24      bit 23 first
CRC        8       CRC-8, polynomial 0x07, initial value 0xFF, over
                   type, id and payload, most significant bit first
error      2       bit times, recessive unless a flag is driven
end        1       bit time, recessive
=========  ======  ===============================================

A frame is 48 bit times, 1,152 cycles at the default bit time. The id field
is ``{index[2:0], epoch[4:0]}`` for a die with an index. CLAIM and JOIN carry
``nonce[7:0]`` in the id field and ``nonce[31:8]`` in the payload.

Arbitration
-----------

A transmitter compares the line with its own value at the last cycle of the
first half of every bit from the type field through the payload. At the first
bit at which it sent a 1 and reads a 0 it stops driving at once, before the
second half of that bit, and becomes a receiver of the frame. The frame with
the lowest type, then the lowest id, then the lowest payload wins. Two dies
never send identical frames because indices and nonces differ. A loser
retries when the bus is next idle.

Start skew
~~~~~~~~~~

A die starts a frame only when its receiver reports an idle bus and the
synchronized line is high, so a die that already sees another start bit
never starts. Dies can still start up to the line delay plus 2 cycles apart,
because a start bit needs the line delay to reach another die and 2 more
cycles to pass its synchronizer. We sort the later dies by what they see in
the first 2 cycles of their own start bit, before their own pull can return
through the synchronizer.

* A die that reads a low line in either cycle started after another start
  bit had reached its pin. It stops driving at once, counts as a loser of
  arbitration and retries when the bus is next idle. Its pull lasts at most 2
  cycles and falls inside the other start bit's first half at every die, or
  delays that bit's mid-bit rise by at most a cycle, which the receivers
  tolerate.
* Every other die started less than the line delay after the first, and
  arbitrates.

Take two contenders that start ``S`` cycles apart, where ``D`` is the
largest delay from one die's pin to another's, in cycles. The later one's first half reaches the earlier one's pin
``S + D`` cycles into the bit. The compare reads the line through the
synchronizer, so it sees the pin as it was 2 cycles before the second half
starts, and a synchronizer that resolves late costs one more cycle. Because
``S`` stays below ``D``, the first half must be at least ``2D + 3`` cycles,
which also covers the drift of less than half a cycle at 400 ppm over the
arbitration field. A first half that is too short makes the earlier die read
the later die's previous second half, so both frames are destroyed, flagged
and retried.

With this minimum every start skew up to the line delay plus 2 cycles is
covered. A bit time of twice the line delay plus 8 cycles (a first half of
``D + 4``) covers a start skew of only 1 cycle, or 1.75 cycles at 18 cycles
a bit on a 10 ns line. That is enough for dies that all wait for the same
frame end, but not for a request that arrives while the bus is idle.

The die whose own frame was delivered last waits one bit time more (4 bit
times of recessive line) before it starts again. It sees its own frame end
first, and would otherwise start a line delay ahead of the others.

Receiver
--------

The receiver hard synchronizes on the falling edge of the start bit when the
line has been high for at least 2 bit times. It samples each bit 2 cycles
before the middle of the bit (``BIT_CYCLES/2 - 2`` cycles after the bit
start) and resynchronizes on every falling mid-bit transition, wherever it
falls after the sample point. A loser of arbitration was timed on its own
start, and the first falling mid-bit of the winner moves it over. Rising
transitions are checked but not used for timing, because during arbitration
a rise comes from the last die to release and lags by up to the line delay.
This tolerates a line delay of up to ``(BIT_CYCLES - 8)/2`` cycles, and a
frame drifts by less than half a cycle at 400 ppm.

A bit with no mid-bit transition before its end is a code violation. A start
bit that reads high is a glitch, and a start bit without a rise is not a
frame (it is a flag or a stuck line). The receiver drops both silently and
waits for the next start.

* A die that sees a code violation or a CRC error drives an error flag, which
  is the line held low for the two bit times of the error window, timed by
  its own receiver.
* A flag counts only when the line is low for a whole bit time
  (``BIT_CYCLES`` samples in a row) within the window. A die that counts a
  flag and is not flagging itself pulls the line for the rest of its window.
* A flagged frame is discarded by every die, and its sender retries.
* A frame is delivered (``rx_valid_o``) at the end of its error window when
  no flag counted, unless it is a probe (see Own frames read back). The
  sender's own frame is delivered to the sender too, with ``rx_own_o`` high,
  and the sender's ``tx_done_o`` pulses in the same cycle for the request
  port it came from.

A flag starts on the line within twice the line delay plus 3 cycles of the
window start at every die, so every die counts it when ``BIT_CYCLES`` is at
least twice the line delay plus 4.

Glitches in the window
~~~~~~~~~~~~~~~~~~~~~~

A die counts a flag at its ``BIT_CYCLES``-th low window sample in a row and
pulls from 2 cycles later to the end of its window. Its pull reaches another
die a line delay later. It makes that die count only if the line there is
still low when it arrives, so that the glitch and the pull form one run. The
pull alone never fills a bit time of another die's window, because the window
is only two bit times long. A glitch therefore has the same outcome at every
die, except when it gives some dies a whole bit time of low samples and not
others, and ends before their pulls arrive. These are the cases:

* A glitch on the line whose part inside the windows is between
  ``BIT_CYCLES - 1`` and ``BIT_CYCLES`` cycles long, anywhere in the window.
  Dies sample it at different clock phases, so some count one sample fewer.
* A glitch on the line across the start of the window. The sender's window
  starts a line delay before the others', so the sender can count a glitch
  whose part inside the others' windows is too short. The sender alone
  discards and sends the frame again, and the others receive it twice.
* A glitch on the line across the end of the window that starts between
  ``BIT_CYCLES`` cycles and ``BIT_CYCLES`` plus the line delay before the
  other dies' windows end. Those dies discard, and the sender, whose window
  has ended, delivers its own frame and reports it done.
* A glitch of at least ``BIT_CYCLES`` cycles at one die's pin only. That die
  alone discards.

Any other glitch is ignored by every die or counted by every die. A glitch
shorter than ``BIT_CYCLES - 1`` cycles is always ignored. The protocol does
not rely on all-or-none delivery. A frame lost at some receivers is covered by
the acknowledged commit, which repeats CONFIG until every member has
acknowledged and leaves a die without GO tri-stated at the activation frame.
A frame delivered and then sent again by its sender is a case the protocol
models allow.

A frame in which the line stays high for 2 bit times has lost its sender,
for example to a reset. Every die abandons it at once, with no flag, and
counts it as discarded.

Start stamp
~~~~~~~~~~~

The lock unit times the leader's timed SHARE by its start bit (lock
specification, "Timed heartbeats"). For this the receiver keeps a second
count of recessive cycles, which restarts only at a low line and stops at 7
bit times, and reports two things with every hard synchronization on a start
fall:

* ``link_rx_sync_o`` is high for one cycle in the cycle after the receiver
  saw the fall, that is 3 to 4 cycles after the fall reached the pin, plus
  the line delay. It comes for every fall that the receiver synchronizes on,
  including a glitch that it drops later, so the last stamp before a
  delivery always belongs to the delivered frame.
* ``link_rx_quiet_o``, valid in the same cycle, is high when the line had
  been recessive for at least 6 bit times before the fall.

A frame that waited for the bus starts at most 4 bit times after the error
window of the frame before it began, plus the line delay and a few cycles,
so it never carries the quiet flag. ``link_bus_clear_o`` is high while the
line has been recessive for at least 7 bit times. The leader uses it to
decide that its SHARE will start in the cycle after its request, because the
bus is idle and no own frame is pending on it. The 1 bit time between the two
thresholds covers the line delay and the request latency.
Own frames read back
~~~~~~~~~~~~~~~~~~~~

The transmitter keeps a copy of the type, id and payload of the frame it
starts. The frame is read back when the die's own receiver delivers it, the
transmitter drove it to the end without losing arbitration or withdrawing a
late start, and the delivered type, id and payload equal the copy. Only a
frame read back is delivered with ``rx_own_o`` high, and only such a frame
pulses ``tx_done_o``. A die hears the line while its own frames are read
back.

Every other end of an own frame falls in one of two groups.

* Lost arbitration or a withdrawn late start says nothing about the die's
  own line, because the die has just read another die's frame. The frame is
  retried.
* A failed read-back is an own frame that was discarded (a flag counted, or
  the frame abandoned), whose start bit its own receiver never confirmed, or
  that was delivered with other contents than the copy. The delivered frame
  is passed on with ``rx_own_o`` low, as another die's frame, and
  ``link_own_fail_o`` pulses. The frame is retried like any other.

A die whose pull does not reach the line reads only recessive bits where it
sent a 0, so its frames fail to read back whether or not its receiver works.
A die whose receiver is cut off never confirms its own start bit. A frame
destroyed by a flag or a collision counts as a failed read-back at the
sender even when the cause lies elsewhere, so a single failure means little.
The enumeration unit acts only on two ``SHARE_INTERVAL`` without a read-back.

A die whose receiver never left its hunt for a start fall while its own
frame was on the line treats its receiver as cut off. Such a receiver
reports an idle bus as soon as the frame ends, so an immediate retry would
hold the line for good. ``link_retry_event_o`` pulses when the frame ends,
and the die then starts none of its ports' frames until its receiver
synchronizes on a start fall, of any die's frame or of its own probe.

While it waits, the die sends probes. A probe is a FAULT frame with id 0
and payload 0xF00000 (fault code 15), the same at every die. It arbitrates
and is flagged like any frame and drives the bus state outputs as any frame
on the line does. No die delivers a probe, the sender included, so
``rx_valid_o`` stays low for it. A probe is therefore no heartbeat, no
read-back, no frame of another die, no remote fault and no frame for the
own-index rule. It pulses no ``tx_done_o``, ``link_retry_event_o`` or
``link_own_fail_o``. Fault code 15 is kept for the probe, and no unit
requests it.

The wait for each probe runs from the end of the last bit of the die's last
frame, which is the frame that found the receiver cut off or the last
probe. It ends at the first of these two points, but never before 256 bit
times:

* a quarter interval (``SHARE_INTERVAL`` x 64 cycles), when the die is in
  RUN (``enum_run_i``) and ``SHARE_INTERVAL`` is not 0,
* 16,384 bit times.

The probe starts at the next free bus, at most 4 cycles after the wait
ends. A probe whose start fall the die's receiver synchronizes on ends the
wait, and the held frame starts at the next free bus. A probe that is read
back counts as an own frame delivered last, so that bus is free 4 bit times
after the probe's error window began. A probe that the receiver never
synchronized on starts the next wait. The link takes ``SHARE_INTERVAL``
from the register at once, so a write also changes a wait that is running.

When the protection port holds a request at the end of a wait, its FAULT
frame goes out in place of the probe, so that an overvoltage still reaches
the other dies. It is an ordinary port frame, delivered to the others and
retried after a failed read-back like any other, and the next wait follows
it in the same way.

At the reset values the quarter interval is 8,192 cycles and the floor of
256 bit times is 6,144 cycles, so probes in RUN start 9,275 cycles apart
(45 bit times of frame, the wait and 3 cycles to the start). The quarter
interval rules for ``SHARE_INTERVAL`` from 4 x ``BIT_CYCLES`` to 256 x
``BIT_CYCLES``. The floor keeps a die that cannot hear, whose probes start
over other dies' frames, off the line most of the time at small
``SHARE_INTERVAL`` values.

Before RUN the wait is always 16,384 bit times (393,216 cycles at the reset
bit time). The start-up timers of the enumeration unit (listen window,
follow timeout and ring timeout) restart at every frame on the line, probes
included. With probes a quarter interval apart, a die whose input reads
high from power-up would keep those timers of every other die from
expiring, and no die would reach RUN. The long wait lets them expire
between probes, so the other dies start without it.

* A die whose input reads high sends one frame, which the others receive,
  and then only probes. Nobody hears from it again, so the leader drops it
  after four missed ticks and later commits complete without it. A cut
  leader's probes are not leader frames, so the followers claim as usual.
  Its own frames never read back, so the enumeration unit makes it deaf
  after two intervals.
* When every die's input is cut at once, each die that sends into the cut
  waits. Once the line returns, the first probe of any die ends every
  wait, because every receiver synchronizes on its start fall, and the
  held frames follow at the next free bus and read back one after the
  other. The first probe comes within a frame and a wait of the return
  (9,275 cycles at the reset values), and at eight dies the last held
  frame reads back up to about 0.6 interval after the return at
  ``SHARE_INTERVAL`` 128 (0.3 at 1,024). A cut of up to half an interval
  therefore leaves no die deaf at those values. Probes that start within
  the start skew are one frame on the line, read back by each of their
  senders.
* The floor has a cost at short intervals. A common cut that covers a
  follower's SHARE start and ends before that follower's first probe makes
  it deaf when 353 bit times exceed an interval, which is
  ``SHARE_INTERVAL`` 33 or less at ``BIT_CYCLES`` 24 and 22 or less at 16.
  These values lie below the heartbeat bound of the enumeration
  specification (Heartbeat timing, ``SHARE_INTERVAL`` at least 110 at
  eight dies) from three dies on. A two-die stack at ``SHARE_INTERVAL``
  from 24 to 33 (``BIT_CYCLES`` 24) lies inside that bound and can see
  such a follower go deaf.
* A die that was dropped and cannot hear sends only probes, which carry no
  index, so a die that the leader grants its old index is never sent to
  JOIN by the own-index rule while the fault lasts. When the input returns,
  the held frame goes out once under the old index, and the own-index rule
  then sends that die and the die that now holds the index to JOIN once.
* A die whose pull does not reach the line never hears its own start bit
  either. It sends probes, which nobody sees, and one held frame after each
  frame of another die.
* After a lost arbitration, a withdrawn late start, a flagged frame or a
  frame delivered with other contents, the receiver has taken part in the
  frame, so the die retries when the bus is next idle. A die whose input is
  held low never sees an idle bus and never starts.

Two dies that send the same type and id arbitrate on the payload, so the
one with the higher payload withdraws at the first payload bit that differs
and receives the other's frame. Identical frames started within the start
skew are one frame on the line, delivered to both as their own.

Idle
----

The bus is idle once the line has been high for 3 bit times. The count
restarts at the start of every error window, so the bus is idle exactly one
bit time after a clean frame is delivered, and later after a flag. A
requester that drops its request when it sees ``rx_valid_o`` is therefore
always in time to keep its own frame off the bus. A die that leaves reset,
or that starts listening in the middle of a frame, waits for an idle bus
before it may receive, send or flag. A start fall that follows exactly 3 bit
times of recessive line is received, on the ring as on the DATA line.

Transmit ports
--------------

The link has four request ports (protection, enumeration, sequencer,
current share). They are served in the order protection, enumeration,
current share, sequencer, and the frame of the first requesting port in
that order is taken when the frame starts. The share port goes ahead of the
sequencer because a leader that streams TABLE frames to a joining die must
still send its heartbeat once an interval. The request is held until
``tx_done_o`` pulses for its port. The frame must not change while it is
held. Losing arbitration and error flags cause retries inside the link.

A requester may withdraw by dropping its request. Dropped before its frame
starts, the frame is never sent. Dropped while its frame is on the line, the
frame is finished and may still be delivered to every die (with
``rx_own_o`` at the sender), but ``tx_done_o`` does not pulse and the frame is
never retried. A new request raised on the same port waits for the next
start.

========================  ============================================
port                      meaning
========================  ============================================
``link_bus_idle_o``       the line has been high for 3 bit times
``link_bus_active_o``     pulse when a start bit is confirmed
``link_retry_event_o``    pulse when the own frame lost arbitration,
                          withdrew a late start or failed to read back,
                          and will be sent again
``link_flag_event_o``     pulse when a frame is discarded (flag counted
                          or frame abandoned)
``link_bus_clear_o``      the line has been high for 7 bit times
``link_rx_sync_o``        pulse one cycle after a start fall the
                          receiver synchronized on
``link_rx_quiet_o``       with ``link_rx_sync_o``, the line had been
                          high for 6 bit times before the fall
``link_own_fail_o``       pulse when an own frame fails to read back
``share_interval_i``      ``SHARE_INTERVAL`` field of register BUS,
                          units of 256 cycles, for the probe wait
``enum_run_i``            the die is in RUN, for the probe wait
========================  ============================================

Ring
----

The ring port uses the same coder point to point, with no arbitration and no
error flag. The receiver drops a ring frame at its first code violation or
when its CRC fails, and delivers a good frame at the end of its (recessive)
error window. The only ring frame is the token (type 0), which carries the
starter's ``nonce[7:0]`` in the id field and ``{die count, phase count,
nonce[21:8]}`` in the payload. Frames of other types are dropped.

While ``ring_toggle_i`` is high and no token is requested or being sent, ROUT
toggles every 64 cycles, so the next die can measure its clock against ours.
A token request stops the toggle, and the token starts once ROUT has been
high for 3 bit times, so the next die is ready to receive it.
``ring_tx_done_o`` pulses when the last CRC bit has been sent. ROUT is high
in reset and when idle.

Frame types
-----------

The lowest type wins arbitration.

====  ============  ==============================================
type  name          payload
====  ============  ==============================================
0     FAULT         [23:20] fault code (1 is overvoltage, 15 is the
                    probe, never delivered)
1     CONFIG        configuration commit, defined with the stack
2     ACK           configuration acknowledgement, defined with the stack
3     START         [23:20] D, [19:14] N, [11:0] starter nonce tag
4     SKIP          [23:19] global phase
5     CHARGE        [23:19] global phase, [18:1] charge time
6     LEADER_CLAIM  leadership claim, defined with the stack
7     ANNOUNCE      [23:19] first global phase, [18:16] live count,
                    [15:12] live mask, [11:0] starter nonce tag
8     ENUM          [23:20] D, [19:14] N, [11:0] starter nonce tag
9     GRANT         join grant, defined with the stack
10    JOIN          nonce, as CLAIM
11    CLAIM         nonce[31:8]
12    SHARE         [23:12] die current sum, [11:9] active count,
                    [8:6] live count, [5] timed start
13    TABLE         charge-time table transfer, defined with the stack
14    REPORT        die report, defined with the stack
====  ============  ==============================================

The starter nonce tag is ``nonce[11:0]`` of the starter that the sender
follows. ENUM carries no die map, because the map is implied by D. The charge
time 0x3FFFF is the absent code. Unused payload bits are zero.
