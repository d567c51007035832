Phase ordering
==============

The sequencer ranks phases by charge time and pairs ranks half a period
apart. We also cost a zigzag order of the same ranks, improve the cheaper of
the two with a short swap descent on the exact summed ripple, and keep the
natural order unless the search beats it by 1/64. The reference model is ``dv/model/ordering.py`` and its
tests are ``dv/model/test_ordering.py``. The RTL must match the model's
integer cost and its choice bit for bit.

A pending configuration is searched over its active phases only, and its
shed phases are treated as absent. The active set follows the shed order of
the sequencer specification (section Active set). In the model it is ``active_set``, which
``search_table`` takes as the set of phases to keep.

Charge time and weights
-----------------------

During the charge a phase drives the output capacitor open loop at the
charge duty ``D_c`` (charge on-time over period). With the load disconnected
and losses neglected the output follows ``D_c Vin (1 - cos(t / sqrt(L C)))``,
so the time to reach the threshold is ``sqrt(L C) acos(1 - V_th / (D_c Vin))``
and depends on the inductance only through ``sqrt(L)``. A phase's peak-to-peak
ripple is proportional to ``1/L``, which makes it proportional to ``1/t^2``.

The model uses the testbench plant (12 V, 150 nH, 1 mF), the reset values of
the charge on-time and threshold (64 counts and 64 error LSB) and an 800 kHz
period. The nominal charge time is 4,192 cycles. A measured time is rounded
up to the next 16-cycle error sample, because the measurement only sees the
threshold on a sample.

Each present phase gets an integer weight from its charge time ``t`` and the
shortest present charge time ``t_min``::

    w = floor(t_min^2 * 4096 / t^2)

The shortest time has weight 4096, so weights are 13 bits. They depend only
on the charge-time table and are computed once after the measurement, with a
shift-subtract divider (13 quotient bits per phase).

Ripple cost
-----------

The cost of an order is the peak-to-peak of the summed inductor ripple over
one period, with every phase switching at the nominal duty ``D``. ``D`` is
given in 1/256 (``duty``, 8 bits, 1 to 255). The sequencer takes it from
``ripple_duty_i``, which ``kvr_top`` ties to 15 (0.7 V from 12 V).

Let ``N`` be the phase count, ``X = N * duty``, ``q = X >> 8`` and
``f = X & 255``. The phase in slot ``s`` turns on at ``256 s`` and off at
``256 s + X`` (modulo ``256 N``), so in time order the edges are:

* the turn-on of slot ``j``, followed by an interval of length ``f``;
* the turn-off of slot ``(j - q) mod N``, followed by an interval of length
  ``256 - f``;

for ``j`` from 0 to ``N - 1``. The edges therefore come in slot order and
need neither a sort nor a search.

The walker keeps ``A``, the summed weight of the phases that are on, and the
running value ``V``:

#. ``W`` is the sum of all weights and ``A`` starts as the sum of the weights
   in slots ``N - q`` to ``N - 1`` (phases still on from the last period).
#. ``V``, its maximum and its minimum start at 0.
#. At every edge ``A`` adds the slot's weight at a turn-on and subtracts it
   at a turn-off. Then ``slope = 256 N A - X W`` and
   ``V = V + slope * length``, where ``length`` is the interval after the
   edge, and the maximum and minimum are updated.
#. The cost is maximum minus minimum.

All arithmetic is exact, with no rounding. After the 2N edges ``V`` is 0
again. The integer cost is the real peak-to-peak (in weight times slot
length) multiplied by ``N * 65536``. Widths cover every ``N`` up to 32 and
every ``duty``:

===========  =====  ====================================
value        bits   range
===========  =====  ====================================
weight       13     0 to 4096, unsigned
W, A         18     up to 32 x 4096, unsigned
X            13     up to 32 x 255, unsigned
slope        31     signed
step         40     signed, slope times length (9 bits)
V, extremes  43     signed
cost         42     unsigned
===========  =====  ====================================

Search
------

The candidates are costed in this order:

#. The natural order (slot ``s`` holds the ``s``-th present phase in global
   order).
#. The paired order. Phases are ranked by charge time with ties broken by
   global index. With ``P = floor(N/2)``, rank ``2k`` takes slot ``k`` and
   rank ``2k+1`` slot ``k + P``. When ``N`` is odd the last rank takes slot
   ``N - 1``.
#. The zigzag order, when ``N`` is 2 or more. With ``U = ceil(N/2)``, rank
   ``k`` below ``U`` takes slot ``2k`` and any other rank ``k`` takes slot
   ``2 (N - 1 - k) + 1``, so the slots hold the shortest, the longest, the
   second shortest, the second longest time and so on. With one present
   phase the search ends after the paired order.
#. The swap descent. It starts from the zigzag order if that costs strictly
   less than the paired order, and from the paired order otherwise. One pass
   tries the slot pairs ``(a, b)`` with ``a < b`` in the order (0,1), (0,2)
   ... (0,N-1), (1,2) ... (N-2,N-1). A swap is kept when it lowers the
   descent's cost and undone otherwise, and the next pair is tried on the
   current order. The descent stops after 3 passes or after a pass that
   keeps no swap.

With ``C_n`` the natural order's cost and ``C_d`` the cost the descent ends
at, the natural order is kept when ``C_n - (C_n >> 6) <= C_d``, and the
descent's order is taken otherwise.

