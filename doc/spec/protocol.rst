Bus protocol
============

The dies agree on indices, D, N, the leader and the slot configuration only
through frames on DATA and the token on the ring. We model-checked these rules
with two Murphi models before the link and enumeration RTL was written. The
start-up model (``model/kvr_bus.m``) covers contention, the ring, ANNOUNCE,
ENUM and START. The run model (``model/kvr_run.m``) covers heartbeats,
configuration commits with ACTIVE, join with its two GRANTs, TABLE and
REPORT, re-election, a latched OC phase and the line faults. ``make model``
runs both.

Start-up
--------

A die leaves LISTEN when the bus has been quiet for the listen window and
sends CLAIM with a fresh nonce. Contention and the ring follow one rule: the
lowest starter nonce heard before RUN wins.

* A die whose own CLAIM is delivered, and which has heard no lower nonce,
  becomes the starter with index 0. It sends the token ``(1, own live
  phases, nonce)`` and announces itself.
* A die that hears a CLAIM follows that nonce and withdraws its own request.
  A die that already follows a nonce, or holds an index, switches to a lower
  nonce when it hears one and drops its index. It ignores higher ones.
* A starter that hears a higher CLAIM, or an ANNOUNCE or ENUM of a higher
  starter, sends its own CLAIM again so that the other starter yields.
* A die takes a token with the nonce it follows, or a lower one, as its
  index and first global phase, forwards the token and sends ANNOUNCE. It
  discards a token with a higher nonce, and a token whose die count already
  equals ``MAX_DIES``.
* ANNOUNCE, ENUM and START carry the starter's nonce tag, and a die acts on
  them only for the nonce it follows. A lower tag is handled as a lower CLAIM.
* The starter sends ENUM when the token returns or the ring timeout expires.
  D is the length of the unbroken run of announced indices from 0, and N is
  the end of the last of them. The die map of the ENUM is therefore always
  ``0`` to ``D-1``. A die with an index at or above D, or with no index, joins.
* A starter in READY answers a higher CLAIM or a higher ENUM by repeating its
  own ENUM. A die in STARTER or READY that hears a lower ENUM joins.
* The leader sends START when charging ends. START carries D and N, and a
  READY die with the leader's nonce and an index below D enters RUN.
* LISTEN, CONTEND, FOLLOW, RINGED and STARTER dies that hear START or SHARE
  join, because a stack is already running. A READY follower that hears
  SHARE has missed START and joins as well.
* Two dies with equal nonces are one CLAIM on the line and both become
  starters with one tag. A starter or READY leader that hears another die's
  ENUM, ANNOUNCE of index 0, second ANNOUNCE of an index it has recorded, or
  CLAIM carrying its own nonce, or a READY leader that hears another die's
  START of its tag, has met the other one, because such frames
  reach it as another die's only when they differ from its own in content
  or time. A RINGED or READY follower that hears another die's ANNOUNCE of
  its own tag and index has met the other starter's follower at the same
  index. Either sends a void ENUM (D = 0) with its tag. At its delivery every FOLLOW, RINGED, STARTER and READY die of
  that tag returns to LISTEN and ignores frames and tokens of the voided
  tag until its listen window ends. While it holds a voided tag, a LISTEN
  or CONTEND die also ignores CHARGE and SKIP frames, which a walk of the
  voided enumeration can still send. Any die that leaves READY for anything
  but RUN stops its charge walk. The die that heard the other starter folds
  that frame into its entropy pool, so the next contention has distinct
  nonces.
* Charging starts only once the bus has been quiet for a guard after ENUM,
  and a die that an ENUM of its own tag leaves out waits the same guard
  before it joins, so a void ENUM requested at the first ENUM always
  arrives before any die charges or joins.

What each state accepts in the start-up model:

========  ===============================  =================================
state     acts on                          ignores
========  ===============================  =================================
LISTEN    CLAIM, token, ANNOUNCE, ENUM,    none
          START, SHARE
CONTEND   all frames, token                none
FOLLOW    lower or equal tags, START,      higher tags
          SHARE, token
RINGED    lower tags, own ENUM, START,     higher tags, token of own nonce
          SHARE
STARTER   every CLAIM, ANNOUNCE and ENUM,  higher token
          own or lower token
READY     lower tags and token, own ENUM   higher tags at a follower, higher
          and START, higher CLAIM or ENUM  token, SHARE at the leader
          at the leader
