Sequencer
=========

The sequencer (``kvr_seq``) measures the charge time of every phase in the
stack at start-up, keeps the stack's charge-time table and computes the slot
of each local phase from it. Every die runs the same walk on the same frames,
so every die holds the same table and the same permutation.

We follow the charge-based inductance estimation of *Plug-and-Play Digital
Controllers for Scalable Low-Power Switch-Mode Power Supplies* (section
3.3.3): a phase with a larger
inductance charges the output more slowly, and phases with similar charge
times are placed half a period apart.

Walk
----

A rising edge of ``enum_charge_start_i`` starts the walk when the sequencer
is idle, done, or computing a pending configuration. It captures N (``enum_phases_i``), the first global phase
and the live mask, and then walks the global phases g = 0 to N - 1. The
live local phases take consecutive global numbers from
``enum_first_phase_i`` in local index order. N must not exceed
``PHASES_PER_DIE * MAX_DIES``, and the settings must not change during a
walk. A rising edge during the walk or the computation of the first
permutation is ignored.

``enum_charge_abort_i`` is high for one cycle when the die state leaves
CHARGE or START for anything but RUN, which happens when the enumeration is
voided or the die follows another starter, joins or times out. During the
walk it stops the measurement, drops a CHARGE or SKIP frame that waits in
the frame register and returns the sequencer to idle, so the charge start
of the next enumeration is taken. The pulse comes one cycle after a
delivery or after a quiet charge timeout, so the dropped frame is never on
the line. Outside the walk it has no effect.

Every die moves from g to g + 1 when it receives a CHARGE or SKIP frame whose
payload names g, its own frames included, and stores the time in the table
(the absent code for SKIP). With the time it stores the owner die of g, which
is the index field of the CHARGE frame's id (0 for SKIP). Frames of other
types, and frames that name any other phase, are ignored. Nothing but a frame
moves the walk, because the dies' clocks differ.

When g is a local phase, the die measures it:

#. It waits for the next valid error sample and keeps it as the start error.
#. From the next cycle ``seq_charge_o`` is high for that phase, so the
   channel switches open loop at the charge on-time. It stays high until a
   valid sample with ``verr_i <= charge_threshold_i`` is seen. The charge
   time is the number of cycles in which ``seq_charge_o`` was high, the
   cycle of that sample included. It saturates at 0x3FFFE.
#. ``seq_discharge_o`` is then high (low side on) until a valid sample with
   ``verr_i`` at or above the start error.
#. Both requests stay low for the settle time. ``tx_req_o`` rises
   ``settle_cycles_i + 2`` cycles after ``seq_discharge_o`` falls, with a
   CHARGE frame.

If the charge has lasted ``charge_timeout_i * 16`` cycles without the
threshold, the charge request falls, there is no discharge or settle, and a
CHARGE frame with the absent code is requested in the next cycle. A threshold
sample in the last cycle of the timeout still counts as a charge time.

Only one local phase is measured at a time. The other local phases have
neither request, so the DPWM tri-states them. A frame for g that arrives
while g is still being measured (a SKIP from the leader) ends the
measurement at once.

Frames
------

================  ======================================================
field             value
================  ======================================================
type              ``KVR_FT_CHARGE`` or ``KVR_FT_SKIP``
id                ``{enum_index_i, enum_epoch_i}``, taken when requested
payload [23:19]   g
payload [18:1]    charge time or the absent code 0x3FFFF, CHARGE only
payload [0]       0
================  ======================================================

``tx_req_o`` is held with the frame unchanged until ``tx_done_i``. One frame
is held at a time, and no frame is requested in a cycle in which a frame for
g is received.

Leader SKIP
-----------

Every die times the current phase from the frame that made it current (from
the start edge for g = 0). The leader (``enum_leader_i``) requests SKIP for g
once the timer reaches

L = 2 * 16 * ``charge_timeout_i`` + ``settle_cycles_i`` + 4096

