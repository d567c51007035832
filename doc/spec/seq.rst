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
is idle or done. It captures N (``enum_phases_i``), the first global phase
and the live mask, and then walks the global phases g = 0 to N - 1. The
live local phases take consecutive global numbers from
``enum_first_phase_i`` in local index order. N must not exceed
``PHASES_PER_DIE * MAX_DIES``, and the settings must not change during a
walk. A rising edge during a walk or the ranking is ignored.

Every die moves from g to g + 1 when it receives a CHARGE or SKIP frame whose
payload names g, its own frames included, and stores the time in the table
(the absent code for SKIP). Frames of other types, and frames that name any
other phase, are ignored. Nothing but a frame moves the walk, because the
dies' clocks differ.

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

Ranking and slots
-----------------

After the frame for N - 1 the table is ranked. The key of phase g is the
charge time with g below it, so equal times order by global index, the lower
index first. The absent code is larger than every present time, so absent
phases rank after all present ones and get no slot.

N in the pairing rule is M, the number of present phases. With
P = floor(M / 2):

* ranks 2k and 2k + 1 form pair k, for k below P;
* rank 2k takes slot k and rank 2k + 1 takes slot k + P;
* with M odd, the last rank (M - 1) takes slot M - 1.

A single present phase takes slot 0. The slots used are 0 to M - 1, so the
slot length that goes with this permutation is T / M.

The ranking reads the table one entry a cycle and compares one key a cycle.
For each phase it reads its own key, counts the phases that order before it
over N reads, and writes the slot and a valid bit into the permutation table.
It then copies the slots of the local phases to ``seq_slot_o``, one a cycle.

==================================  ==========================================
quantity                            cycles
==================================  ==========================================
last frame to ``seq_done_o``        N (N + 3) + ``PHASES_PER_DIE`` + 2
N = 32, four phases per die         1,126
==================================  ==========================================

The later swap descent on the ripple cost works on the permutation table
between the ranking and the copy of the local slots.

Results
-------

=========================  ===============================================
port                       meaning
=========================  ===============================================
``seq_done_o``             high from the end of the copy until the next
                           start edge or reset
``seq_slot_o``             slot of each local phase, 5 bits a phase
``seq_slot_valid_o``       the local phase is live, below N and present
``seq_local_charge_o``     table entry of each live local phase, 18 bits
                           a phase, the absent code if it was absent
=========================  ===============================================

A start edge clears the valid bits and the local charge times. Reset clears
every register of the sequencer, the tables included, and a die reset during
a walk takes no further part in it. The other dies see its phases go silent
and the leader skips them.

Verification
------------

The unit testbench (``dv/tests/tb_seq.sv``, list ``seq.list``) runs one to
eight sequencers on a bus model with random arbitration and delivery delays,
``tx_done_i`` up to two cycles after delivery, and an output model driven by
sample counts. Its reference walk, ranking and pairing are written from the
rules above. The bound checker ``kvr_seq_checker`` asserts the transmit
handshake, one local phase active at a time and distinct local slots once
done. Every test of the list passes in the event simulator and in Verilator.

==================  ====================================================
test                content
==================  ====================================================
``seq_single``      one die with one phase, three walks, one from done
``seq_local4``      four local phases, with frequent equal times
``seq_remote``      three local phases among injected remote frames, with
                    absent, saturated and foreign frames
``seq_timeout``     local phases that never reach the threshold
``seq_skip``        leader SKIP for its own phase, a follower's phase and a
                    silent remote phase, with exact timing
``seq_ties``        sixteen equal charge times
``seq_random``      N = 1 to 32 on eight dies, with random live masks,
                    timeouts and sample spacing (also two and three phases
                    per die)
``seq_odd``         N = 3 and 31
``seq_reset``       reset of every die in charge, discharge, a held frame
                    and ranking, then a start in the first cycle after
                    reset; one die reset alone in its own charge
==================  ====================================================

Not covered here: the sequencer inside ``kvr_top`` with the real link and
enumeration, and clocks that differ between dies.