RUN       none                             every enumeration frame and token
========  ===============================  =================================

Void ENUMs are outside the table. LISTEN and CONTEND ignore them, and every
other state before RUN returns to LISTEN on one of the tag it follows.

Where two starters with one tag see the same ring from both sides, their
frames can stay identical and in step, and they reach RUN as one stack
seen twice. The own-index rule then parts them at run time (see Heartbeats
and line faults), within the bound that the enumeration specification
states (Twins in RUN).

Run
---

Every running die sends SHARE once per ``SHARE_INTERVAL``, and SHARE is the
heartbeat. The leader counts missed heartbeats per die, and every follower
counts missed leader heartbeats.

A die requests its first SHARE 2,048 cycles after it enters RUN, or one
interval after when ``SHARE_INTERVAL`` is below 8, and each later SHARE one
interval after the previous request. The first frame comes early because
the share loop is the only force that keeps the dies' on-times together.
Every die integrates its own error sample, so until its share error starts
the on-times of dies with different ADC offsets drift apart by KI times the
offset difference at every error sample, and the current they drive into
one another grows with the square of that time. With the first frame one
interval after RUN, a stack at the reset KI and interval could reach the OC
limit before any SHARE was on the bus. The 2,048 cycles hold two frames at
the longest period, so the first SHARE carries a die report of a whole frame
in RUN.

The rule changes only when the frames leave:

* The dies enter RUN together, so their first requests meet as their later
  ones do. At 8 dies the first frames hold the bus for about 10,000 cycles.
* Every later SHARE leaves 2,048 cycles later in its interval than before.
  The heartbeat counts and the deaf rule run on their own interval ticks
  from RUN and still see one SHARE an interval.
* A joiner enters RUN alone at the switch of its add commit, so its first
  SHARE leaves 2,048 cycles after that switch and its later ones keep that
  spacing from the other dies' frames.

The run model steps time in whole intervals, so the early frame falls in
its first step and the model is unchanged.

Configuration commit
~~~~~~~~~~~~~~~~~~~~

A commit has two phases on the bus. Both use the CONFIG frame type, with a GO
bit in the payload.

#. The leader sends ACTIVE and then CONFIG, both with the id ``{leader
   index, new epoch}``. ACTIVE carries the active count A of the new
   configuration and the leader's on-time. CONFIG carries the member map, the
   activation frame F and the checksum of the charge-time table and
   live-phase map that the configuration is built from. The leader repeats
   both until every member has acknowledged.
#. A member takes a CONFIG as its pending configuration only while it holds
   the ACTIVE of the same epoch and leader, and then acknowledges with ACK,
   which names the epoch and the leader. A member that missed the ACTIVE
   stays silent until the repeat. A member whose own table checksum differs
   sends JOIN in place of ACK and fetches the table again.
#. Once every member has acknowledged, the leader sends CONFIG with GO set
   before F.
#. At frame F, a die holding GO switches N, the permutation and the slot
   length. A die holding the CONFIG but no GO tri-states its phases. It
   turns them on at a later frame start, once it holds the configuration in
   force.
#. If the ACKs are not complete before F, the leader replaces the commit
   with a new epoch before F. An epoch is used for exactly one configuration.

A die holding a GO accepts no other CONFIG until its F has passed, and a leader
holding a CONFIG of another leader starts no commit of its own until that F
has passed. A die that sees a frame with a newer epoch than it holds
tri-states its phases until it has that configuration.

Run frames
~~~~~~~~~~

The id of SHARE, ACK and LEADER_CLAIM is ``{index, epoch}`` with the
sender's epoch in force. CONFIG carries the new epoch in its id instead,
because the epoch in force does not fit beside the member map and F. F is
always a multiple of 8 and less than 1,024 frames ahead, so ``F[9:3]``
names it.

============  ================================  ==============================
frame         id                                payload
============  ================================  ==============================
ACTIVE        leader index, new epoch           [23:18] active count A (0 for
                                                every live phase of the
                                                members), [17:0] leader
                                                on-time, 10.8 counts
CONFIG        leader index, new epoch           [23] GO, [22:15] member map
                                                (bit k for index k), [14:7]
                                                table checksum, [6:0]
                                                ``F[9:3]``
ACK           own index, epoch in force         [23:19] epoch acknowledged,
                                                [18:16] leader index, [15]
                                                re-add (a deaf die that
                                                hears the line again)