without a frame for g, and only once per phase. With the frame holder free,
``tx_req_o`` rises L + 2 cycles after the cycle in which the frame that made g
current was received. A finished local measurement is sent in preference to
SKIP. The timer runs on every die, so a die that becomes leader during a
walk can skip at once.

The discharge has no bound of its own, so ``charge_timeout_i``
(CHARGE_TIME.TIMEOUT) must be long enough that L covers the charge, discharge
and settle of a healthy phase, or the leader skips it and the phase is given
the absent code.

Count, ranking and slots
------------------------

After the frame for N - 1 the sequencer walks the table once, one entry a
cycle. It counts the present phases (M), finds the shortest present time and
forms the table checksum. A phase is present when its time is not the absent
code, its owner die is in the member set and it is not shed. At start-up the
member set is every die and no phase is shed. For a pending configuration the
member set is ``enum_cfg_members_i`` and the shed phases follow from the
active count (section Active set).

The table is then ranked. The key of phase g is the charge time with g below
it, so equal times order by global index, the lower index first. The absent
code, and every phase outside the member set, ranks after all present phases
and gets no slot.

N in the pairing rule is M. With P = floor(M / 2):

* ranks 2k and 2k + 1 form pair k, for k below P;
* rank 2k takes slot k and rank 2k + 1 takes slot k + P;
* with M odd, the last rank (M - 1) takes slot M - 1.

The ranking reads the table one entry a cycle and compares one key a cycle.
For each phase it reads its own key, counts the phases that order before it
over N reads, and writes the slot and a valid bit into the permutation table.

The paired order is the start of the ordering search (``kvr_seq_search``),
which is specified in the ordering specification. The search rewrites the slots of the
present phases in the permutation table. The slots used are always 0 to
M - 1, so the slot length that goes with the permutation is T / M. Last, the
slots of the local phases are copied out, one a cycle.

The nominal duty of the ripple cost comes from ``ripple_duty_i`` (1/256).
``kvr_top`` ties it to 15, which is 0.7 V from 12 V.

With C the number of costed orders (3 + passes x M (M - 1) / 2, and 2 when
M is 1), q = floor(M x duty / 256), B the order builds after the paired walk
(1 when the descent starts from the zigzag order, 2 when it starts from the
paired order, 0 when M is 1) and R = N when the natural order is kept and M
otherwise, ``seq_done_o`` rises

L = N (N + 3) + ``PHASES_PER_DIE`` + 2 + N + 1 + 3N + 15M + B (N + 1) + C (q + 2M + 4) + R + 7

cycles after the clock edge that takes the last frame. Without a present
phase the search is skipped and the last six terms are 0.

==========================================  ============  ==============
case, four phases per die                   search        L
==========================================  ============  ==============
N = M = 32, duty 255, three full passes     148,290       149,449
N = M = 32, duty 15, three full passes      103,560       104,719
N = M = 8, duty 15, three full passes       1,917         2,020
==========================================  ============  ==============

The rows have the descent starting from the paired order (B = 2), and the
first row is the worst case. The last vector of ``seq_order_vectors`` is a
32-phase table that runs every pass at duty 255 from the zigzag order and
takes 149,416 cycles. Every test of the sequencer checks L exactly against
the model's candidate count and builds.

Pending configuration
---------------------

A configuration commit computes the permutation of its active set while
the old one stays in force. A pulse on ``enum_cfg_start_i`` while
``seq_done_o`` or ``enum_joining_i`` is high takes the member map, the
active count, the leader index, the first global phase and the live mask.
It then runs the shed passes (below) and the count, ranking, search and copy
again on the stored table. The local results go to ``seq_next_slot_o`` and
``seq_next_slot_valid_o``, M goes to ``seq_next_phases_o``, and
``seq_next_ready_o`` rises L + 2N + ``PHASES_PER_DIE * MAX_DIES`` + 4 cycles
after the edge that takes the start pulse, with M the active phases in L. It
stays high until the slots move into force.

