Enumeration and die state
=========================

The enumeration unit (``kvr_enum``) owns the die state. It takes a die from
reset to RUN by the start-up rules of the bus protocol: contention on the
bus, one token round on the ring, announcements, ENUM, charging and START.
``kvr_enum`` is the unit's top and holds four modules along the protocol's
own boundaries. ``kvr_enum_start`` takes the die from reset to RUN or JOIN and
holds the entropy pool (``kvr_enum_entropy``). ``kvr_enum_run`` holds the
frame number and everything that happens in RUN, including the pending
configuration of a joiner. Within it, ``kvr_enum_hear`` watches the die's
own frames read back and ``kvr_enum_commit`` holds the leader's side of the
configuration commits (heartbeat counts, commit decisions and ACKs).
``kvr_enum_join`` holds both sides of join, the
joiner's and the leader's, and the table layout that the leader grants
from. ``kvr_enum_fault`` writes the table entries of phases whose OC fault
latches or is cleared in RUN (see Faulted phases).

Die states
----------

The state is visible in STATUS as a 3-bit code. The protocol's STARTER and
RINGED states share the RING code and are told apart by the leader flag.
Its READY state is CHARGE for every die, and START for the leader once its
START frame is requested.

====  =======  ==============================================================
code  state    what the die does
====  =======  ==============================================================
0     LISTEN   Toggles ROUT and folds RIN timing into the entropy pool. After
               36,864 cycles of quiet bus it contends.
1     CONTEND  Waits a backoff of 0 to 255 times 8 cycles, then sends CLAIM
               with a fresh 32-bit nonce.
7     FOLLOW   Follows the starter whose tag it heard, with no index yet.
2     RING     Holds an index. The starter (leader flag set) waits for its
               token and the announcements. Other dies wait for ENUM.
3     CHARGE   Holds D and N from ENUM. The sequencer measures the phases.
4     START    Leader only. START is requested or on the bus.
5     RUN      The die regulates, counts frames, sends heartbeats and takes
               part in re-election and configuration commits.
6     JOIN     The die stays tri-stated and joins the running stack (see
               Join). It enters RUN at the switch into its first
               configuration.
====  =======  ==============================================================

Normal start-up
---------------

* Every die leaves reset in LISTEN. The listen timer restarts whenever the
  bus is active. A die whose ``enable_i`` is low stays in LISTEN, acts on no
  frame and passes tokens on unchanged.
* When the window expires the die draws its backoff, and at its end the
  nonce, both from the entropy pool. CLAIM carries ``nonce[7:0]`` in the id
  and ``nonce[31:8]`` in the payload.
* A die whose own CLAIM is delivered while it is in CONTEND becomes the
  starter. It takes index 0 and first phase 0, samples its live mask, sends
  the token ``(1, live count, nonce[21:0])`` on the ring and requests
  ANNOUNCE.
* A die holds every token it receives for 0 to 255 times 8 cycles, drawn from
  its entropy pool at the arrival, before it acts on it.
* A die that takes a token samples its live mask, takes the die count as its
  index and the phase count as its first global phase, forwards the token
  with one die and its live count added, and requests ANNOUNCE.
* The starter records every ANNOUNCE with its own tag (index from the id,
  end phase from the first phase plus the live count). When its token
  returns it waits until the unbroken run of announced indices from 0
  reaches the token's die count, because the token can overtake the last
  ANNOUNCE. It then waits as many cycles as bits [10:0] of its free-running
  cycle count held at the token's return. The ring timeout ends these
  waits and also ends a ring whose token never returns.
* The starter then sets D to the run length and N to the end phase of the
  last die of the run, requests ENUM and enters CHARGE. A RING die that
  receives the ENUM of its tag with an index below D enters CHARGE. The
  delivery of the ENUM, the leader's own included, starts the charge guard
  at every die. Once the bus has been quiet for 1,024 cycles after it, with
  no frame or token of its own waiting, the die pulses
  ``seq_charge_start_o``, so every die starts the walk on the same frame. A
  die that the ENUM leaves out waits the same guard in FOLLOW and then
  joins.
* The leader requests START once ``seq_done_i`` is high after having been
  low since its charge start. It takes N from ``seq_phases_i`` there, which
  is the count M of phases the sequencer found present, so START carries
  N = M and every die takes that N.
* START is acted on at its delivery. Every die in CHARGE with the leader's
  tag and an index below D, and the leader through its own frame, pulses
  ``enum_frame_align_o`` and ``enum_softstart_o``, sets the frame number to
  0, takes D and N from the payload and enters RUN.
* In RUN the frame number advances at every ``dpwm_frame_start_i`` except
  the one the align produces, which starts frame 0. ``enum_run_o`` is high
  and ``enum_active_mask_o`` equals the live mask.

A single die has ROUT wired to RIN. It contends alone, its token returns to
itself, and it reaches RUN with D = 1 and N equal to its live phases.

Frames
------

Indexed frames carry ``{index, epoch}`` in the id, with epoch 0 at start-up.
The tag is ``nonce[11:0]`` of the starter.

========  ====================================================================
frame     payload
========  ====================================================================
CLAIM     [23:0] ``nonce[31:8]``
ANNOUNCE  [23:19] first global phase, [18:16] live count, [15:12] live mask,
          [11:0] tag
ENUM      [23:20] D, [19:14] N, [11:0] tag, where D = 0 voids the tag
START     [23:20] D, [19:14] N (= M), [11:0] tag
token     [23:20] die count, [19:14] phase count, [13:0] ``nonce[21:8]``,
          with ``nonce[7:0]`` in the id
========  ====================================================================

Start-up rules
--------------

"Lower" compares the frame's tag with the tag the die follows (its own, for
the starter and the leader). Following a tag drops the index, the live mask,
D, N and every pending frame. Joining does the same and enters JOIN.

==================  =========================================================
state               received frame or token and the action
==================  =========================================================
LISTEN              CLAIM: follow. Token: take. Any other frame: join.
CONTEND             CLAIM or ANNOUNCE: follow. Token: take. Any other
                    frame: join.
FOLLOW              Lower CLAIM or ANNOUNCE: follow. ENUM of its tag: join
                    after the charge guard. Lower ENUM: join. START or
                    SHARE: join. Token with its tag or a lower one: take,
                    but not one of its tag while it waits to join.
RING, not leader    Lower CLAIM or ANNOUNCE: follow. ANNOUNCE of its tag and
                    own index: void. ENUM of its tag: CHARGE with an index
                    below D, otherwise FOLLOW and join after the charge
                    guard. Lower ENUM, START, SHARE: join. Lower token:
                    take.
RING, starter       CLAIM: follow if lower, void if it carries the whole
                    nonce, otherwise send CLAIM again. ANNOUNCE: record its
                    own, void on index 0 of its tag or on a second one for
                    an index already recorded, follow a lower one, answer a
                    higher one with CLAIM. ENUM: void if of its tag, join if
                    lower, otherwise CLAIM. START or SHARE: join. Own token:
                    close the ring. Lower token: take.
CHARGE or START     Lower CLAIM or ANNOUNCE: follow. The leader voids on an
                    ENUM or START of its tag, or an ANNOUNCE of its tag for
                    index 0 or an index already recorded, and repeats ENUM
                    on a higher CLAIM or ENUM. A follower voids on an ANNOUNCE
                    of its tag and own index. Lower ENUM: join. START of its
                    tag with an index below D: RUN, any other START: join.
                    SHARE: join, except at the leader. Lower token: take.
RUN, JOIN           no start-up frame (see Run)
==================  =========================================================

"Void" and the void ENUM (ENUM with D = 0) are described in Two starters
with one tag. A void ENUM takes none of the rules in the table. In LISTEN
and CONTEND it is ignored, not joined on, and so are CHARGE and SKIP frames
while the die holds a voided tag.

Frame types that are not listed are ignored from FOLLOW on, and RUN and JOIN
take no start-up frame. A token whose
die count has reached ``MAX_DIES`` is discarded, unless it is the starter's
own. A CLAIM whose tag equals the starter's own is ranked on the rest of the
nonce, so two starters with equal tags still settle.

Timers
------