LEADER_CLAIM  own index, epoch in force         [23:19] newest epoch used or
                                                heard
============  ================================  ==============================

Unused payload bits are 0. The lead from the first CONFIG to F
(``KVR_COMMIT_LEAD``) is 672 frames at the shortest frame period: 128 for
CONFIG, the ACKs and repeats, 528 for the worst permutation search at
N = 32 and 16 for the GO. GRANT, TABLE and REPORT are defined with join.

A commit that changes the member map (a drop or a join) sets A to 0, so every
live phase of the new members is on. A shed commit keeps the members and
sets the A that the leader's share unit asked for. A commit that replaces
one of the leader's own commits keeps that commit's A.

Heartbeats and line faults
~~~~~~~~~~~~~~~~~~~~~~~~~~

* SYNC loss starts fallback timing only. It never starts an election.
* A follower sends LEADER_CLAIM after three missed leader heartbeats.
* A commit drops a die only after three missed heartbeats of that die.
* A die that reads back none of its own frames for two ``SHARE_INTERVAL``
  (three at the leader, whose heartbeat can wait an interval for a timed
  start) is deaf and tri-states its phases. This is always before the leader
  can drop it, or before a follower can claim the lead, so a die with an
  open DATA pin never keeps old slots next to a new configuration. After
  two intervals without a read-back no die claims or commits, the leader
  included. A die that reads back its own frames keeps switching
  however silent the others are, so any die can drop out without taking the
  rail down.
* A deaf die that hears the line again sends ACK with the re-add bit, and
  the leader commits again with the members in force. The die switches on
  at that F, or joins if the CONFIG leaves it out. A deaf die that receives
  other dies' frames while its own fail to read back joins at once.
* A running die that receives SHARE, ACK, LEADER_CLAIM, ACTIVE or CONFIG with
  its own index from another die leaves RUN and joins, so a duplicate index
  does not persist once the two dies' payloads differ.
* A die that receives a CONFIG without itself in the member map tri-states
  and joins.

Re-election
~~~~~~~~~~~

A die whose own LEADER_CLAIM is delivered is a candidate until the claim
window ends, and then leads. A candidate or leader that hears a lower
LEADER_CLAIM, or a CONFIG from a lower index, follows that die and withdraws
its own CONFIG, GO and TABLE requests. A candidate or leader that hears a
higher one sends LEADER_CLAIM again. The new leader's first commit drops the
old leader.

A leader that was deaf and hears the line again drops its own commit whose
GO has not gone out and waits before it commits again, for 680 frames and
then three intervals, so that any commit a new leader made meanwhile has
passed its F and its epoch has been heard. While it waits it takes another
leader's CONFIG as a member does, and joins when that CONFIG leaves it out. Every leader commits under the next epoch
after every epoch it has used or heard, including the epochs in the ids of
ACTIVE and CONFIG, so no two leaders use one epoch unless one of them missed
every frame that carried it.

Join
~~~~

A die that leaves reset into a running stack, or leaves RUN because it was
dropped or its checksum differs, joins. It asks its lock unit to align its
frame timer to the leader's SYNC, waits three ``SHARE_INTERVAL`` and for
lock, and then asks for its grant in two JOIN and GRANT exchanges. The
first gives the index, the first global phase and bits [7:0] of the leader's
frame number, and the second gives bits [15:8]. The joiner then holds a
grant, writes every TABLE entry it hears into its table, and sends REPORT
with its checksum after the last entry. The leader commits the add only when
the checksum matches its own table. Any commit that changes the table voids
the report, and the leader sends TABLE again. Until then the leader keeps the
joiner out of every commit, and a commit in progress that still counts the
joiner is replaced with a new epoch. The joiner takes the add commit like a
member (ACTIVE, CONFIG, ACK, GO) and switches on at F with its new index.

============  ================================  ==============================
frame         id                                payload
============  ================================  ==============================
JOIN          ``nonce[7:0]``                    [23:20] live mask, [19:0]
                                                ``nonce[27:8]``
GRANT         leader index, epoch in force      [23:16] ``nonce[7:0]`` of the
                                                JOIN answered, [15:13] granted
                                                index, [12:8] first global
                                                phase, [7:0] frame number
                                                byte
TABLE         owner index, epoch in force       [23:19] global phase, [18:1]
                                                charge time or absent code,
                                                [0] last entry
REPORT        own index, epoch of the TABLE     [23:16] table checksum,
                                                [15:12] live mask