At a frame start (``dpwm_frame_start_i``) with ``enum_cfg_switch_i`` high,
``seq_slot_o``, ``seq_slot_valid_o`` and ``seq_phases_o`` take the pending
values at the same clock edge at which the lock unit applies the new offsets,
and ``seq_next_ready_o`` falls. A frame start without the switch changes
nothing, and the slots in force change at no other time.

Special cases:

* A new start pulse before the switch replaces the member map and begins the
  computation again. This is a commit superseded by a newer epoch.
* A start pulse while the table is being extended or sent (below) is held
  until that ends, and the latency counts from the cycle the computation
  begins.
* If the switch comes before ``seq_next_ready_o``, the valid bits in force
  are cleared at that frame start, so the local phases are tri-stated rather
  than left in old slots next to a new configuration. The pending slots then
  move into force at the first frame start after ready, with or without the
  switch. ``seq_move_o`` is high in every frame start cycle in which the
  pending slots move, so the lock unit applies its commit set at the same
  edge.
* A rising edge of ``enum_charge_start_i`` during a pending computation
  abandons it and starts a new walk. A start pulse before the first
  ``seq_done_o`` is ignored.

Active set
----------

The live phases of a configuration are the present phases of its member
dies. They are ordered for shedding:

* highest local index first, where the local index of a phase is the number
  of live phases of the same owner die at lower global numbers;
* among equal local indices, the leader's phase first
  (``enum_cfg_leader_i``), then the other dies from the highest index down.

With L live phases and the active count A (``enum_cfg_active_i``), the first
L - A phases of this order are shed when A is 1 to L - 1. With A = 0, or A
at or above L, no phase is shed. The count, ranking and search see a shed
phase as absent, so N in the pairing rule is the active count,
``seq_next_phases_o`` is A (L when nothing is shed) and a shed local phase
has ``seq_next_slot_valid_o`` low. Absent entries do not take a local index,
because a SKIP entry carries owner 0. The sequencer does not enforce the
two-die minimum of the active count.

The shed bits are formed by ``kvr_seq_shed`` before the count, in three
passes over the table:

#. It counts the live phases of each die, one entry a cycle.
#. It walks the local indices from ``PHASES_PER_DIE * MAX_DIES - 1`` down to
   0, one a cycle, and sheds every phase of an index while the count allows.
   The first index that can only be shed in part is the boundary, and the
   dies whose boundary phase goes are chosen in the order above.
#. It counts the local indices again and writes one shed bit per entry.

These passes add 2N + ``PHASES_PER_DIE * MAX_DIES`` + 4 cycles to every
pending configuration, A = 0 included, and nothing to the walk. The search
runs over the active phases only, so its worst case is the one of M = 32
given above, and the worst pending configuration at N = 32 takes 149,384
cycles by the formula. The commit tests check the formula exactly on every
commit, but none of them runs that worst case.

Full set
~~~~~~~~

The sequencer keeps the local results of the last configuration in force
that shed no phase (the walk result, or a commit with A of 0 or at or above
L) on ``seq_full_slot_o``, ``seq_full_slot_valid_o`` and
``seq_full_phases_o``, with ``seq_full_held_o`` high from then until the
next walk or join. At a frame start with ``lock_full_switch_i`` high and no
pending slots moving, the slots and M in force take the full set. With
``enum_cfg_cancel_i`` high the pending configuration is dropped:
``seq_next_ready_o`` falls and a computation in progress for it is
abandoned.

Table transfer
--------------

A pulse on ``enum_table_send_i`` while ``seq_done_o`` is high asks the
sequencer to send the table. Once it is done, and after any join add and
checksum count that are due, it sends one TABLE frame per entry, g = 0 to
N - 1, one at a time on its own link port. ``seq_table_sent_o`` is high for
one cycle, in the cycle after ``tx_done_i`` of the last frame. With N = 0 no
frame is sent and the pulse follows at once.

================  ======================================================
field             value
================  ======================================================
type              ``KVR_FT_TABLE``
id                ``{owner die of entry g, enum_epoch_i}``
payload [23:19]   g
payload [18:1]    charge time or the absent code
payload [0]       1 for the last entry (g = N - 1)
================  ======================================================

