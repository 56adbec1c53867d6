Allocation and sharing control
==============================

The allocation unit (``lk_alloc``) hands out load queue and store queue
entries at rename. It keeps one free bit-vector per queue and one owner bit
per entry, and it counts the entries that each thread holds. Every lane's
index is chosen in the cycle of the request, from registered state, so the
core sees ``alloc_lq`` and ``alloc_sq`` in the same cycle as it presents the
op.

Lanes and indices
-----------------

There are four alloc lanes. A cycle carries at most three loads and one
store-kind op (store, fence, LR, SC or AMO) over both threads, in program
order per thread, and either thread may use any lane.

The LQ index of a load is picked by its ordinal among the cycle's valid
load lanes, counted from lane 0 whether or not the lane's thread is ready:

- the first load takes the lowest free entry,
- the second load takes the second lowest free entry,
- the third load takes the highest free entry.

The store-kind op takes the lowest free SQ entry. The three LQ picks are
distinct whenever three LQ entries are free, which a high ready guarantees
(see `Readiness`_). The picks are made one cycle ahead and registered, both as
one-hot vectors and as indices, so in the alloc cycle a lane's index is a
mux of flops. The next picks are those of the next free vector (after the
cycle's allocations and frees), but that vector is not searched as a whole.
A log-depth prefix search runs on the entries that will be free apart from
the three current picks, and it does not wait for the lanes. The next lowest
two entries are then among the untaken current picks and the two lowest of
that search, and the next highest among the untaken current picks and the
highest of the search. Their order is settled by index compares before the
lanes arrive, so the take bits only select among the candidates. The SQ pick
stays unless it is taken or a freed entry lies below it, and then the lowest
entry of its search replaces it. Because the ordinals do not depend on
the readies, that mux is selected by the valids and kinds alone. A lane's
``alloc_lq`` is the pick of its rank whatever the lane holds, ready or not,
so it waits only for the lanes below it, and it is free on a lane that
receives no LQ entry. The ordinal of each lane is kept as a one-hot rank,
shifted once for every valid load lane below it. The index mux, the write
enables and the take bits are therefore each a flat AND-OR over the four
lanes, and the first store-kind lane is found the same way.

The LQ's age matrix receives the three registered LQ picks as one-hot
vectors (``alloc_lq_pick``, first, second and last) and a take bit per pick
(``alloc_lq_take``), which is set when the load of that ordinal writes the
LQ. Picks are taken in lane order, so a taken pick is younger than every
taken pick before it. The matrix rows update from these vectors with no
index decode, and only the three take bits depend on the alloc lanes.

A lane writes its queue (``alloc_lq_we`` or ``alloc_sq_we``) only when it is
valid, of the right kind and its thread's ready is high. The LQ and SQ take
the op's fields (thread, kind, aq, ROB id, PC) from the top's alloc
ports and the index from this unit.

Reservations, shared pool and caps
----------------------------------

Each queue has a reservation per thread and a shared pool. The values come
from the size include and scale with the queue, so the same RTL runs at
every size.

.. list-table::
   :header-rows: 1

   * - Queue size
     - Reserved per thread
     - Shared pool
     - Cap
     - Cap with more than three MSHRs
   * - LQ 72
     - 16
     - 40
     - 56
     - 26
   * - LQ 32
     - 7
     - 18
     - 25
     - 11
   * - LQ 96
     - 21
     - 54
     - 75
     - 34
   * - LQ 8
     - 1
     - 6
     - 7
     - 2
   * - SQ 56
     - 12
     - 32
     - 44
     - 20
   * - SQ 24
     - 5
     - 14
     - 19
     - 8
   * - SQ 64
     - 13
     - 38
     - 51
     - 22
   * - SQ 6
     - 1
     - 4
     - 5
     - 2

A thread holding ``n`` entries of a queue with reservation ``R`` uses
``max(0, n - R)`` shared entries. The free shared count is the shared pool
less the shared entries that both threads use. A thread may take ``k`` more
entries when both hold:

- ``n + k`` does not pass its cap,
- ``max(0, k - max(0, R - n))`` does not pass the free shared count.

A thread goes past ``R`` only by taking shared entries, and the sibling
therefore cannot take the reserved entries of a thread. The cap drops to the
miss cap while the thread's MSHR count (``dc_mshr_count``) is above three.
The cap only limits new allocations. A thread already above the miss cap
keeps its entries and gets no more until it falls below it.

Readiness
---------

``alloc_ready`` is a register per thread. At the end of every cycle we
compute, from the counts after that cycle's allocations and frees and from
that cycle's MSHR counts, whether the thread could take three LQ entries
and one SQ entry under the rules above. The result is the ready of the next
cycle. The counts after the frees are formed first, and the rules are
evaluated for every split of up to three loads and one store-kind op between
the threads. The lanes then select one of those results.

While ``alloc_ready[t]`` is high the core may present, in the same cycle,
any group of up to three loads and one store-kind op of thread ``t``. Both
threads may allocate in one cycle only if both readies are high and the
combined group keeps to the lane limits. A group that fits for each thread
alone also fits jointly, because each ready covers three loads against the
free shared count.

A valid lane whose thread's ready is low is legal. It does not transfer,
writes no queue and changes no count, and it still takes its place in the
load ordinals. The lane limits (three loads and one store-kind op) are
counted over every valid lane of the cycle, ready or not, and a cycle past
them is a protocol breach. The bound checker fails on such a cycle, and the
unit drops the lanes past the limits to keep its state consistent.

The readies are registers that reset low. They stay low while ``rst_n`` is
low and rise at the first rising edge at which ``rst_n`` is sampled high,
when every queue is empty. No output of the unit depends combinationally on
``rst_n``.

Frees and counts
----------------

The LQ and SQ return entries as bit masks (``lq_free``, ``sq_free``), any
number per cycle. A freed entry is back in the free vector in the next cycle
and is counted off its owner there. The LQ frees a load at commit and, after
a flush, only once the filter removal walk has taken its filter indices.
The SQ frees an entry when it releases it to the store buffer and when a
flush kills it. Freeing an entry that is already free is a protocol breach.

A violation flush can meet alloc lanes of the same thread. This unit still
allocates those lanes and counts them, and each queue kills the ones at or
after the flush ROB id in that cycle and frees them later like any other
killed entry.

Per-thread occupancy is a register output (``alloc_lq_count``,
``alloc_sq_count``) for units that need to know whether the sibling is
active.

Ports
-----

Lane fields are flattened vectors with lane 0 in the low bits, and
per-thread fields have thread 0 in the low bits.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
     - Cycle
   * - ``clk``
     - 1
     - in
     - core clock
     -
   * - ``rst_n``
     - 1
     - in
     - active-low asynchronous reset
     -
   * - ``alloc_valid``
     - 4
     - in
     - lane carries an op
     - c
   * - ``alloc_thread``
     - 4 x 1
     - in
     - thread of the lane
     - c
   * - ``alloc_kind``
     - 4 x 3
     - in
     - op kind (load, store, fence, LR, SC, AMO)
     - c
   * - ``alloc_ready``
     - 2
     - out
     - thread may allocate a full group, register
     - c
   * - ``alloc_lq``
     - 4 x LQ index
     - out
     - LQ entry of a load lane
     - c, combinational
   * - ``alloc_sq``
     - 4 x SQ index
     - out
     - SQ entry of a store-kind lane
     - c, combinational
   * - ``alloc_lq_pick``
     - 3 x LQ entries
     - out
     - first, second and last LQ pick, one-hot each, register
     - c
   * - ``alloc_lq_take``
     - 3
     - out
     - the pick of that ordinal is written this cycle
     - c, combinational
   * - ``alloc_lq_we``
     - 4
     - out
     - lane writes ``alloc_lq`` into the LQ at the end of the cycle
     - c, combinational
   * - ``alloc_sq_we``
     - 4
     - out
     - lane writes ``alloc_sq`` into the SQ at the end of the cycle
     - c, combinational
   * - ``dc_mshr_count``
     - 2 x 4
     - in
     - MSHRs held by each thread
     - c, used for the ready of c+1
   * - ``lq_free``
     - LQ entries
     - in
     - LQ entries freed this cycle
     - c, free from c+1
   * - ``sq_free``
     - SQ entries
     - in
     - SQ entries freed this cycle
     - c, free from c+1
   * - ``alloc_lq_count``
     - 2 x LQ count
     - out
     - LQ entries held per thread, register
     - c
   * - ``alloc_sq_count``
     - 2 x SQ count
     - out
     - SQ entries held per thread, register
     - c

The module takes the parameters ``LQ_ENTRIES``, ``SQ_ENTRIES`` and
``FLT_COUNTERS`` (defaults 72, 56 and 512). ``FLT_COUNTERS`` is unused here
but declared with the size include.

Timing
------

The request-to-index path is the kind decode, a three-lane ordinal and a
mux of the registered picks. The take bits for the LQ's age matrix come
from the same ordinals gated by the readies, which are registers, and the
picks they qualify are flops. Into the unit's registers, the alloc inputs
reach only through the take bits, the per-thread take counts and the store
take. These select the next picks among at most five candidates, the next
counts among four sums, and the readies among the room results of every
split. The prefix search, the index compares, the popcounts of the frees and
the room compares start from registers and the free masks, which the LQ and
SQ drive from registers.

The unit is laid out at full size by ``make pnr`` and meets setup and hold
at both corners with the SDC's clock uncertainty. Its figures are in
*Layout*, section Results, and ``make synth SYNTH_TOP=lk_alloc`` times it
alone. In that run the worst path goes from ``lq_free`` through the
popcounts to a ready register and misses by 20.6 ps, because the port budget
makes the free mask arrive at 40 % of the cycle. In the block the masks come
from LQ and SQ registers at the clock edge.

Verification
------------

The unit testbench (``dv/unit/alloc``) drives random groups, frees and MSHR
counts and compares every index, ready and count with a reference model of
the rules above. Threads that are not ready also present lanes, and the
model expects them to take part in the ordinals and to transfer nothing. It
runs at the default sizes, at LQ 32 and 96, SQ 24 and 64, and at LQ 8 with
SQ 6, and it also checks that the taken picks, in pick order, are the
entries written in lane order.

The bound checker (``lk_alloc_chk``) asserts:

- the lane limits over valid lanes,
- that a lane writes if and only if it is valid and its thread is ready,
- distinct and free indices,
- that the registered picks equal a fresh search of the free vector,
- that the picks at the port are those registers and the taken picks match
  the written lanes,
- that the counts match the owner bits, caps and reservations,
- that the readies are low in reset and rise at the first edge after it.

The testbench also resets the unit in mid-traffic and allocates in the
first cycle after reset. It fails unless the run reached each corner case
it counts (a thread blocked by its
cap, by the shared pool and by the miss cap, a thread allocating from its
reservation while the sibling is at its cap, both threads in one cycle, full
groups, bursts of frees, lanes of a thread that is not ready, and picks
shifted by such lanes). It also builds and passes in Verilator.