============  ================================  ==============================

The joiner's nonce is laid out as follows.

=============  =============================================================
bits           meaning
=============  =============================================================
[27]           set when the die knows its old index (it left RUN without a
               reset)
[26:24]        old index, when bit 27 is set
[23:3]         drawn from the entropy pool on entering JOIN
[2:1]          attempt count, stepped at every new JOIN
[0]            0 asks for frame number bits [7:0], 1 for bits [15:8]
=============  =============================================================

The leader's rules are these.

* Only the leader answers JOIN, and it serves one joiner at a time. It
  identifies the joiner by nonce bits [27:3] and ignores other joiners
  until the add is committed or abandoned. It takes a new joiner only from
  a first JOIN (selector 0), because a low byte that was not the joiner's
  own may stand behind a second JOIN.
* A GRANT echoes only ``nonce[7:0]``, the JOIN id, so two joiners with one
  id could take each other's GRANT. The leader answers no JOIN whose id it
  has heard from another nonce within the last interval
  (``SHARE_INTERVAL``), and gives its join up when a JOIN of another nonce
  with the id of the JOIN it answers arrives before its second GRANT.
* It grants no new joiner while the missed-heartbeat count of a member is 2
  or more (a whole interval without its heartbeat), so a member that was
  reset is dropped before it can rejoin under a new index.
* The granted index is the old index of bit 27 when that index is not a
  member, otherwise the lowest index that is not a member. The first global
  phase is that of the index's entries when it owns entries, and otherwise
  the table length, where the leader's sequencer appends entries for the
  joiner's live count.
* The frame number byte is the leader's frame number at the delivery of the
  JOIN answered, bits [7:0] for nonce bit 0 clear and bits [15:8] for it
  set. A JOIN delivered less than 32 cycles after a frame start, or less
  than 32 cycles before the next one (by the length of the last frame), is
  not answered, because the joiner could place the delivery in the
  neighbouring frame.
* After the delivery of its second GRANT the leader has its sequencer send
  TABLE, and it waits for REPORT. A REPORT whose checksum differs from the
  leader's table makes the leader send TABLE again.

The joiner counts frame starts from its own JOIN deliveries. With the first
GRANT it takes the low byte, less its count at the first JOIN. With the
second it forms the leader's frame number at the second JOIN as the GRANT
byte above that low byte, and adds the frames counted since then. This is
exact whatever the queue delay of either frame, as long as the two dies'
frame starts stay within the 32-cycle guard of each other, which lock
assures. A joiner takes only a GRANT that echoes the nonce, attempt count
and selector of its last JOIN delivered. A joiner that has heard its own id
from another nonce within the last interval takes no GRANT with that id and
draws a new nonce. These rules assume that JOIN and GRANT reach the bus
within the interval in which they are requested. It repeats JOIN every
``SHARE_INTERVAL`` while no matching GRANT arrives. It starts again from the
first JOIN when its second GRANT does not come within an interval, when a
second GRANT names another index or leader, when lock is
lost before its grant, when a CONFIG that names it carries another checksum,
and when it has held its grant for 2^21 cycles without a TABLE or a CONFIG
of its leader. It takes TABLE, CONFIG and GO only from the leader that
granted it, so a new leader cannot add a joiner whose grant it does not know
(P14). A joiner that reaches the F of its pending configuration without GO
may now be counted as a member by the others, so it waits three
``SHARE_INTERVAL`` again, until that index is dropped, and asks for it under
a new nonce with bit 27 set.
The leader gives a join up when it stops leading, or after 2^22 cycles
without a JOIN of the joiner, the second GRANT, a REPORT of the granted
index, or any TABLE or CONFIG. Before its second GRANT, when no die holds
the grant, it gives the join up after two intervals without such a frame.
Every frame that restarts the joiner's grant limit restarts the leader's,
so a granted index is never granted again while its joiner may still hold
it.

Decisions
---------

We settled these points while building the models.

* SYNC loss and leader loss are separate. A SYNC line that fails while DATA
  works would otherwise make every follower claim leadership in turn and
  drop healthy leaders. Phases keep switching in fallback, and the shed rule
  keeps active phases on at least two dies, so waiting three heartbeats for a
  real leader loss does not leave the rail without phases.
* The commit is two-phase. A single CONFIG that names F cannot keep a die
  that missed it off the new slots. With GO sent only after every ACK, every
  die at F either switches, tri-states, or was never a member.