A die with ``seq_done_o`` or ``enum_joining_i`` high writes every TABLE frame
it receives, its own included, into entry g, with the owner from the index
field of the id. A frame with the last bit sets N to g + 1, and any other
frame raises N to g + 1 when that is larger. An entry of a live local phase
also updates ``seq_local_charge_o``. TABLE frames are ignored during a walk.

A written entry restarts the work in progress at the edge that writes it:

* idle or done, or while the checksum is counted, a count forms the
  checksum again;
* during a pending computation, or while a pending configuration waits for
  its switch, the computation begins again at its shed passes and
  ``seq_next_ready_o`` stays low until it ends (a switch in the same cycle
  moves the old pending slots into force first);
* while the sequencer appends or sends, the checksum count follows at the
  end.

A rising edge of ``enum_joining_i`` empties the table (every entry reads as
owner 0 with the absent code, and N = 0), abandons a pending computation and
its ready flag, drops the join add and send requests, and takes the first
global phase and live mask again. The slots in force are kept. The pending
slots of the joiner's first configuration move into force at its switch like
any others, and ``seq_done_o`` rises with them.

Join add
--------

A pulse on ``enum_join_add_i`` while ``seq_done_o`` is high appends
``enum_join_live_i`` entries owned by ``enum_join_index_i`` at g = N, N + 1
and so on, never beyond ``PHASES_PER_DIE * MAX_DIES`` entries. Each entry
takes the lower median of the present charge times in the table, whatever
their owner. With P present entries ranked by time and then global index, it
is the time of rank floor((P - 1) / 2), so for an even P it is the lower of
the two middle times. Without a present entry the new entries carry the
absent code. The sequencer does not check that the index owns no entry.

``kvr_seq_median`` finds it with a count pass and one ranking pass per
entry, N + N (N + 3) cycles. The checksum count follows the append, and only
then is a send served. Requests that wait are served when the sequencer is
done, in this order: join add, checksum count, send, held configuration
start.

Table checksum
--------------

``seq_table_sum_o`` is the CRC-8 of the table with the link's polynomial
(x^8 + x^2 + x + 1, initial value 0xFF, most significant bit first). The
message is one 24-bit word per global phase, g = 0 to N - 1, made of three
zero bits, the 3-bit owner die and the 18-bit charge time. Every count forms
it, and it changes only at the end of one. It is valid while ``seq_done_o``
is high, and after a TABLE entry is written to a die that is idle or done it
holds the new table from the (N + 1)-th edge after the edge that writes the
entry, as long as no other entry is written meanwhile. Two dies
with the same checksum hold, with high probability, the same charge-time table
and live-phase map, which is what a CONFIG frame checks.

Table unit
----------

``kvr_seq_table`` holds the charge-time table and everything that moves it
over the bus, so that ``kvr_seq`` keeps the state machine, the count and
the permutation. The table unit decodes received TABLE frames, writes the table
from the walk, from TABLE frames and from a join add, and masks an entry
that has not been written since the last grant to the absent code. It also
keeps the requests that wait for the sequencer (join add, checksum count,
send and held configuration start) and serves them in the order above, and
it holds the one frame register that carries CHARGE, SKIP and TABLE frames
to the link. The state machine stays in ``kvr_seq``, which tells the table
unit when it walks, appends or sends. The split changes no behaviour.