==================  ============  ===========================================
timer               cycles        runs while
==================  ============  ===========================================
listen window       36,864        LISTEN, bus quiet
backoff             0 to 2,040    CONTEND, in steps of 8
token hold          0 to 2,040    a token received, in steps of 8
close wait          0 to 2,047    starter, token home and run complete
charge guard        1,024         after ENUM, bus quiet, no frame or token
                                  of its own waiting
ring timeout        16,384        starter, bus quiet, no frame or token of
                                  its own waiting
follow timeout      65,536        FOLLOW and RING followers, bus quiet, no
                                  frame waiting
charge timeout      4,194,304     CHARGE followers, bus quiet, no frame
                                  waiting
==================  ============  ===========================================

A follower whose timeout expires returns to LISTEN, as the protocol's
enumeration timeout requires. The charge timeout is long because CHARGE
frames can be a whole charge timeout apart. The bus counts as quiet when the
link reports it idle and not active. No timer fires in a cycle with a
received frame.

Transmit discipline
-------------------

The unit keeps pending flags for CLAIM, ANNOUNCE, ENUM and START and loads
one frame at a time into its transmit register, START first, then ANNOUNCE,
ENUM and CLAIM. The register is held unchanged until ``tx_done_i``. A
request is withdrawn only in the cycle in which another die's frame is
delivered, because our own frame cannot be on the line then. Every rule that
follows or joins acts in such a cycle. A received token is held until the
transmit register and the ring port are free, so taking it never has to
withdraw a frame that may already be on the line. The ring request is held
until ``ring_tx_done_i``.

Entropy
-------

Dies that share a reset and sample the same output see equal inputs, so the
seed must come from each die's own timing. ROUT toggles every 64 cycles in
LISTEN and CONTEND. The die counts its own cycles over every 16 RIN toggles
and XORs each count into a 32-bit LFSR (x^32 + x^22 + x^2 + x + 1) that steps
every cycle. The two low bits of every valid current sample are folded in as
well, and so is the arrival of every sample: the valid strobe of local phase
p is XORed into bit p in the cycle it arrives. The backoff is drawn on
entering CONTEND and the nonce at the end of the backoff, so both are new on
every try.

The RIN counts alone do not give distinct pools when the clocks are close.
A count changes only when the neighbour's clock has drifted a whole cycle
against the die's own, which takes 1/d cycles at a frequency difference d
(100,000 cycles at 10 ppm, against the listen window of 36,864). Dies that
leave reset in the same cycle with clocks a few ppm apart then hold equal
pools, send the same CLAIM in the same cycle, see their own frame delivered
and both take index 0. The sample arrivals break that tie, because every
power stage samples on its own count, so the arrival cycles differ between
dies even where clocks and reset release match. Two dies still draw equal
pools when their RIN counts and the arrival cycles of every phase are equal.
For a pair with equal RIN counts that is one chance in 32 for each live
phase (1 in 32 with one phase, 1 in 1,048,576 with four). Dies in the
field can also share every input, so the design does not rely on distinct
pools. Two starters with one tag are found and parted by the rules below.

Two starters with one tag
-------------------------

Two dies with equal pools send the same CLAIM in the same cycle. The frames
are one frame on the line, both dies see their own CLAIM delivered, and both
become starters with index 0 and one tag. Each starter's token is taken by
the dies up to the other starter, which takes it as its own token home, so
the two halves of the ring hold the same indices and each starter closes
with the count of its own half.

Take four dies on a ring, with dies 2 and 3 as the starters. The token of
die 3 passes dies 0 and 1, which take indices 1 and 2, and returns to die 2
with a count of 3. The token of die 2 reaches die 3 at once with a count of
1. Die 2 closes with D = 3. Die 3 closes with D = 1 when its token is home
before the ANNOUNCEs of dies 0 and 1 reach it. Otherwise its recorded run
never equals the token's count of 1, and the ring timeout closes it with
D = 2 or 3. Either way the ENUMs differ in content or time while their ids
are equal, and the starter that closes later receives the other's ENUM as
another die's frame.

When followers lie on both sides of the twins, each half gives out the same
indices from 1. On a ring 0, 1, 2, 3 with dies 0 and 2 as the starters,
dies 1 and 3 both take index 1. The starter that closes first may send
an ENUM that counts both at index 1, and only the other starter would
then see the clash. That starter can be reset, or miss the frame, so the
followers and the record of the announcements must also show it.

We take these as the sign of a second starter:

* A starter, or a leader in CHARGE or START, receives from another die an
  ENUM or an ANNOUNCE of index 0 with its own tag, a second ANNOUNCE of its
  tag for an index it has already recorded, or a CLAIM with its whole
  nonce. A leader in CHARGE or START also voids on another die's START of
  its tag, which it would otherwise take as its own and run at index 0.
* A follower in RING, CHARGE or START receives from another die an
  ANNOUNCE with its own tag and its own index.

The die that sees the sign voids the enumeration:

* It requests a void ENUM (D = 0, N = 0, its tag), withdraws its other
  start-up frames and keeps its state until the void ENUM is delivered.
* It XORs a word of the frame it heard (bit 31 set, payload bits [22:0],
  the id) into its entropy pool in the cycle of the delivery.
* At the delivery of the void ENUM every die in FOLLOW, RING, CHARGE or
  START that follows its tag returns to LISTEN, the sender included. The
  die keeps the tag as voided, and until its listen window ends it ignores
  CLAIM, ANNOUNCE, ENUM and START frames and tokens of that tag. The window
  outlasts every frame and token of the voided enumeration, and a new
  starter that draws the same tag later is followed as usual.
* The dies contend again after the listen window.

Normally no die has started charging when the void is delivered. The
first ENUM of the tag on the bus is one the other starter hears, and every
die waits the charge guard after it. The void ENUM is requested at that
delivery and starts within a bit time of the idle bus, well inside 1,024
quiet cycles for any bit time up to 255 cycles. A die that the first ENUM
leaves out is still waiting out its guard in FOLLOW, so it returns to
LISTEN with the rest.

The guard does not hold when the first ENUM is lost at the other starter
only. That starter closes up to about 4,000 cycles later, after the others
have started the walk, and its ENUM makes the first starter void. A late
claimant whose tag equals a charging stack's (1 in 4,096) can void it in
the same way. Two rules keep such a void from hanging the stack:

* A die that leaves CHARGE or START for anything but RUN pulses
  ``seq_charge_abort_o`` one cycle later. The sequencer stops its walk and
  drops a CHARGE or SKIP frame that has not gone out, so it is idle for the
  next charge start.
* While a die in LISTEN or CONTEND holds a voided tag, it ignores CHARGE
  and SKIP frames, because a frame of the stopped walk can still be on the
  bus when the void is delivered.

The fold makes the two pools differ from then on, because only the die that
heard the other starter's frame folds it, and the LFSR never takes a
non-zero difference back to zero. The nonces of the next contention
therefore differ, and arbitration leaves one starter. If both starters
void, each folds a different frame in a different cycle, and the pools
stay apart unless the two folds cancel, which has a chance of 2^-32.

A void costs at most one listen window (36,864 cycles), one backoff
(2,040), the void ENUM and a second enumeration, which is about 80,000
cycles more for 8 dies than one enumeration. The same pair cannot void
twice, because their nonces differ. With k dies of equal pools the pairs
part one at a time. A die that was not the one to fold keeps its pool and
can meet another twin at the next contention, so k equal dies can take up
to k - 1 voids, about 80,000 cycles each at eight dies.

Starters whose halves are alike would close on the same ANNOUNCE and send
one ENUM between them. The token hold and the close wait make this rare.
The holds of the two halves come from different pools, so the two tokens
return in different cycles, and each starter waits the low bits of its
cycle count at the return, so the two ENUMs start apart by more than the
start skew. They meet only when the two waits end within a few cycles of
each other, about 1 in 200 such rings. Two starters with no die between
them, as in a stack of two twins, stay alike in every frame and run.

Twins in RUN
~~~~~~~~~~~~

