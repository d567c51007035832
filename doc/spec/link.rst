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
line is high. Half a bit must exceed the line delay plus the synchronizer and
the start skew, so ``BIT_CYCLES`` must be at least twice the line delay in
cycles plus 8 (18 for a 10 ns line at 425 MHz).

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

A transmitter compares the line with its own value in the first half of every
bit from the type field through the payload. At the first bit at which it
sent a 1 and sees a 0 it stops driving at once, before the second half of
that bit, and becomes a receiver of the frame. The frame with the lowest
type, then the lowest id, then the lowest payload wins, and two dies never
send identical frames because indices and nonces differ. A loser retries when
the bus is next idle.

Receiver
--------

The receiver hard synchronizes on the falling edge of the start bit and
resynchronizes on every mid-bit transition. It samples each bit in the middle
of the first half. A missing mid-bit transition is a code violation.

* A die that sees a code violation or a CRC error drives an error flag, which
  is the line held low for the two bit times of the error window.
* A flag counts only when the line is low for a whole bit time within the
  window. A die that sees a flag drives one too, so a short glitch is ignored
  by every die and a real flag reaches every die.
* A flagged frame is discarded by every die, and its sender retries.
* A frame is delivered (``rx_valid_o``) at the end of its error window when
  no flag counted. The sender's own frame is delivered to the sender too,
  with ``rx_own_o`` high, and the sender's ``tx_done_o`` pulses for the
  request port it came from.

The bus is idle once the line has been high for 3 bit times. A die that
leaves reset, or that starts listening in the middle of a frame, waits for an
idle bus before it may send or flag.

Transmit ports
--------------

The link has four request ports (protection, enumeration, sequencer,
current share), served lowest first. A request is held with its frame until
``tx_done_o`` pulses for its port, and the frame must not change while it is
held. Losing arbitration and error flags cause retries inside the link.

Ring
----

The ring port uses the same coder point to point, with no arbitration and no
error flag. A ring frame whose CRC fails is dropped. The only ring frame is
the token (type 0), which carries the starter's ``nonce[7:0]`` in the id
field and ``{die count, phase count, nonce[21:8]}`` in the payload. While
``ring_toggle_i`` is high and no token is being sent, ROUT toggles every 64
cycles, so the next die can measure its clock against ours. In reset ROUT
is high.

Frame types
-----------

The lowest type wins arbitration.

====  ============  ==============================================
type  name          payload
====  ============  ==============================================
0     FAULT         [23:20] fault code (1 is overvoltage)
1     CONFIG        configuration commit, defined with the stack
2     ACK           configuration acknowledgement
3     START         [23:20] D, [19:14] N
4     SKIP          [23:19] global phase
5     CHARGE        [23:19] global phase, [18:1] charge time
6     LEADER_CLAIM  leadership claim
7     ANNOUNCE      [23:19] first global phase, [18:16] live count,
                    [15:12] live mask
8     ENUM          [23:20] D, [19:14] N, [13:6] die map
9     GRANT         join grant
10    JOIN          nonce, as CLAIM
11    CLAIM         nonce[31:8]
12    SHARE         [23:12] die current sum, [11:9] active count
13    TABLE         charge-time table transfer
14    REPORT        die report
====  ============  ==============================================

The charge time 0x3FFFF is the absent code. Unused payload bits are zero.