========================  =========  ==========================================
port                      direction  meaning
========================  =========  ==========================================
``table_start_i``         in         the walk starts (rising charge start)
``table_abort_i``         in         the walk stops unfinished
``table_done_i``          in         ``seq_done_o``
``table_walk_i``          in         the sequencer walks
``table_append_i``        in         the sequencer appends a joiner's entries
``table_send_i``          in         the sequencer sends the table
``table_serve_i``         in         the sequencer is free to take a request
``table_cfg_start_i``     in         a configuration computation starts
``table_cfg_defer_i``     in         a configuration start waits for a send
``table_recompute_i``     in         a TABLE entry restarts the computation
``table_phase_i``         in         global phase of the walk, count or send
``table_phases_i``        in         N, entries in the table
``table_walk_wr_i``       in         the walk stores entry g
``table_walk_entry_i``    in         owner and time of that entry
``table_add_time_i``      in         median time for a joiner's entries
``table_rd_addr_i``       in         read address
``table_rd_o``            out        owner and time read, absent if unwritten
``table_load_charge_i``   in         load a CHARGE frame
``table_load_skip_i``     in         load a SKIP frame
``table_charge_time_i``   in         measured charge time for CHARGE
``table_join_rise_o``     out        rising edge of ``enum_joining_i``
``table_rx_o``            out        a TABLE entry is written
``table_rx_phase_o``      out        its global phase g
``table_rx_time_o``       out        its charge time
``table_rx_last_o``       out        its last bit
``table_serve_*_o``       out        the request served this cycle (add,
                                     sum, send or cfg)
``table_append_end_o``    out        the join add ends
``table_append_write_o``  out        a joiner's entry is written
``table_load_o``          out        a TABLE frame is loaded
``table_send_finish_o``   out        the send ends
``table_sent_o``          out        ``seq_table_sent_o``
========================  =========  ==========================================

The unit also takes the join and send requests of enumeration
(``enum_joining_i``, ``enum_join_add_i``, ``enum_join_index_i``,
``enum_join_live_i`` and ``enum_table_send_i``), the die's index and epoch
for the frame id, the received frame and ``tx_done_i``, and drives
``tx_req_o``, ``tx_type_o``, ``tx_id_o`` and ``tx_payload_o`` of the
sequencer.

Walk and result units
---------------------

Two more units were taken out of ``kvr_seq`` to keep it below the size at
which the house rule splits a module. Neither split changes behaviour. The
state machine and its phase counter stay in ``kvr_seq``, and so does the flag
that marks the current phase as started, because the state machine clears it.

``kvr_seq_walk`` holds the start-up charge walk outside the state machine.
It decodes received CHARGE and SKIP frames for the current phase, starts the
local measurement (``kvr_seq_meas``, placed inside it) and drives the charge
and discharge requests of the measured phase. It also runs the SKIP timer and
decides when a CHARGE or SKIP frame is loaded.

=========================  =========  =========================================
port                       direction  meaning
=========================  =========  =========================================
``walk_start_i``           in         the walk starts (rising charge start)
``walk_abort_i``           in         the walk stops unfinished
``walk_active_i``          in         the sequencer walks
``walk_phase_i``           in         global phase g of the walk
``walk_live_i``            in         live mask taken at the start
``walk_global_i``          in         global number of each local phase
``walk_started_i``         in         the measurement of g has started
``walk_tx_busy_i``         in         the frame register is full
``walk_match_o``           out        local phases whose global number is g
``walk_meas_start_o``      out        the local measurement starts
``walk_advance_o``         out        the frame for g arrived, g moves on
``walk_owner_o``           out        owner die of that frame, 0 for SKIP
``walk_time_o``            out        its charge time, absent for SKIP
``walk_load_charge_o``     out        load a CHARGE frame
``walk_load_skip_o``       out        load a SKIP frame
``walk_charge_time_o``     out        measured charge time for CHARGE
``walk_charge_o``          out        ``seq_charge_o``
``walk_discharge_o``       out        ``seq_discharge_o``
=========================  =========  =========================================

The walk unit also takes the charge settings, the error samples,
``enum_leader_i`` and the received frame.

``kvr_seq_result`` holds every result register: the local charge times, the
slots and phase count in force, the pending slots and phase count, the table
checksum and the held full set. It contains the switch logic, that is the
move of the pending configuration at a frame start, the early switch that
clears the slots in force, the full switch and the cancel. The state
machine tells it when a computation publishes or ends.

===============================  =========  ===================================
port                             direction  meaning
===============================  =========  ===================================
``result_start_i``               in         the walk starts
``result_join_i``                in         rising edge of ``enum_joining_i``
``result_cfg_take_i``            in         a configuration start is taken
``result_renew_i``               in         a TABLE entry restarts the pending
                                            computation