Two dies that hold one index in RUN are parted by the own-index rule (see
Own index) once a frame of one reaches the other as another die's frame.
This happens at the first SHARE whose payloads differ, and, whatever the
payloads, once the two dies' frame starts lie more than the start skew
apart, because the later one then withdraws its late start and receives the
earlier frame. Twins at index 0 both lead and time their heartbeats on
their own frames, and twins at another index count their own intervals, so
the skew grows with the frequency difference d from the common START.

The twins do not enter RUN together. Each takes the START at its own
delivery, and the two can lie a line delay apart, with the wrong die ahead.
The skew must therefore grow by a line delay to reach zero and then by the
start skew (line delay, synchronizer and the two cycles of the late-start
check), which is 2 x line delay + 4 cycles. For a 10 ns line (4.25 cycles)
we take 13 cycles. Twins part within 13 / d cycles plus one
``SHARE_INTERVAL`` of START. The one that leaves is in RUN again at a free
index within 6 ``SHARE_INTERVAL`` and 700 frames after that, which covers
the join's wait, its frames and one commit lead, when its first JOIN is
answered (see Join for a JOIN that is not). At the reset
``SHARE_INTERVAL`` (32,768 cycles) and 532-cycle frames the bounds are as
follows.

======  =================  ==========================
d       parted within      unique indices within
======  =================  ==========================
10 ppm  1,332,768 cycles   1,901,776 cycles
1 ppm   13,032,768 cycles  13,601,776 cycles
======  =================  ==========================

Twins with equal clocks and the same input in every cycle (``stack_twins``)
are never parted.

``stack_twins_drift10`` starts two twins on one clock, which take index 0
together, moves the clock of one by 10 ppm once both run, and checks unique
indices against the 10 ppm bound. ``stack_twins_1ppm`` starts two twins 1
ppm apart and checks the end state against the 1 ppm bound, whether the
start-up or the run-time rule parts them.

Live phases
-----------

A local phase is live when ``phase_en_i`` is set, ``share_absent_i`` is low
and ``prot_phase_fault_i`` is low. The mask is sampled when the die takes
the token or becomes the starter, and is cleared when it follows another
tag, joins or times out. Live phases take consecutive global numbers in
local index order from ``enum_first_phase_o``. Before RING and in JOIN the
live mask is 0, so every phase is tri-stated. An OC fault that latches later
leaves the mask as it is (see Faulted phases).

Run
---

``kvr_enum_run`` takes over when the die enters RUN. It starts with epoch 0,
the member map of indices 0 to D-1, the leader at index 0 and N from START.

Heartbeats and silence
~~~~~~~~~~~~~~~~~~~~~~

Every running die has its own interval timer, which ticks every
``SHARE_INTERVAL`` (``share_interval_i`` x 256 cycles, from
``BUS.SHARE_INTERVAL``). The leader keeps a missed-heartbeat count for each
index, and every follower keeps one for the leader. A count rises at every
tick and is cleared by every SHARE, ACTIVE, CONFIG, ACK or LEADER_CLAIM from that
index. A count of 4 takes at least three whole intervals without a
heartbeat and stands for three missed heartbeats. With ``share_interval_i``
at 0 no timer ticks and every run-time rule that counts time stays off.

