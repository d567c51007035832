Enumeration and die state
=========================

The enumeration unit (``kvr_enum``) owns the die state. It takes a die from
reset to RUN by the start-up rules of the bus protocol: contention on the
bus, one token round on the ring, announcements, ENUM, charging and START.
``kvr_enum`` is the unit's top and holds two modules along the protocol's
own boundary. ``kvr_enum_start`` takes the die from reset to RUN or JOIN and
holds the entropy pool (``kvr_enum_entropy``). ``kvr_enum_run`` holds the
frame number and everything that happens in RUN.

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
5     RUN      The die regulates and counts frames.
6     JOIN     The die stays tri-stated (live mask 0) and waits. The join
               sequence is not built yet.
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
* A die that takes a token samples its live mask, takes the die count as its
  index and the phase count as its first global phase, forwards the token
  with one die and its live count added, and requests ANNOUNCE.
* The starter records every ANNOUNCE with its own tag (index from the id,
  end phase from the first phase plus the live count). When its token
  returns it waits until the unbroken run of announced indices from 0
  reaches the token's die count, because the token can overtake the last
  ANNOUNCE. The ring timeout ends that wait and also ends a ring whose token
  never returns.
* The starter then sets D to the run length and N to the end phase of the
  last die of the run, requests ENUM and enters CHARGE. A RING die that
  receives the ENUM of its tag with an index below D enters CHARGE and
  pulses ``seq_charge_start_o``. The leader pulses it when its own ENUM is
  delivered, so every die starts the walk on the same frame.
* The leader requests START once ``seq_done_i`` is high after having been
  low since its charge start.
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
ENUM      [23:20] D, [19:14] N, [11:0] tag
START     [23:20] D, [19:14] N, [11:0] tag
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
FOLLOW              Lower CLAIM or ANNOUNCE: follow. ENUM of its tag: join.
                    Lower ENUM: join. START or SHARE: join. Token with its
                    tag or a lower one: take.
RING, not leader    Lower CLAIM or ANNOUNCE: follow. ENUM of its tag: CHARGE
                    with an index below D, join otherwise. Lower ENUM,
                    START, SHARE: join. Lower token: take.
RING, starter       CLAIM: follow if lower, otherwise send CLAIM again.
                    ANNOUNCE: record its own, follow a lower one, answer a
                    higher one with CLAIM. ENUM: join if lower, otherwise
                    CLAIM. START or SHARE: join. Own token: close the ring.
                    Lower token: take.
CHARGE or START     Lower CLAIM or ANNOUNCE: follow. The leader repeats ENUM
                    on a higher CLAIM or ENUM. Lower ENUM: join. START of
                    its tag with an index below D: RUN, any other START:
                    join. SHARE: join, except at the leader. Lower token:
                    take.
RUN, JOIN           nothing
==================  =========================================================

Frame types that are not listed are ignored from FOLLOW on. A token whose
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
seed must come from each die's own oscillator. ROUT toggles every 64 cycles
in LISTEN and CONTEND. The die counts its own cycles over every 16 RIN
toggles and XORs each count into a 32-bit LFSR (x^32 + x^22 + x^2 + x + 1)
that steps every cycle. The two low bits of every valid current sample are
folded in as well. The backoff is drawn on entering CONTEND and the nonce at
the end of the backoff, so both are new on every try. Two starters whose
tags are equal cannot be told apart by followers, and we assume distinct
tags, as the protocol assumes distinct nonces.

Live phases
-----------

A local phase is live when ``phase_en_i`` is set, ``share_absent_i`` is low
and ``prot_phase_fault_i`` is low. The mask is sampled when the die takes
the token or becomes the starter, and is cleared when it follows another
tag, joins or times out. Live phases take consecutive global numbers in
local index order from ``enum_first_phase_o``. Before RING and in JOIN the
live mask is 0, so every phase is tri-stated.

Outputs
-------

====================  =======================================================
output                value
====================  =======================================================
enum_index_valid_o    high in RING, CHARGE, START and RUN
enum_leader_o         starter or leader flag, with a valid index
enum_dies_o           D from ENUM or START, 0 before
enum_phases_o         N from ENUM or START, 0 before
enum_live_mask_o      sampled live mask
enum_active_mask_o    live mask in RUN, 0 otherwise
enum_epoch_o          0
enum_run_o            high in RUN
ring_toggle_o         high in LISTEN and CONTEND
====================  =======================================================

Rules not built yet
-------------------

The run rules come with the stack work. RUN and JOIN ignore every frame, so
they slot in as new actions of those two states.

* SHARE heartbeat counting, and LEADER_CLAIM after three missed leader
  heartbeats, with re-election.
* Two-phase configuration commits (CONFIG, ACK, GO) and epochs other than 0.
* Join (JOIN, GRANT, TABLE, REPORT). A die in JOIN waits tri-stated.
* The rule that a die tri-states after two ``SHARE_INTERVAL`` of DATA
  silence.
* Shedding. The active mask equals the live mask in RUN.
* A follower whose leader is lost during charging waits up to the charge
  timeout. Its sequencer may stay in its walk, which the stack work has to
  cover.

Verification
------------

``dv/tests/tb_enum.sv`` connects 1 to 4 ``kvr_enum`` instances through a
frame-level bus model (arbitration by lowest type, id and payload, delivery
to every die with ``rx_own`` for the sender, 1,152 cycles a frame, loss at
one receiver) and a ring model (a token hop of 1,152 cycles, RIN stuck high
or low). Each die has its own clock (-159 to +132 ppm), phase offset and
reset. A SHARE stand-in sends a heartbeat every 32,768 cycles from each
running die, and a sequencer stand-in raises ``seq_done_i`` 3,000 to 7,000
cycles after each charge start. The expected results come from a reference
in the testbench that follows the rules above: the starter is the sender of
the first CLAIM, indices follow the ring from it, and the ring ends at the
first die whose RIN is stuck. ``kvr_enum_checker`` is bound to every
instance.

==================  =========================================================
test                stimulus and expected result
==================  =========================================================
enum_single         one die, D = 1, N = 4, index 0, leader, RUN
enum_single_p1      one die with one phase and ``MAX_DIES`` = 1
enum_single_stuck   one die with a stuck RIN, the ring timeout gives D = 1
enum_common2 to 4   2, 3 and 4 dies from one reset with random live masks,
                    indices in ring order, agreement on D, N and frame
                    numbers
enum_stuck_starter  RIN of the starter stuck high, D = 3 by ring timeout
enum_stuck_other    RIN of the third die in ring order stuck low, D = 2,
                    the dies behind it join
enum_reset_mid      a follower reset after taking the token, it joins
enum_p1             protocol case P1 with ``MAX_DIES`` = 3
enum_p2             protocol case P2
==================  =========================================================

Every test also checks unique indices, one index-0 leader, indices below D,
one align and one soft-start per running die, and that every die ends in RUN
or JOIN. Of the protocol's cases only P1 and P2 fall in start-up. P3 to P10
need heartbeats, commits, join or SYNC and wait for the stack work.

In P2 the testbench drops die 0's frames at die 2 and hides their line
activity, and releases die 2 once die 0 is the starter. With the seed in the
list, die 2 takes the token, misses ENUM and START, and joins when it hears
SHARE.

All eleven tests pass in the event simulator and in Verilator. The test
bus model delivers a frame whose sender was reset during it, where the link
would flag and discard it.