``result_next_i``                in         the computation is for a pending
                                            configuration
``result_count_end_i``           in         the count ends
``result_sum_i``                 in         checksum of that count
``result_publish_i``             in         one local slot is published
``result_publish_end_i``         in         the last local slot is published
``result_publish_phase_i``       in         local phase being published
``result_perm_i``                in         valid bit and slot read from the
                                            permutation table
``result_live_i``                in         live mask
``result_global_i``              in         global number of each local phase
``result_phases_i``              in         N, entries in the table
``result_present_i``             in         M, present phases counted
``result_walk_wr_i``             in         the walk stores entry g
``result_walk_match_i``          in         local phases whose global number
                                            is g
``result_walk_time_i``           in         charge time of entry g
``result_rx_table_i``            in         a TABLE entry is written
``result_rx_phase_i``            in         its global phase
``result_rx_time_i``             in         its charge time
``result_shed_end_i``            in         the shed bits are formed
``result_shed_none_i``           in         no phase is shed
``result_move_o``                out        the pending configuration moves
                                            into force
``result_cfg_pending_o``         out        a configuration start is pending
``result_done_o``                out        ``seq_done_o``
``result_*_o`` (others)          out        the result outputs of ``kvr_seq``
                                            of the same name
===============================  =========  ===================================

The result unit also takes ``dpwm_frame_start_i``, ``enum_cfg_switch_i``,
``enum_cfg_cancel_i`` and ``lock_full_switch_i`` as they reach the sequencer.

Results
-------

=============================  =============================================
port                           meaning
=============================  =============================================
``seq_done_o``                 high from the end of the first copy, or from
                               a joiner's first switch, until the next start
                               edge or reset
``seq_slot_o``                 slot in force of each local phase, 5 bits a
                               phase
``seq_slot_valid_o``           the local phase is live, below N and present
                               in the configuration in force
``seq_phases_o``               M of the configuration in force, valid with
                               ``seq_done_o``
``seq_local_charge_o``         table entry of each live local phase, 18 bits
                               a phase, the absent code if it was absent
``seq_table_sum_o``            table checksum, 8 bits, valid with
                               ``seq_done_o``
``seq_next_slot_o``            pending slot of each local phase
``seq_next_slot_valid_o``      the local phase has a pending slot
``seq_next_phases_o``          M of the pending configuration
``seq_next_ready_o``           the pending values are complete
``seq_table_sent_o``           one-cycle pulse, the last TABLE frame is done
=============================  =============================================

=============================  =============================================
input                          meaning
=============================  =============================================
``ripple_duty_i``              nominal duty of the ripple cost, 1/256, 1 to
                               255
``enum_cfg_start_i``           one-cycle pulse, a die takes a new pending
                               configuration
``enum_cfg_members_i``         member map, ``MAX_DIES`` bits, stable from the
                               start pulse to the switch
``enum_cfg_switch_i``          sampled with ``dpwm_frame_start_i``, the
                               pending configuration goes into force
``enum_cfg_active_i``          active count A, 6 bits, 0 for every live
                               phase, taken with the start pulse
``enum_cfg_leader_i``          leader index, 3 bits, taken with the start
                               pulse
``enum_table_send_i``          one-cycle pulse, send the table
``enum_joining_i``             the die holds a grant and has not switched
                               into a configuration yet
``enum_join_add_i``            one-cycle pulse, append the entries of a new
                               die
``enum_join_index_i``          index of the new die, 3 bits
``enum_join_live_i``           live phases of the new die, 6 bits
``dpwm_frame_start_i``         frame start of the DPWM timebase
=============================  =============================================

A start edge clears the valid bits, the local charge times, ``seq_done_o``
and ``seq_next_ready_o``. Reset clears every register of the sequencer, the
tables included, and a die reset during a walk takes no further part in it.
The other dies see its phases go silent and the leader skips them.

Verification
------------