* A die holding CONFIG without GO at F tri-states, because it cannot tell a
  lost GO from a commit that never went ahead. The cost is that a leader
  reset between its CONFIG and GO tri-states every member at F until the new
  leader commits (about three ``SHARE_INTERVAL``). Only the force-on path
  acts in that time.
* The table checksum is part of every CONFIG, not only of the join report. A
  joiner that missed the GO of its own join commit would otherwise be
  switched on by the next re-slot with a stale table.
* ENUM drops the die map, which is implied by D, and carries the starter's
  nonce tag instead. ANNOUNCE and START carry it too.
* The frame number is handed over in two GRANTs, because GRANT has only 8
  free bits and no other leader frame has room. Each GRANT refers to the
  delivery of its JOIN, which both dies see, so the queue delay of the GRANT
  does not matter.
* The leader grants no new joiner while a member has gone a whole interval
  without a heartbeat. A member that was reset otherwise joins before its
  drop and takes a new index with new entries, while its old entries stay.
* The leader acts on a member's SHARE with an older epoch only 128 frames
  after its own switch, because a SHARE queued before F can reach the bus
  after F with the old epoch.
* A die that was tri-stated by a run rule turns its phases on again only at
  its next switch, as the enumeration unit does. The run model used to let
  it resume once every switching die held its configuration, which no die
  can know. A deaf die that hears the line again asks for that switch with
  a re-add ACK, so it does not wait for an unrelated commit.
* A die judges whether it can hear the line by its own frames, not by the
  frames of the others. A die that hears no other die may simply be the last
  one left, as in a two-die stack whose follower resets, and tri-stating it
  would leave the rail without switching phases until its drop commit. A
  die with an open DATA pin cannot read back its own frames either, so it is
  still off before the leader can drop it.
* The run model takes a latched OC phase as one more event that the leader
  answers with a commit, removing the phase like a dropout. We assumed that
  the die reports the phase in a frame of its own, which is lost at single
  receivers like any other, and repeats it every interval until a
  configuration without the phase is in force. Every die that hears the
  report marks the phase absent in its table, so the mark enters the table
  checksum. The leader's commit keeps the members, sets A to 0 and replaces
  a commit of its own without GO that was built before the mark. A member
  that missed the report fails the checksum and rejoins (see Open points).

Model abstractions
------------------

* Three dies, the smallest stack in which two requests collide while a
  third die leads. The start-up model gives die 1 two live phases and dies 0
  and 2 one each. The ring runs 0 to 1 to 2 to 0.
* A die's nonce ranks by its die number, and a reset die keeps it. In half
  of the start states dies 0 and 2 are twins with one nonce. They leave
  LISTEN together, and any frame that both hold with equal contents can go
  out as one frame, own at both. Each twin's token carries the shared
  nonce, so each takes the other's token as its own token home. A twin
  that hears the other draws a nonce that ranks above every other at its
  next contention. A twin start has no die reset, because a reset die keeps
  its nonce here and would make a third starter of it.
* The listen window, like the other long timers, expires only when no token
  is on the ring, because it outlasts every token hop and hold. Without
  this, a token of a voided nonce could reach a die that has already moved
  on, which the RTL rules out by time.
* The guard before charging is the leader's "charge done" rule, which waits
  for a quiet bus, and a die that an ENUM leaves out joins only at a quiet
  bus.
* Arbitration is over-approximated. Any die holding a request can win the
  next frame.
* Every frame can be lost at one receiver while the sender sees it
  delivered. In the start-up model a frame can also be delivered and then
  retried by its sender. One such event of each kind is allowed per run,
  and one die reset in the start-up model. The run model allows one more
  LEADER_CLAIM, ACTIVE or CONFIG lost at one receiver while a leader is
  being elected (a running die is a candidate, has LEADER_CLAIM pending or
  has missed the leader for three intervals). Frames lost at every receiver are retried by the link and appear as delay.
* The listen window never expires while a die is in RUN, because every
  running die sends SHARE more often than the 36,864-cycle window.
* The start-up model picks one die with a stuck RIN, or none, at reset
  release.
* Time is abstracted. A long timer (listen window, ring timeout, charge,
  claim window, ACK deadline, grant timeout, join abandonment) expires only
  when no frame is waiting for the bus, because each of them outlasts the
  frames already requested. The ring timeout expires only when no token of
  that starter is in flight. Frame F passes for all dies in one step, at any
  time after its CONFIG, unless the leader still owes the GO.