The heartbeat is the SHARE frame of the current share unit. The leader
holds its own for the next timed point of its frame at which the bus is
clear, and starts it there with payload bit 5 set, so the followers can take
frame timing from it while the SYNC line is dead (lock specification, "Timed
heartbeats"). The wait ends at the latest when the next interval ends, and
the held SHARE then stands for both intervals. The link serves the share
port ahead of the sequencer (link specification, Transmit ports), so a
leader that streams TABLE frames to a joining die still reaches the bus at
the next frame boundary.

A running die hears the line while its own frames are read back (see the
link specification, Own frames read back). Every running die sends SHARE
once an interval, tri-stated or not, and the leader at least once in two
intervals, so a die whose line works reads back a frame of its own within
those times and the bus wait below.

* A die whose member map holds another die is deaf after two
  ``SHARE_INTERVAL`` without an own frame read back, and the leader after
  three. A deaf die tri-states. Frames of other dies do not count.
* A leader that loses the line is off before any die can claim, because
  a claim needs a leader count of 4, which takes more than three intervals
  from the leader's last frame.
* A die that reads back its own frames keeps switching, whatever it hears of
  the others. A member that has gone silent is dropped by the leader's
  commit after three missed heartbeats, as usual. In a two-die stack whose
  follower resets, the leader therefore keeps every phase switching through
  the drop and the rejoin.
* The die with the fault is off before the leader can drop it, because its
  last read-back came at most one interval before the fault.
* A deaf leader releases SYNC (``enum_sync_off_o``) from the cycle in which
  it is deaf, three intervals after its last read-back. A new leader pulls
  SYNC at the earliest when its claim window ends, which is more than four
  intervals after that frame, so the line never carries the pulses of two
  leaders. Interval timers on clocks 400 ppm apart differ by about 52
  cycles over four reset intervals, far inside that margin of one
  interval.
* A die that has read back no own frame for two intervals requests no
  LEADER_CLAIM and starts no commit, the leader included. This holds for a
  LEADER_CLAIM that answers another die's as well. Neither could reach the
  others, and both would go out once the line returns. A leader
  that has lost its line would otherwise drop every member, whose counts
  reach 4 before its own three intervals have passed, and switch alone. A
  leader whose held heartbeat is merely late starts its commit at its next
  read-back.
* A deaf die that receives a frame of another die, then has an own frame
  fail to read back (``link_own_fail_i``), and then receives another frame
  of another die, hears the line but cannot send on it. It leaves RUN and
  joins. Two dies whose frames destroy each other end here, and so does a
  die whose pull no longer reaches the line. The frames that fail during a
  DATA outage come before the die hears anything again, so the end of an
  outage leads to a re-add, not a join.

Heartbeat timing
~~~~~~~~~~~~~~~~

No die may tri-state or claim the lead while the leader lives. We bound the
time from a SHARE request to the read-back of that frame, and the rules above
hold whenever that time is below one interval.

At the reset bit time a frame and its idle gap take f = 1,224 cycles (51 bit
times). A SHARE wins arbitration against TABLE, REPORT and ACTIVE, and loses
to CONFIG, ACK, LEADER_CLAIM, GRANT, JOIN and the SHARE of a lower index. The
die's own link serves the share port first, so only the frame already on the
line and the frames of other dies go ahead of it. Every other die can put at
most three frames ahead: a SHARE of a lower index, one ACK or JOIN, and at
the leader one CONFIG or GRANT. The read-back therefore follows the request
by at most (3(D - 1) + 2) x f = (3D - 1) x f cycles, 28,152 at eight dies.

* Followers request SHARE at every tick, so their read-backs are at most one
  interval plus (3D - 1) x f apart. The limit of two intervals holds.
* The leader holds its SHARE for a whole interval when no timed point finds
  a clear bus, so its read-backs can be two intervals plus (3D - 1) x f
  apart. That exceeds two intervals by the bus wait, so the leader's limit
  is three intervals. A whole interval without a clear timed point needs 16
  frames of other dies in one interval at eight dies (each clear timed point
  needs 168 recessive cycles and up to one frame period of 709 cycles
  between frames), which a join, a commit's ACKs and the other dies' SHARE
  frames can reach. The leader's own TABLE, GRANT, ACTIVE and CONFIG frames
  are read back as well, so its own join and commit traffic never make it
  deaf.
* The followers count the leader's SHARE, ACTIVE, CONFIG, ACK and LEADER_CLAIM. The
  same two intervals plus (3D - 1) x f hold fewer than four ticks, so no
  follower claims while the leader lives.

The bound is ``SHARE_INTERVAL`` x 256 > (3D - 1) x 1,224 cycles, so
``SHARE_INTERVAL`` must be at least 110 at eight dies and the reset value of
128 leaves 4,616 cycles. A flagged frame and its retry add one f each and are
outside the bound. The three-die stack tests at ``SHARE_INTERVAL`` 32 lie
below it (9,792 cycles against 8,192) and pass, because the frames that the
bound counts rarely fall together.

Back on the rail
~~~~~~~~~~~~~~~~

A die that tri-stated because it was deaf hears the line again at its next
own frame read back. A follower then asks to be switched on again.

* It clears its leader count, which gives the leader three intervals to be
  heard again, and requests ACK with the re-add bit set, naming its epoch
  and leader in force. It requests it again at every tick while it is still
  off from deafness and holds no pending configuration.
* A leader that hears a re-add ACK from any die, and has no commit of its
  own in progress, commits again with the members in force and A of 0, as
  for a member on an older epoch (not within 128 frames of its own
  switch). A re-add ACK never counts as an acknowledgement.
* The die takes that CONFIG like any member, answers ACK and turns its phases
  on at the switch. A die that was dropped while deaf is left out of that
  CONFIG and joins. A commit of the leader that was already in progress and
  counts the die reaches it through the CONFIG repeats, because its ACK is
  missing.

From the first read-back the follower is off for about one commit lead (672
to 680 frames) plus the bus wait of the ACK and CONFIG, or for a join when it
was dropped while deaf.

A leader does not take the stack back. While it was deaf the others may have
elected a new leader, used the next epoch, granted its index to a joiner or
taken a table entry write that it never heard, so neither its epoch nor its
table can be trusted. At its first own frame read back it leaves RUN and
joins with its old index in the nonce, and it gets the stack's table, frame
number and an index from the leader in force (see Join).

* It withdraws every frame it has pending and drops its commit. A commit
  whose GO reached the line, before the deafness or as that first
  read-back, still switches at the members, with the old leader's slots
  empty.
* The others have not heard it since its last frame before the deafness.
  A follower that has not claimed yet clears its leader count if the
  read-back frame is one that counts as a heartbeat, and claims four ticks
  later, because a joiner sends only JOIN, which no die takes as a leader
  frame. The election and the drop of
  the old leader follow as for a leader that was reset (see Re-election).
* The new leader holds the old leader's count at 4, so the old leader's
  JOIN is answered only after the switch that drops it (see Join). It then
  normally gets its old index back.
* The stack keeps switching throughout, because every follower reads back
  its own frames, and the followers run in fallback until the new leader
  pulls SYNC. In JOIN the old leader pulls no SYNC and acquires the SYNC on
  the line like every joiner.

From its first read-back the old leader is off for up to four intervals to
the claim, two more for the claim window, the drop commit (680 frames), up
to one interval to its next JOIN, the join frames (two JOIN, two GRANT, a
TABLE pass of N entries and REPORT) and the add commit (680 frames). Bus
waits add to this, and so does one interval for every JOIN that is not
answered (see Join).

Own index
~~~~~~~~~

SHARE, ACK, LEADER_CLAIM, ACTIVE and CONFIG carry their sender's index in
the id. A running die that receives one of them with its own index and
``rx_own_i`` low has met another die at its index. It tri-states, withdraws
its frames, leaves RUN and joins with its old index in the nonce. The leader
grants that index only when it is not a member, so the die normally comes
back at another index. Other frame types are not checked, because TABLE
names the owner of an entry rather than its sender.

Two dies at one index send the same type and id, so arbitration goes on into
the payload. The one with the higher payload withdraws at the first bit that
differs, receives the other's frame and leaves. The other keeps the index.
SHARE carries each die's own current sum, which differs between real dies
through their sense and ADC errors, so twins' SHARE frames differ sooner or
later (``stack_twins_adc``). Frames that are identical end to end are one
frame on the line, delivered to both dies as their own, and neither leaves
until the payloads differ. Dies that are identical in every input, as in
``stack_twins``, are never parted. Twins whose starts are skewed beyond what arbitration
allows destroy each other's frames instead. Both then fail to read back while
other dies' frames arrive, and both leave by the deaf rule above.

The rule acts in the cycle that delivers the other die's frame, and the share
unit drops its SHARE request when ``enum_run_o`` falls a cycle later. The bus
is idle only a bit time after a delivery, so the die that leaves sends no
frame with the old index after that, and the die that keeps it does not
leave as well.

Re-election
~~~~~~~~~~~

* A follower whose leader count reaches 4 sends LEADER_CLAIM.
* A die whose own LEADER_CLAIM is delivered is a candidate. Its claim window
  ends at the second tick with no LEADER_CLAIM heard, 1 to 2 intervals, and
  the die then leads.
* A candidate or leader that hears a LEADER_CLAIM or a CONFIG from a lower
  index follows it, withdraws its own CONFIG, GO and LEADER_CLAIM, and drops
  a commit of its own that has no GO yet. One that hears either from a
  higher index sends LEADER_CLAIM again.
* A die with a LEADER_CLAIM pending or a leader count of 4 follows a lower
  LEADER_CLAIM as well. Other followers ignore LEADER_CLAIM and take the new
  leader from its first CONFIG.
* The new leader sets the count of the old leader to 4, so its first commit
  drops the old leader.
* ``enum_leader_index_o`` moves at the win, at a lower LEADER_CLAIM that a
  die follows and at the first CONFIG of a new leader. The lock unit takes
  a change as the sign that a new leader pulls SYNC, and a die in fallback
  leaves it at its next frame start (see the lock specification, Fallback).

Configuration commits
~~~~~~~~~~~~~~~~~~~~~

The leader starts a commit when a member's count reaches 4, when a commit
of its own still lacks an ACK 544 frames before F, when it hears SHARE
from a member with an older epoch (a member that missed a GO), and after a
table entry write (see Faulted phases). It starts
none while it holds a CONFIG of another leader or its own GO, or after two
intervals without an own frame read back.

#. The leader takes the next epoch after every epoch it has used or heard,
   the members in force without those at count 4, and F as the first
   multiple of 8 at least ``KVR_COMMIT_LEAD`` (672) frames ahead. It
   pulses ``enum_cfg_start_o`` and sends CONFIG.
#. A member that hears a CONFIG with an epoch newer than its own, holding no
   GO, takes it as its pending configuration, pulses ``enum_cfg_start_o``
   once for it and answers ACK. It follows the sender as leader. A repeat
   of the same CONFIG is answered again without a new pulse.
#. The leader sends CONFIG again after 2,048 quiet bus cycles while an ACK
   is missing, and sends CONFIG with GO once every member has answered with
   an ACK naming the epoch and the leader and a frame start has passed
   since the last of them.
#. A die holding the CONFIG of the GO's epoch and leader takes the GO.
#. At the frame start that begins F a die holding GO raises
   ``enum_cfg_switch_o`` and takes the epoch, the member map and N from
   ``seq_next_phases_i``. A die holding the CONFIG without GO tri-states
   from that frame start cycle, so no phase of it turns on in F. A commit
   that a full switch has overridden is taken or dropped at F instead (see
   Outputs).

An epoch is heard from the id of every SHARE, ACK, LEADER_CLAIM, ACTIVE and
CONFIG of another die and from the payload of every ACK and LEADER_CLAIM.

A die that hears a CONFIG that leaves it out, or whose table checksum
differs from ``seq_table_sum_i``, tri-states and enters JOIN. A die that
hears SHARE, ACK or LEADER_CLAIM with an epoch newer (modulo 32) than its
own tri-states until its own epoch is at least that new.

The lead is counted at the shortest frame period (283.33 cycles): 128
frames for CONFIG, the ACKs and repeats, 528 frames for the permutation
search (147,609 cycles at N = 32) and 16 frames for the GO.

A die that tri-stated under the silence, newer-epoch or missing-GO rule
turns its phases on again only at its next switch. A deaf follower asks for
that switch itself when it hears the line again, and a deaf leader joins
(see Back on the rail).

Outputs
-------

====================  =======================================================
output                value
====================  =======================================================
enum_index_valid_o    high in RING, CHARGE, START and RUN
enum_leader_o         starter or leader flag, with a valid index
enum_dies_o           D from ENUM or START, 0 before, in RUN one above the
                      highest member in force
enum_phases_o         N from ENUM or START, then N in force from each switch
enum_live_mask_o      sampled live mask
enum_active_mask_o    live mask in RUN, 0 while tri-stated by a run rule
enum_epoch_o          epoch in force, 0 from START
enum_run_o            high in RUN
ring_toggle_o         high in LISTEN and CONTEND
enum_cfg_start_o      one-cycle pulse when the die takes a new pending
                      configuration
enum_cfg_members_o    member map of the pending configuration
enum_cfg_switch_o     at a frame start, high when it begins F and the die
                      holds GO. It is valid at frame starts only, because
                      the compare with F is registered a cycle after each
                      change of the frame number.
enum_cfg_active_o     A of the pending configuration, from its start to the
                      switch
enum_cfg_leader_o     leader index of the pending configuration
enum_cfg_ontime_o     on-time from the pending configuration's ACTIVE
enum_active_count_o   A in force, 0 from START
enum_members_o        member map in force
enum_leader_index_o   index of the leader in force, from START, a grant, a
                      LEADER_CLAIM that wins or is followed, or the first
                      CONFIG of a new leader
enum_commit_busy_o    from a commit's start (leader) or a pending
                      configuration (member) until its F has passed or it
                      was abandoned
enum_acquire_o        from entering JOIN until ``enum_state_o`` shows RUN
                      after the switch into the first configuration
enum_joining_o        from the second GRANT to the switch into the first
                      configuration
enum_table_send_o     one-cycle pulse, the leader's sequencer sends TABLE
enum_join_add_o       one-cycle pulse with ``enum_join_index_o`` and
                      ``enum_join_live_o`` (live count), entries appended
                      for an index new to the stack
enum_sync_off_o       deaf leader in RUN, SYNC released (lock unit off)
====================  =======================================================

The commit inputs are ``seq_phases_i`` (M, with ``seq_done_i``),
``seq_next_phases_i`` (N of the pending configuration, read at the switch),
``seq_table_sum_i`` (8-bit checksum of the sequencer's table),
``seq_table_sent_i`` (pulse after the last TABLE frame),
``seq_local_charge_i`` (table entry of each live local phase, 18 bits a
phase) and ``share_interval_i``. Shedding takes ``share_shed_req_i``,
``share_shed_count_i`` and ``vloop_ontime_i``, and join takes
``lock_locked_i``.

ACTIVE and shedding
~~~~~~~~~~~~~~~~~~~

The leader sends ACTIVE immediately ahead of every CONFIG without GO, with
the same id, and repeats both together. Its payload holds A of the
commit and ``vloop_ontime_i`` sampled when the commit starts. A die records
the last ACTIVE it heard, and takes a CONFIG (and answers ACK) only when that
ACTIVE has the CONFIG's epoch and leader. A of the pending configuration and
its on-time are then held in ``enum_cfg_active_o`` and
``enum_cfg_ontime_o`` until the switch, where A becomes
``enum_active_count_o``.

A pulse on ``share_shed_req_i`` at the leader, while no commit of its own is
busy, asks for a shed commit with the same members and A from
``share_shed_count_i``. The request is held until the leader is free to
commit, and is dropped when a membership commit starts first or the die
stops leading. A pulse while ``enum_commit_busy_o`` is high is ignored.

At a full switch of the lock unit (``lock_full_switch_i`` high at a frame
start while the die runs, see the current share specification) A in force
becomes 0 and N becomes ``seq_full_phases_i``, with no change of epoch, and
a latched shed request is dropped. A pending commit whose member map is the
one in force and whose A is not 0 is overridden there, also at its own F:
``enum_cfg_cancel_o`` pulses in that cycle, so the sequencer drops the
pending permutation, but the die keeps the held CONFIG and takes or keeps
its GO, and the leader goes on with the commit's exchange. At the F of an
overridden commit ``enum_cfg_switch_o`` stays low and no slot moves. A die
holding its GO takes the commit's epoch and member map there, with A in
force 0 and N of the full set. A die without its GO drops the commit there
and does not tri-state.

The leader sends the GO of its own commit only after a frame start at which
every ACK of it was in. It keeps its own pending shed commit overridden if
every ACK of it was in at its frame start before the full switch, and
otherwise, with the GO not yet sent, it drops
the held CONFIG, the GO and the commit at the full switch, and the commit
of the full set that the share unit asks for next replaces it on the
followers. ``enum_shed_held_o`` is high while the die runs and holds a
pending commit of the members in force with A not 0 that is not
overridden.

Any other pending commit is kept and, if its F is the frame start of a full
switch, applied instead of the full switch. ``enum_exchange_o`` is high on
the leader while its own commit waits for its GO to go out (before GO, or
while the CONFIG with GO is queued or on the bus), and the lock unit sends
no mark then.

=========================  ====================================================
commit                     A
=========================  ====================================================
drop, join, joiner voided  0, every live phase of the members on
table entry write          0, every live phase of the members on
shed                       ``share_shed_count_i``
replacing our own commit   A of the commit replaced
recommit on an old epoch   0, every live phase of the members on
=========================  ====================================================

Join
----

``kvr_enum_join`` runs the join of the bus protocol. A die is in JOIN when
the start-up rules made it join or when the run rules dropped it (a CONFIG
that leaves it out or whose checksum differs, another die's frame with its
index, a deaf die that receives but cannot send, or a leader back from
deafness).

Joiner
~~~~~~

#. On entering JOIN the die raises ``enum_acquire_o`` and draws bits [23:3]
   of its nonce. A die that left RUN puts its old index in bits [27:24].
#. Three ``SHARE_INTERVAL`` after entering JOIN, with ``lock_locked_i``
   high, it samples its live mask and sends the first JOIN. It sends JOIN
   again every ``SHARE_INTERVAL`` with the attempt count stepped until a
   GRANT echoes its nonce.
#. The first GRANT gives the index, the first phase and the low byte of the
   frame number. The die sends the second JOIN at once. If the second GRANT
   has not come one interval later, it asks again from the first JOIN.
#. The second GRANT, from the same leader with the same index, completes
   the frame number. The die loads it, with the grant's epoch and leader,
   and raises ``enum_joining_o``. ``enum_index_o``, ``enum_first_phase_o``
   and ``enum_live_mask_o`` show the grant from here, so the sequencer
   numbers the joiner's phases, while ``enum_index_valid_o`` stays low.
#. After every TABLE entry with the last bit set, and 32 cycles for its
   sequencer to update the checksum, the die sends REPORT with
   ``seq_table_sum_i``, once ``lock_locked_i`` is high.
#. It takes the add commit like a member, but only from the leader that
   granted it (the index in the id of the second GRANT). At the switch it
   enters RUN with the granted index, first phase and live mask, and D one
   above the highest member of the configuration. A CONFIG that leaves the
   joiner out is ignored.

An interval here is ``SHARE_INTERVAL`` x 256 cycles. A GRANT is taken only
after the die's own JOIN with the current id (``nonce[7:0]``) has been
delivered. Every die keeps the id and ``nonce[27:8]`` of the last JOIN it
heard from another die, for one interval. A joiner whose current id equals
that id, or that hears a JOIN of another die with its current id, draws bits
[23:3] of its nonce again, clears the attempt count and the selector, and
sends a first JOIN at once. It therefore takes no GRANT that may answer the
other joiner.

A joiner that hears a CONFIG naming it with another checksum, or holds its
grant for 2^21 cycles (2,097,152) without a TABLE or a CONFIG of its
granting leader, asks again from the first JOIN. One that reaches the F of
its pending configuration without GO waits
three ``SHARE_INTERVAL`` again and asks for its granted index with bit 27 of
the nonce. Lock lost before the grant makes it wait for lock again.

Leader
~~~~~~

#. A JOIN delivered to the leader at least 32 cycles from either frame start
   is answered with a GRANT for the index picked by the protocol's rules.
   Its frame number byte is the frame number at the JOIN delivery. A new
   joiner is taken only from a first JOIN (selector 0) and only while no
   member's missed-heartbeat count is 2 or more, and a JOIN whose id the
   leader heard from another nonce in the last interval is not answered.
#. A JOIN of another nonce with the id of the JOIN answered, delivered
   before the second GRANT, makes the leader give the join up at once. So
   do two intervals before the second GRANT without a frame that restarts
   its limit (below), because no die holds the grant yet and the joiner may
   have drawn a new nonce.
#. At the delivery of its second GRANT the leader pulses
   ``enum_join_add_o`` (for an index that owns no entries) and one cycle
   later ``enum_table_send_o``.
#. After ``seq_table_sent_i`` it waits for REPORT from the granted index. A
   matching checksum makes the joiner a reported joiner, and the next commit
   of the leader adds it (A of 0). A checksum that differs, or a change of
   ``seq_table_sum_i`` after the report, sends TABLE again.
#. The join ends at the switch of a configuration that holds the joiner. At
   that switch every die clears the missed-heartbeat count of the members it
   adds.

The leader serves one join at a time, and each joiner takes its own add
commit. A joiner that waits sends JOIN again every interval, so a join ends
at most two intervals, a TABLE pass of every entry (one frame of 1,224
cycles each at the reset bit time) and two commit leads of 680 frames after
the previous join. Two leads cover an add commit that is replaced once.
Dies left out together, as by a stuck ring, are all running within three
intervals after they enter JOIN and that per-join time for each of them. At
eight dies of two phases, 532-cycle frames and the reset interval a join
takes at most 808,640 cycles, so five dies left out need up to 4,141,504
cycles. In ``sweep_stuck_join_low_d8_p2`` (event simulator) the five joins
took 2,437,286 cycles, one of them two commit leads, for a reason not
traced. Adding every pending joiner in one commit is not built.

These join times, and the rejoin times that rest on them, assume that
every JOIN is answered. A JOIN delivered within 32 cycles of a frame start
is not, which with 532-cycle frames is about one JOIN in eight, and the
joiner then sends it again one interval later. At the reset interval the
repeats lie 316 cycles apart in frame phase, so two in a row miss only when
bus waits or clock drift move them. We therefore state the join and rejoin
times as typical and add one interval for every JOIN that is not answered.

The leader gives the join up when it stops leading, or after 2^22 cycles
(4,194,304) without a frame that restarts its limit. These are a JOIN of the
joiner, the second GRANT, a REPORT of the granted index, and every TABLE or
CONFIG delivered, which include every frame that restarts the joiner's grant
limit. The leader's limit therefore ends at least 2^21 cycles after the
joiner's grant has run out, even with one of those frames lost at the
leader, and a granted index is never granted again while its joiner may
still hold it. A joiner that runs out its grant asks with the same nonce, so
the leader, which still serves it, grants it the same index again.

Every die keeps the first global phase of each index that owns entries, so
a new leader grants from the same layout. It learns them from the ANNOUNCE
frames of the tag it follows (FOLLOW to START, cleared when the tag changes)
and from every TABLE pass it takes, where entry 0 starts a new pass and the
last entry gives the table length. Only a joiner holding a grant starts its
layout again at entry 0, because a running die also takes the single entry
writes of faulted phases, and no entry of a running stack changes owner.

Faulted phases
--------------

A phase whose OC fault latches in RUN leaves the stack as a dropped die
does, through the charge-time table and a commit. The die keeps its live
mask, because the sequencer numbers the die's global phases from it. The
table entry of the phase is written with the absent code instead, which
gives it no slot in the next configuration, on every die alike.

* For each live local phase, ``kvr_enum_fault`` compares
  ``prot_phase_fault_i`` with the phase's table entry
  (``seq_local_charge_i``). A faulted phase whose entry holds a charge time
  is written absent. A phase whose fault is clear, whose entry holds the
  absent code and which had a charge time in RUN before, is written back
  with that time. The die keeps the last present entry of each live phase
  for this.
* The die writes the entry itself with a TABLE frame on its enumeration
  port. The id is ``{index, epoch}``, and the payload holds g, the time or
  the absent code, and a clear last bit. g is ``enum_first_phase_o`` plus
  the live phases below the phase on its own die.
* It writes one entry a frame, lowest local index first, only in RUN with
  ``seq_done_i`` high and only while it holds no pending configuration
  (``enum_commit_busy_o`` low). After each write it waits 4,095 cycles,
  which covers the update of its own entry.
* Every die in RUN or holding a grant writes the entry when the frame is
  delivered, the sender included, so every table and checksum changes alike.
  A pending computation starts again on the new table (see the sequencer
  specification, Table transfer).
* The leader takes every TABLE frame delivered from another die, and its own
  entry write, as an entry write. 64 cycles later, once the checksum holds
  the entry, and once no commit of its own is in progress, it starts a
  commit with the members in force and A = 0. N of that commit is one lower
  for a removed phase and one higher for a phase written back, and the
  stack re-slots at its F.

The share unit's live count drops the phase at the latch, because
``kvr_top`` feeds it the present live phases without the faulted ones.
Until the switch the phase keeps its slot in force and is tri-stated by
the protection unit, so the slot stays empty for that time.

We chose to put a phase back when software clears its OC bit (FAULT is
write-one-to-clear). The other fault bits let the phases switch again as
soon as they are cleared, so software that clears an OC bit expects the
phase back too. A die reset would take the die's other phases out of the
stack for a drop and an add commit, and its rejoin keeps the absent entry
(see Rules not built yet). The cleared phase stays tri-stated, without a
slot, until the switch of the commit that adds it.

Special cases:

* A latch while the die holds a pending configuration waits for the switch,
  or for the end of that configuration without GO. The write follows, and
  the leader commits again.
* The leader may start a commit just as a member writes, before the member
  holds its CONFIG. ACTIVE goes ahead of CONFIG, and CONFIG wins the bus
  against TABLE (type 1 against 13). Either the write is delivered first,
  and the CONFIG, loaded a frame later, carries the new checksum, or the
  CONFIG is delivered first and the write restarts every pending
  computation. Either way the dies switch into the same slots, and the
  leader commits once more.
* The leader's own phase is handled the same way. Its own write starts its
  commit.
* A latch on the last active phase of a die in a shed configuration brings
  back every live phase, because the commit has A = 0, and the share unit
  sheds again from there. A die whose every phase has faulted stays a
  member with no present phase, sends heartbeats and can lead.
* A phase absent at charging, or latched before RUN, has no saved time and
  is never written back.

The time from the latch to the commit's F, when no frame is lost and no
other commit replaces the one started, is as follows. A commit's F lies 672
to 679 frames after its start, the TABLE frame lasts 1,152 cycles at the
reset bit time, and the request rises 2 cycles after the latch.

=======================================  ====================================
case                                     latch to F
=======================================  ====================================
no commit pending at the die or leader   679 frames + 1,218 cycles + bus wait
commit pending at the die or leader      1,358 frames + 1,218 cycles + bus
                                         wait
second phase of a die within 4,095       as above + 4,095 cycles
cycles of its first write
=======================================  ====================================

The bus wait is the time the TABLE frame loses arbitration, which it does to
every other frame type. ``stack_fault_oc_reslot`` and
``stack_fault_oc_pending`` measure the first two rows.

Rules not built yet
-------------------

* SYNC mode changes, which will start commits of their own.
* A die that rejoins at an index that owns entries is assumed to have the
  same live phases as the entries. A different die with another live count
  at that index would be granted the old entries. A die reset loses its
  saved charge times, so a phase written absent stays out after the rejoin
  until the next start-up.
* Join needs a non-zero ``SHARE_INTERVAL``, because its waits are counted in
  it.
* A joiner takes TABLE from any die, because a TABLE frame carries the
  owner of the entry and not the sender. A new leader's TABLE pass can
  therefore make a joiner of the old leader report. The joiner still takes
  no CONFIG of the new leader, so it is never switched on by it.
* Every die keeps only the last JOIN it heard. With three or more joiners in
  one interval, a JOIN between two with the same id hides the first from the
  leader's no-answer rule, and only the give-up rule of the leader and the
  joiners' own rule remain.
* A follower whose leader is lost during charging waits up to the charge
  timeout. Its sequencer may stay in its walk.
* The own-index rule does not check the granted index of GRANT or the id
  of REPORT.

Verification
------------

``dv/tests/tb_enum.sv`` connects 1 to 8 ``kvr_enum`` instances through a
frame-level bus model (arbitration by lowest type, id and payload, delivery
to every die with ``rx_own`` for the sender, 1,152 cycles a frame, loss at
one receiver) and a ring model (a token hop of 1,152 cycles, RIN stuck high
or low). Each die has its own clock (-159 to +132 ppm), phase offset and
reset. A SHARE stand-in sends a heartbeat every 32,768 cycles from each
running die, and a sequencer stand-in raises ``seq_done_i`` 3,000 to 7,000
cycles after each charge start, unless ``seq_charge_abort_o`` stops it
first. It reports M, which is N less the phases
the test makes absent, and raises its next-ready flag 147,510 cycles after
every ``enum_cfg_start_o``. The sequencer stand-in also holds a charge-time
table, built at START from the live phases in global order (1,000 + 13 x
phase cycles), written from every TABLE frame while the die runs or holds a
grant, appended with 1,500-cycle entries on ``enum_join_add_o`` and sent
entry by entry on ``enum_table_send_o``. Its checksum is the low byte of the
sum of owner x 37 + time + phase x 11 over the entries. In the join tests a
lock stand-in raises ``lock_locked_i`` eight frames after
``enum_acquire_o``, and in the other tests it stays low. The frame starts
come from one counter on the
reference clock, restarted by any align, as lock would keep them. The
expected results come from a reference
in the testbench that follows the rules above: the starter is the sender of
the first CLAIM, indices follow the ring from it, and the ring ends at the
first die whose RIN is stuck. On every die the testbench also checks that
the live and active masks are 0 in JOIN, except while the die holds a grant
and in the cycle after its switch, that ``enum_acquire_o`` falls only with
the die in RUN, and that a follower holding a CONFIG without its GO has no
active phase in the frame start cycle of F (F decoded from the CONFIG).
``kvr_enum_checker`` is bound to every instance. The sequencer stand-in
reports every local entry as absent, so ``kvr_enum_fault`` writes no entry
in these tests. In ``enum_leader_entry`` the sequencer stand-in sends the
entry write itself, as ``kvr_enum_fault`` would. Faulted phases are tested
at the top level (``tb_stack``), where ``kvr_enum_checker`` is bound to the
unit of every die as well.

========================  =========================================================
test                      stimulus and expected result
========================  =========================================================
enum_single               one die, D = 1, N = 4, index 0, leader, RUN
enum_single_p1            one die with one phase and ``MAX_DIES`` = 1
enum_single_stuck         one die with a stuck RIN, the ring timeout gives D = 1
enum_common2 to 4         2, 3 and 4 dies from one reset with random live masks,
                          indices in ring order, agreement on D, N and frame
                          numbers
enum_stuck_starter        RIN of the starter stuck high, D = 3 by ring timeout
enum_stuck_other          RIN of the third die in ring order stuck low, D = 2,
                          the dies behind it join
enum_reset_mid            a follower reset after taking the token, it joins
enum_p1                   protocol case P1 with ``MAX_DIES`` = 3
enum_p2                   protocol case P2
enum_claim_missed         CLAIM and ANNOUNCE lost at the last die until it claims
                          as a second starter at index 0, three dies in RUN with
                          distinct indices
enum_absent               two dies, one phase reported absent at charge, every die
                          runs with N = M
enum_drop3, 8             3 and 8 dies, the heartbeats of the last die stop, the
                          leader's commit starts 2 to 4 intervals later, drops it,
                          and every other die switches at the same F
enum_p3                   protocol case P3, index 1 leads after the claim window
enum_p5                   protocol case P5, the queued ACTIVE and CONFIG are never
                          sent
enum_p9                   protocol case P9
enum_p4                   protocol case P4 at four dies, the commit that drops
                          index 3 is replaced when index 2 goes silent, and only
                          the last epoch is switched to
enum_go_lost              the GO of a drop commit is lost at index 1, which
                          tri-states at F, the leader commits again on its
                          older-epoch SHARE, and both switch at the new F
enum_join_follower        index 2 is reset, is dropped, and joins again at
                          index 2 with its old first phase and no entries
                          appended, and no other die tri-states meanwhile
enum_survivor2            as enum_join_follower with two dies, so the leader hears
                          only its own frames and keeps its phases on throughout
enum_outage               the DATA pin of index 2 opens just after its SHARE and
                          closes 2.25 intervals later. It tri-states within two
                          intervals, sends a re-add ACK, and the leader's one
                          commit (epoch 1, every member) turns it on again
enum_leader_outage        as enum_outage with the leader's pin, open for 3.25
                          intervals, and _d2 with two dies. The leader
                          tri-states and releases SYNC after three intervals,
                          and leaves RUN for JOIN at its first read-back after
                          the close, with acquire high. The others elect index
                          1, whose first commit drops index 0 under epoch 1,
                          and the old leader joins again at index 0. No other
                          die tri-states or leaves RUN, and the old leader
                          starts no commit and sends no CONFIG
enum_leader_entry         as enum_leader_outage, and index 2 writes its first
                          entry absent with a TABLE frame once the leader is
                          deaf, which dies 1 and 2 take. The end state holds one
                          table checksum
enum_leader_return        lines _claim, _go, _switched and _d8. The leader's pin
                          opens after its SHARE, the leader is off within three
                          intervals and no die claims before, the others elect
                          index 1, and the pin closes once index 1's LEADER_CLAIM
                          is delivered, once its GO is, or after its switch (_d8
                          has eight dies and closes at the GO). The old leader
                          leaves RUN for JOIN at its first read-back and sends
                          no CONFIG from then on, no other die leaves RUN, and
                          every die ends in RUN with index 1 leading
enum_own_index            the SHARE stand-in of index 2 sends once with index 1.
                          The die at index 1 leaves RUN, is dropped, and joins
                          again at index 1
enum_pull_cut             nothing index 2 sends reaches the bus while it still
                          receives, and its frames fail to read back. It
                          tri-states within two intervals, joins, and gets back
                          in once its frames reach the bus again
enum_join_leader          the leader is reset, index 1 leads and drops it, and
                          the old leader joins again at index 0
enum_join_collide         indices 2 and 3 of four dies are reset together, the
                          bus is held until both have JOIN requested, and both
                          join one after the other
enum_checksum             the table of index 1 is changed, it answers the shed
                          commit with JOIN and no ACK, is dropped and joins again
                          at index 1 with the leader's table
enum_join_go_lost         protocol case P8, the GO of the add commit is lost at
                          the joiner, which stays off at F, waits for its drop and
                          joins again at the same index with a second TABLE
enum_p11                  protocol case P11, the last two dies are reset together
                          with equal nonce bits [7:3] and lock held until the
                          drop commit is in force. The bus is held until both
                          have JOIN requested with one id, and the leader's
                          requests are held back until both are delivered. Both
                          join with distinct indices and the leader's frame
                          number
enum_p12                  protocol case P12, as enum_p11 with the second JOIN
                          lost at the leader. A second JOIN of that die with the
                          lost JOIN's nonce and attempt fails the test
enum_p13                  protocol case P13, the last TABLE entry is lost at the
                          first die to take a grant while the second waits. The
                          first holds its grant for at least 2^21 cycles less two
                          intervals, gets the same index again, and both join
enum_p14                  protocol case P14 at four dies, indices 2 and 3 are
                          reset, and the leader is reset once one of them holds a
                          grant. Index 1 leads and grants that index to another
                          die, the holder takes no CONFIG of it, runs out its
                          grant, and all four end in RUN with distinct indices
enum_shed                 a shed commit with A = L - 3, a second request during
                          it is ignored
enum_active_lost          as enum_shed with the first ACTIVE lost at index 1,
                          which sends no ACK until the repeat
enum_twin_starters        dies 2 and 3 of four share clock, reset and a forced
                          pool, and their equal CLAIMs are one frame. A void ENUM
                          is delivered, whichever die sends it, and the end
                          holds one leader, unique indices and agreement, with
                          all four in ring order from the last starter when every
                          die runs
enum_twin_enum_lost       as enum_twin_starters with dies 0 and 2 as the twins.
                          Each starter hears one index-1 ANNOUNCE, the followers
                          do not hear each other, the first ENUM is lost at the
                          other starter, and that starter's ENUM is held 3,000
                          cycles. A walk must be stopped by the void
enum_twin_reset           dies 0 and 2 as the twins, die 2 reset for 1,000 cycles
                          once its token is out. A follower voids on the index
                          clash
enum_twin_start_first     three dies, 0 and 2 as the twins, the first ENUM lost
                          at the other starter, whose frames are held until the
                          first starter's START. The other starter must be in
                          CHARGE then, and voids on that START
enum_shed_full1, _2       three dies, a shed commit each round and a full switch
                          on every die before the GO, after it, at the commit's
                          own F or not at all, with A in force 0 or not. A full
                          switch overrides the held shed commit: a die with the
                          GO takes the epoch at F with A 0 and N of the full set
                          and no ``enum_cfg_switch_o``, a die without it drops
                          the commit, and no die tri-states. The leader cancels
                          its own commit when an ACK was missing at its frame
                          start before the switch. Added rounds put the
                          followers' switch at F and the leader's a frame later,
                          and the reverse, lose the GO at index 1 (dropped at F
                          with no tri-state, then the newer-epoch tri-state and
                          the recommit), and lose the ACK of index 2 at the
                          leader (cancel, then a commit of the full set with a
                          newer epoch that the followers take in place of the
                          held CONFIG). Each die's cancels, switches, A, epoch
                          and the frame it changes, N, busy flag, tri-state and
                          ``enum_shed_held_o`` in every cycle must match
enum_shed_full_late_ack   as enum_shed_full1, with the full switch on every die
                          at the leader's first frame start after the last ACK
                          of its shed commit came in, with A in force 0 and not
                          0. The leader must cancel its commit, and no die may
                          take its GO or epoch
enum_recommit_old_epoch   phases shed, then the GO of the next shed commit lost
                          at one die. The recommit's ACTIVE and the pending A on
                          every die must be 0, and every die ends with every
                          phase on in the recommit's epoch
enum_recommit_readd       as above, with the last die deaf until it asks to be
                          re-added
========================  =========================================================

In ``enum_twin_starters`` the bus model delivers equal frames requested
in the same cycle as one frame, own at every sender, and the index
properties wait until the dies have taken the void ENUM.

In the P11 to P13 tests the testbench fails whenever two dies hold a
grant of one index at once. In P11 and P12 it forces the entropy pool
register of both dies until both are in JOIN, so that their first
nonces share bits [7:3] and differ above. The join tests end with every die
in RUN on one epoch, the full member map,
N of every member's live phases, phases on, one leader, distinct indices, the
same table checksum and the same frame number, sampled mid-frame. The shed
tests check A, the leader and the on-time of the pending configuration at
every die, A in force after the switch, and one commit only.

Every test also checks unique indices, one index-0 leader, indices below D,
one align and one soft-start per running die, and that every die ends in RUN
or JOIN. The run-time tests use 284-cycle frames and check that every
switching die switches at F, 672 to 680 frames after the commit start, into
the expected epoch, members and N, that no die switches before its
sequencer stand-in is ready, and that two dies with phases on always hold
the same epoch and N, unless both are on the full set of a full switch with
no commit switched since. In ``enum_shed_full1`` and ``_2``
``enum_shed_held_o`` is compared in every cycle with the rule, except the
two cycles after a frame start, a commit start or a change of
``enum_run_o``, where either cycle of an edge is taken.
``kvr_enum_checker`` asserts that a die switches only with a GO for that
epoch and frame seen on the bus, that the epoch changes
only at a switch or when a joiner takes its grant, that a leader's commit
takes the epoch one above the newest it knows, and that a die leads only at
the end of a claim window with no lower LEADER_CLAIM heard. It also asserts
that every ACK is requested while the die holds the ACTIVE of the epoch
acknowledged, that only a leader requests GRANT, that ACTIVE is requested
only in a commit, that ``enum_acquire_o`` and ``enum_joining_o`` are high
only in JOIN, that JOIN is left only for RUN at a switch, and that a joiner
holding a grant starts a configuration only from a CONFIG of its granting
leader. For
faulted phases it asserts that the unit's four frame registers never hold a
frame at once, that an entry write is held unchanged until ``tx_done_i``,
that it starts only in RUN with no pending configuration, that it carries
the die's index and a clear last bit, and that an entry commit starts only
at a leader with a write waiting.

==========================  =================================================
top-level test              stimulus and expected result
==========================  =================================================
stack_fault_oc_reslot       a follower's phase latches OC, the TABLE frame
                            writes the absent code at its global phase, and
                            every die runs with N one lower and the phase
                            out, within the first row of the table above
stack_fault_oc_readd        as above, then the fault is cleared, the TABLE
                            frame carries the phase's measured charge time,
                            and N and the phase's turn-ons come back
stack_fault_oc_pending      the leader's own phase latches while the commit
                            that removes a follower's phase is pending, its
                            write starts after that switch, and a second
                            commit leaves N two lower
stack_shed_oc,              a follower's phase latches OC in a stack that
sweep_shed_oc_d4p2          sheds, and the commit that removes it has A = 0
==========================  =================================================

In ``enum_pull_cut`` the bus model keeps every request of the die out of
arbitration while the die still receives, and the testbench pulses
``link_own_fail_i`` once a frame time while a request waits. The bus model
never delivers the frames of a die with an open pin, to itself either, so
such a die reads back nothing.

Start-up with close clocks is swept in ``dv/tests/sweep/startup_sweep.list``,
which ``startup_sweep.py`` writes. It holds 200 start-ups of 4 and 8 dies
with one or two phases and every clock within 10 ppm of the others
(``+ppm_spread=10``), the 40 start-ups of 8 dies again with noiseless
converters (``+noiseless``), and 60 start-ups of 4 dies at 8, 7, 4 and 77
ppm, each on its own seed. Every line runs the start-up checks of
``tb_stack``, including unique indices among the dies in RUN, on the
enumeration that was not voided, and then observes 4 leader frames. The
results below were measured with ``make sweep`` in the event simulator.

=========================================  =======  =======  ==============
start-ups                                  noise    run      unique indices
=========================================  =======  =======  ==============
10 ppm, 4 dies, one phase                  none     80       80
10 ppm, 4 dies, two phases                 none     80       80
10 ppm, 8 dies, one phase                  none     20       20
10 ppm, 8 dies, two phases                 none     20       20
10 ppm, 4 and 8 dies, one and two phases   1 LSB    200      200
=========================================  =======  =======  ==============

The noiseless rows were run before the noise was added to the testbench, on
the RTL before its last change (a voided tag is forgotten at the end of the
listen window). The three start-ups that failed before (seeds 3083, 3165
and 3181, one-phase dies sampling in the same cycle of 32) each voided one
enumeration and then gave unique indices, seed 3181 on a ring that was
symmetric about its two starters. No other start-up voided. With the noise
on, no start-up of the 200 voided, because the sample values alone part the
pools. The 40 ``+noiseless`` lines of the list are the noiseless 8-die rows
above and were not run again under their own names, and the 60 lines at 8,
7, 4 and 77 ppm were not run again.

After the walk abort and the follower and repeated-announcement voids were
added, we ran 25 lines again in the event simulator: the three former
failures, the noiseless lines of seeds 3165 and 3181, and 20 other
close-clock lines (15 of 4 dies, 5 of 8) drawn with ``shuf``. All 25 gave
unique indices. The noiseless lines of seeds 3165 and 3181 voided two
enumerations and one, and no other line voided. The other 175 lines were
not run again. The stack testbench of this revision calls
``reslot_full_recent``, which is no longer defined, so these runs used a
copy with that function restored.

In P3 the testbench drops the first LEADER_CLAIM of index 1 at index 2. In
P5 the LEADER_CLAIM and CONFIG frames of index 1 are lost at index 2 until
both lead, and the bus is then held until both have ACTIVE or CONFIG
requested. In P4 the heartbeats of index 3 stop, the DATA pin of index 2
opens once the drop commit has started, and the first CONFIG without index 2
is lost at index 1. In P9 the follower's DATA pin opens, so it neither sends
nor hears, and the test checks that it tri-states within two intervals and
before the drop commit. P6, P7 and P10 have no unit test yet.

In P2 the testbench drops die 0's frames at die 2 and hides their line
activity, and releases die 2 once die 0 is the starter. With the seed in the
list, die 2 takes the token, misses ENUM and START, and joins when it hears
SHARE.

The test bus model delivers a frame whose sender was reset during it, where the link
would flag and discard it.