The unit testbench (``dv/tests/tb_seq.sv``, list ``seq.list``) runs one to
eight sequencers on a bus model with random arbitration and delivery delays,
``tx_done_i`` up to two cycles after delivery, and an output model driven by
sample counts. Its reference walk is written from the rules above, and its
reference permutation is the ordering search of the model package
(``dv/tests/tb_seq_model.sv``), a line-by-line copy of ``ordering.py``.

The second testbench (``dv/tests/tb_seq_order.sv``) runs eight sequencers of
four phases that measure nothing. It sends the CHARGE and SKIP frames itself
and reads the slot of every global phase from the die that owns it. Its
vectors (``dv/tests/cases/ordering_vectors.txt``) are written by
``dv/model/ordering_vectors.py`` from the Python model, with the permutation,
the latency, and for the 8-phase draws the true ripple of the model's order,
of the exhaustive best and of the natural order.

The bound checker ``kvr_seq_checker`` asserts the transmit handshake, one
local phase active at a time, distinct local slots below M in force and
pending, a bijection of the permutation table onto 0 to M - 1 whenever it is
published, ``seq_next_ready_o`` rising only after a start and held until a
frame start, a restart or a cancel, the switch moving the pending slots, the
full switch moving the full set, slots in force that change only at a frame
start, ``seq_table_sent_o`` as a one-cycle pulse after the last frame is
done, and no more pending phases than a nonzero active count. Its cover points include a TABLE entry that restarts a
computation and a configuration start held during a send. Every test of the
list passes in the event simulator and in Verilator.

======================  ====================================================
test                    content
======================  ====================================================
``seq_single``          one die with one phase, three walks, one from done
``seq_local4``          four local phases, with frequent equal times
``seq_remote``          three local phases among injected remote frames, with
                        absent, saturated and foreign frames
``seq_timeout``         local phases that never reach the threshold
``seq_skip``            leader SKIP for its own phase, a follower's phase and
                        a silent remote phase, with exact timing
``seq_ties``            sixteen equal charge times
``seq_random``          N = 1 to 32 on eight dies, with random live masks,
                        timeouts, sample spacing and duty (also two and three
                        phases per die)
``seq_odd``             N = 3 and 31
``seq_reset``           reset of every die in charge, discharge, a held frame
                        and ranking, then a start in the first cycle after
                        reset; one die reset alone in its own charge
``seq_order_vectors``   the model's permutations of 150 draws at 8 phases
                        (seeds 1 to 3), N = 3, 10 and 31, equal times at 8
                        and 32, and the worst case; the true ripple within
                        1.1 of the exhaustive best and never above the
                        natural order's
``seq_order_commit``    commits with random member sets, a superseded
                        commit, a switch before ready and a walk started
                        during a commit's search
``seq_order_sweep``     N = 1 to 32 with random duty and absent phases, and
                        equal times in the natural order
``seq_order_active``    five tables (N = 32 and random sizes, absent phases
                        on three), six commits each with A = L, 1, 0, L + 1
                        and random, random leaders and member maps, each
                        switched into force
``seq_order_full``      a shed commit switched in and the full switch back
                        to the walk's slots and M, then two shed commits
                        cancelled, one when ready and one during its search,
                        that never reach the slots in force
``seq_join``            a die joins after a walk of three, with an even and
                        an odd present count: the join add, the TABLE frames
                        against the reference table, every die's checksum at
                        the stated edge, the joiner's first configuration,
                        then commits with A = 0, 1, a random A with one die
                        left out and A above L; on the second join one die
                        computes a configuration through the transfer and
                        the sender is asked for one while it sends
======================  ====================================================

The reference active set of both testbenches is ``active_set`` of the model
package, written from the rule above like ``active_set`` in ``ordering.py``,
and the reference median is the model package's ``median_time``. Every
commit checks the pending slots, M and the latency exactly.

Not covered here: the sequencer inside ``kvr_top`` with the real link,
enumeration and lock (the active count, leader, table and join inputs are
tied off in ``kvr_top`` until the enumeration drives them), and clocks that
differ between dies.