The zigzag start is there because the paired order puts neighbouring ranks
half a period apart. When the weights fall into a heavy and a light group,
the best orders alternate heavy and light phases, and single swaps from the
paired order often cannot reach them. The margin on the natural order covers
the resolution of the cost. The charge times resolve weights to about 0.8% at
the nominal charge time and the cost uses the nominal duty rather than the
true one, so orders within a few parts in 1,000 of each other on the integer
cost can be the other way round in true ripple. With equal charge times
every order costs the same and the natural order is kept.

Cycle count
-----------

The walker (``kvr_seq_cost``) processes one edge per cycle. A candidate
costs ``q`` cycles to form the starting ``A``, ``2N`` edge cycles and 4 cycles
of latency. The walker keeps the slope itself rather than ``A``, starting
from ``-X W`` and adding or subtracting ``256 N w`` at each edge, so an edge
cycle holds one table read and one 31-bit add. The product with the interval
length (formed as two narrow products, split at bit 4 of the length), the add
of both into ``V``, the extremes, the peak-to-peak subtraction and the compare
with the best cost each take a cycle of their own. The value after the last
edge is 0 and is not needed, which saves one of these cycles.

A trial swap is applied by exchanging the two slot addresses on the read
side, so the order table is not written for a trial. A kept swap is written
into the table in the tail of the next walk, when both entries have been
read, and until then the reads go through it as well. The next candidate
therefore starts in the cycle after the compare. The zigzag order is written
in a table walk of its own after the paired walk, its slot formed from the
paired slot that the walk reads. When the paired order is the start it is
written again in one more table walk. The worst case has every pass keeping
a swap and ``q = N - 1`` (duty 255):

====  ===============  ==========  ================  ================
N     walk (cycles)    candidates  worst case        at duty 15
====  ===============  ==========  ================  ================
8     27               87          2,349             1,740
32    99               1,491       147,609           102,879
====  ===============  ==========  ================  ================

At 32 phases the worst case is 347 us, about 278 periods at 800 kHz, and a
re-slot's lead must cover it. Around the candidates the sequencer spends
``3N + 15M + R + 7 + B (N + 1)`` cycles on the weights (16 cycles a present
phase), the order builds and the result, and ``N (N + 4) + 1`` on the count
and the ranking, which the sequencer specification gives in full. ``B`` is 1
when the descent starts from the zigzag order, 2 when it starts from the
paired order and 0 when ``M`` is 1. The whole worst case at 32 phases, from
the last CHARGE frame to ``seq_done_o``, is 149,449 cycles (352 us). The last
vector of ``seq_order_vectors`` runs every pass at duty 255 and measures
149,416 cycles, because its descent starts from the zigzag order. No random
32-phase table that we tried starts from the paired order and runs every
pass, so the 33 cycles of the second build come from the formula, which every
test of the sequencer checks exactly.

Results
-------

The target is judged on the true ripple, with weights ``1/L`` and
``D = 0.7/12``. For every draw of 8 inductances within 20% of 150 nH the
chosen order's summed peak-to-peak ripple must be at most 1.1 times that of
the best of all orders, and never above that of the natural order. The check
measures the charge times on the 16-cycle grid, runs the search, and
compares the chosen order with the exhaustive best over all 5,040 orders with
phase 0 in slot 0.

``make test`` runs it in ``test_ordering_target_on_random_draws`` on 200
groups of 50 draws, each group seeded from 25 and its number. Over the
10,000 draws no draw misses either bound, and the worst ratio to the best is
1.0585.

The same model run on single seeds gives the spread of one 50-draw run::

    python3 dv/model/ordering.py --seeds 1 2 3 4 5 6 7 8 9 10 --margin-draws 2000

======  =====  ==========  ==========  ==============  ===============
seed    draws  worst       paired      worse than      natural kept
                           order       natural
======  =====  ==========  ==========  ==============  ===============
1       50     1.0228      1.1773      0               9
2       50     1.0179      1.2150      0               11
3       50     1.0263      1.2089      0               5
4       50     1.0121      1.1946      0               12
5       50     1.0162      1.1843      0               4
6       50     1.0436      1.2172      0               3
7       50     1.0208      1.2197      0               4
8       50     1.0116      1.1759      0               3
9       50     1.0215      1.2195      0               8
10      50     1.0071      1.1839      0               5
0       2000   1.0568      1.2435      0               207
======  =====  ==========  ==========  ==============  ===============

The paired order alone misses the target on every seed. With charge times
that are exact to the cycle (``--ideal``) the 2,000 draws of seed 0 stay
within 1.0568 and none is worse than natural.

``make test`` runs ``test_ordering.py`` in about 25 s. Besides the random
draws it checks the target on seeds 1 to 3, the integer cost against the
float cost, the zigzag order, the start of the descent, the natural order's
margin, bijections at 1 to 32 phases (3 and 31 included), absent phases and
equal charge times. It also checks the shed order on a stack of uneven dies,
active sets that grow by one phase at a time with A, the first phase of every
die being the last to go, absent phases and non-members left out of the
local index, and the lower median.

The RTL is compared with the model by ``seq_order_vectors`` on the 150 draws
of seeds 1 to 3. Every permutation equals the model's, so the worst ratio to
the exhaustive best is the model's 1.0263 and no draw is worse than the
natural order.