* The run model steps time in ``SHARE_INTERVAL`` units. Every running die
  with a working DATA pin sends SHARE once per step and reads it back, which
  is what keeps it from going deaf, and heartbeats are not lost singly. JOIN and GRANT reach the bus within the interval in which
  they are requested, so at each step a waiting JOIN is replaced by the next
  attempt and a waiting GRANT is dropped.
* Indices are granted as the join rules say, so a die can come back under
  another index. A JOIN id (``nonce[7:0]``) is one free bit drawn with each
  new nonce, stepped at every JOIN as the attempt count is, and the
  selector. Two joiners can therefore draw the same id.
* The frame number is a flag per die. It is right for the dies of the
  running stack, and a joiner's is right only when both GRANTs it took
  answered its own JOINs. The 32-cycle guard and the byte arithmetic are
  not modeled.
* Configurations are compared whole, with A and the table. Two switching
  dies whose configurations (epoch, leader, members, A, table) differ, or
  which hold one index, are counted as two phases in one slot.
* The run model starts from three states: a running stack of three dies
  with one die reset or one open DATA pin and re-slots; a running stack with
  shed commits and one latched OC phase; and die 0 running alone while dies
  1 and 2, which missed START, join it together.

What the models leave out
-------------------------

* The charge sequence, CHARGE and SKIP frames, and FAULT. Charging is one
  nondeterministic step of the leader.
* Epoch wrap and long commit chains. The run model uses epochs 0 to 2 and
  stops committing at 2, while the 5-bit epoch of the id field wraps and
  must be compared modulo 32. The agreement and join liveness checks are
  waived for runs that started a commit at epoch 2. With epochs 0 to 3 the
  three start states reached 3,047,822 states with no error, but took about
  six minutes, so ``make model`` stops at 2. Paths that need three commits,
  such as counterexample 6 (a re-slot replaced for a joiner and then a
  drop), are therefore not checked by ``make model``.
* Join in the start-up model. Dies that join stop there, and the run model
  starts from running stacks.
* Twins whose frames stay equal all the way to START. The model lets their
  ENUMs go out as one frame and then waives the index checks in RUN, because
  the run-time own-index rule, which parts them, is not in the start-up
  model. The run model does not hold two dies at one index, and the parting
  bound is tested in simulation only (``stack_twins_drift10``).
* The token hold, the close wait and the fold into the entropy pool, which
  only change timing and the next nonce.
* A follower's index clash between the twins' halves. On the three-die
  ring only die 1 lies between the twins, so no two followers can hold one
  index, and the follower's void rule is in the model but never fires. A
  four-die twin start was not tried, because the three-die model already
  takes 34 s and each die multiplies the state count.
* A twin that is reset before its void goes out, because a twin start has
  no reset (above).
* A void ENUM delivered at its sender only. A frame is lost at one receiver
  at most, and a void lost everywhere else is the retry of the link.
* The walk abort and the rule that LISTEN and CONTEND ignore CHARGE and
  SKIP frames of a voided tag, because the charge sequence is not modelled.
  ``enum_twin_enum_lost`` covers them in simulation, and
  ``enum_twin_reset`` covers the follower's void after a twin reset.
* More than one fault per run. A reset and an open DATA pin are not
  combined, and neither is combined with two joiners or with the OC phase,
  which keeps the run under five minutes. The rule that a joiner takes
  frames only from the leader that granted it (P14) needs a leader reset
  during a join and is therefore argued, not
  checked.
* A die that can hear DATA but not drive it, and a stuck SYNC line, which
  only changes timing.
* A follower's open DATA pin that closes again, with the re-add ACK and the
  commit it starts, and the own-index rule. In the model only the leader's
  pin can close, once, and indices are unique by the join rules. These
  rules are tested in simulation only (the enumeration specification lists
  the tests).
* The time a leader back from deafness takes to join. The model sends it
  to JOIN at its first own frame read back, as the RTL does, but its
  rejoin needs a third epoch when it had a commit in flight as its pin
  opened, and the model stops at epoch 2, so that rejoin is not checked. An
  OC latch while the pin is open (design review, L3) is not combined with
  the pin fault. The leader's held heartbeat is not modelled, only its
  longer deaf limit of three intervals.
* A receiver cut off while the die can still drive the line. Its first
  frame after the cut reaches the others in the RTL, while the model's deaf
  die reaches nobody.
* Clock rates. Timer ratios are taken from the rules above, not measured.
* The values of A and of the on-time. A is 0 or one shed count, and a shed
  commit may ask for either at any time.
* The model lets the leader replace a commit that lacks an ACK at any quiet
  moment, where the RTL waits until 544 frames before F.
* A new leader drops the old one once its heartbeats have run out, where the
  RTL sets the old leader's count to 4 when it takes over.

Checks
------

Every invariant is checked in every reachable state. A liveness check holds
when a state that meets it can be reached from every reachable state.
Rumur's deadlock check (no rule enabled) passes trivially in the run model,
because the interval step is always enabled, so the two liveness checks
stand for it there.

==================================  =========  ===================================
check                               model      kind
==================================  =========  ===================================
unique indices in RUN               start-up   invariant, ownership
D and N agree in RUN                start-up   invariant, agreement
index below D                       start-up   invariant, ownership
one index-0 die in RUN              start-up   invariant, ownership
enumeration finishes                start-up   liveness
no deadlock                         start-up   no reachable state without a rule,
                                               except the finished state
switching dies are members          run        invariant, ownership
no two phases in one slot           run        invariant, agreement and ownership
switching dies count frames with    run        invariant, order
the leader
epochs switched in order            run        invariant, order (a die switches
                                               only to an epoch above its own)
one configuration per epoch         run        invariant, agreement (dies in RUN
                                               on one epoch hold one leader and
                                               member map)
healthy leader kept                 run        invariant, agreement
one leader agreed                   run        liveness
joiners get in                      run        liveness, every die with a working
                                               DATA pin ends in RUN
==================================  =========  ===================================

Results
-------

``make model`` runs both models. The figures below are from the recipe of
``make model`` run one model at a time (``make -C model kvr_bus`` and
``make -C model kvr_run``, ``THREADS=2``) on the shared machine under a
load of about 3 to 10 on 8 cores, with the run model sending a returning
leader to JOIN at its first read-back. The times are the verifiers' own.

=========  =========  =====  ========
model      states     time   result
=========  =========  =====  ========
kvr_bus    162,830    8 s    no error
kvr_run    3,698,483  147 s  no error
=========  =========  =====  ========

Under a load of about 20 an earlier build of the run model took 294 s, so
the margin to the five-minute cut depends on the machine.

On earlier versions of the run model, before the returning leader's join,
we also ran it with one rule removed, to show that the rule is
needed. Without the two-interval DATA silence rule, or without the table
checksum check at members, it finds a slot collision from the running
stack. Without the JOIN id rules (see Join) it finds counterexample 10,
and with a leader that gives a join up before the joiner's grant runs out it
finds counterexample 12, both from the two joiners. Without the two
second-JOIN rules (a joiner asks again from the first JOIN, and a new joiner
is taken only from a first JOIN), alone or together, it finds no error
(471,919 and 777,189
states from the two joiners).

Counterexamples
---------------

#. A reset starter took its own stale token and raised the die count past
   ``MAX_DIES``. A token at ``MAX_DIES`` is now discarded.
#. A late claimant missed the winner's frames, let its ring time out and sent
   ENUM with D of 1, so two dies held index 0. The READY starter now repeats
   its ENUM on a higher CLAIM or ENUM, the frames carry the nonce tag, and
   timers outlast pending frames.
#. Two claimants each lost the other's LEADER_CLAIM and both led. Leadership
   now waits for a claim window, a lower claim or CONFIG makes a leader
   yield, and a higher one is answered.
#. A drop commit replaced a commit in progress with the same epoch. A
   member still holding the first ACKed the epoch, received GO and switched
   to the wrong member map. An epoch is now used for exactly one
   configuration, and ACK names the leader too.
#. A yielding leader still sent its pending CONFIG. Yielding now withdraws
   CONFIG, GO and TABLE.
#. A re-slot that started before a JOIN arrived switched the joining die on
   before its report, and a later drop commit left it on old slots. The
   leader now replaces a commit that counts the joiner.
#. The leader went deaf after its GO, and a new leader committed while the
   old F was still ahead. One member switched at the old F and another, whose
   held CONFIG had been replaced, did not. A die holding GO now accepts no
   other CONFIG until F, and a new leader waits for any F it holds.
#. The joiner missed the GO of its own join commit and the next re-slot
   switched it on with a stale table. Every CONFIG now carries the table
   checksum.
#. Without the DATA silence rule, a die with an open DATA pin kept switching
   on old slots after the new leader dropped it.
#. Two joiners drew the same JOIN id. The leader answered the first, and
   both took both GRANTs and held index 1. The second switched on in the add
   commit with a frame number taken from the first one's JOINs. (P11, JOIN
   id rules)
#. The second joiner drew its id after hearing the first joiner's JOIN with
   that id, and its own JOIN was lost at the leader. It took the first
   joiner's GRANT, and once the leader had given up the first joiner it was
   served as a new joiner from its second JOIN. It switched on with a frame
   number off by the frames between the two JOINs. (P12, JOIN id and
   second-JOIN rules)
#. The TABLE was lost at a joiner that held its grant. The leader gave the
   join up before the joiner's grant ran out and granted the same index to
   the second joiner. Both reported, both acknowledged the add commit and
   both switched on at index 1. (P13, order of the grant and abandonment
   limits)

The model finds no counterexample with ACTIVE. A member that missed an
ACTIVE stays silent until the repeat, and because an epoch names one
configuration of one leader, a stale ACTIVE never matches a later CONFIG.

Open points
-----------

The JOIN id, second-JOIN and grant-limit rules, which the run model found
with counterexamples 10 to 12, are now in the join rules above and in the
enumeration RTL (see the enumeration specification, Join). The model gives
a join up only when no die holds its grant, which stands for the order of
the two limits. The RTL takes CONFIG and GO only from the granting leader,
but TABLE from any die, because TABLE names the owner of an entry and not
its sender.

The run model also holds the rule below, which is missing from the rules
above and from the enumeration RTL.

#. OC removal (the assumptions in Decisions). A member that misses the
   report rejoins, which costs a commit and a join for one lost frame.

Tests for the RTL
-----------------

The testbench must run each case below on the multi-die testbench, with the
slot-collision monitor and the agreement checks on. The enumeration unit
test (``dv/tests/tb_enum.sv``) runs P1 to P5, P8, P9 and P11 to P15, and the
join cases listed in the enumeration specification. P6, P7 and P10 have no
unit test yet.

=====  ============================================  ===========================
case   stimulus                                      expected outcome
=====  ============================================  ===========================
P1     three dies, reset the starter after its       no die takes an index at or
       token has gone round, hold RIN of the         above ``MAX_DIES``, unique
       starter's neighbour                           indices in RUN
P2     drop all frames from die 0 at die 2 during    one index-0 die, the late
       contention, die 2 contends late               claimant joins
P3     leader reset, drop one LEADER_CLAIM at the    one leader after the claim
       other claimant                                window, no slot collision
P4     die silent for three intervals during a       no die switches on the
       commit, its CONFIG lost at one member         replaced epoch
P5     leader yields with CONFIG queued              the CONFIG is never sent
P6     JOIN arrives while a re-slot commit is        the joiner stays tri-stated
       pending, then a drop commit                   until its own commit
P7     leader DATA pin opens right after GO, GO      no slot collision at F, new
       lost at one member, re-election               leader commits after F
P8     GO of the join commit lost at the joiner,     the joiner fetches TABLE
       then a re-slot                                again, no slot collision
P9     open the DATA pin of one follower             it tri-states within two
                                                     intervals, dropped at three
P10    SYNC line stuck high, DATA healthy            fallback, no LEADER_CLAIM,
                                                     leader kept
P11    two joiners of a running die with equal       no GRANT answered while
       JOIN ids, their JOINs in one interval         both are heard, both end in
                                                     RUN with distinct indices
                                                     and the leader's frame
                                                     number
P12    as P11, the second joiner's JOIN lost at the  the second joiner takes no
       leader and sent after the first one's         GRANT of the first, frame
                                                     numbers as the leader's
P13    TABLE lost at a joiner that holds its grant,  the index is not granted
       a second joiner waiting                       again until the first
                                                     joiner's grant has run out,
                                                     one die at each index
P14    leader reset after a joiner's second GRANT,   the joiner takes no frame
       the new leader grants that index to another   of the new leader, runs
       joiner                                        out its grant and asks again
P15    leader DATA pin open until the others have    the old leader joins at its
       elected a new leader, closed at its claim,    first read-back, sends no
       at its GO or after its switch                 CONFIG and never an epoch
                                                     that the new leader used
=====  ============================================  ===========================
