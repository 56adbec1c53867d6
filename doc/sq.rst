Store queue
===========

The store queue (``lk_sq``) holds every store-kind op (store, fence, LR, SC,
AMO) from allocation until it leaves for the store buffer at commit. It has
``SQ_ENTRIES`` entries (56 in the default build), one order ring per thread
and an age matrix over all entries. The allocation unit owns the free list.
The SQ takes its entries from the alloc lanes and returns them on
``sq_free``.

Entries
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Written
     - Meaning
   * - valid
     - 1
     - allocation, release, kill
     - entry is in its thread's ring
   * - linger
     - 1
     - release
     - released in the previous cycle, still visible to the forwarding search
   * - thread, kind, AMO op, aq, ROB id
     - 1, 3, 4, 1, 8
     - allocation
     - from the alloc lane
   * - committed
     - 1
     - commit
     - the core has committed the op
   * - VA, size
     - 48, 2
     - S1
     - first-byte address and size, kept for re-issue
   * - mask0, mask1
     - 8, 7
     - S1
     - bytes of half 0 (doubleword VA[11:3]) and of half 1 (the next one).
       Byte 7 of half 1 is never written and is not stored
   * - offset valid
     - 1
     - S1
     - page offset and masks are written
   * - frame0, frame1, PA valid
     - 28 + 1 per half
     - S1 clears, S2 sets
     - PA[39:12] of each half, clear while PA-pending
   * - walk wait, re-issue
     - 1, 1
     - S2, walk done, re-issue
     - missed the TLB, waiting for the walk or for the re-issue port
   * - exception
     - 1
     - S2
     - the translation faulted, the entry waits for its flush
   * - data valid, data
     - 1, 64
     - store-data pipe
     - store data as issued, byte 0 in the low bits

The control bits are reset. Every flag that an entry gathers (offset valid,
PA valid, data valid, committed, walk wait, re-issue, exception) is cleared
when the entry is allocated, never when it leaves, so a forwarding search
that selected the entry in stage 2 reads its old fields in stage 3. The
allocation unit cannot hand the entry out again before that (see Release).

Allocation
----------

The allocation unit asserts ``alloc_sq_we`` on at most one lane per cycle
and names the entry on ``alloc_sq``. The entry becomes valid with the lane's
thread, kind, AMO op, aq and ROB id, its flags clear, it becomes the
youngest in the age matrix and it is pushed at its thread's ring tail. The
SQ does not take ``alloc_rl``. An atomic runs only once no older entry of
its thread is left in the store buffer, so the release bit orders nothing.

Store-address pipe
------------------

A store's first S1 writes its VA and size, sets offset valid and marks both
halves PA-pending. A split store writes both halves at once, in the S1 of
its first slot. The SQ derives the masks: a store of ``b`` bytes at VA[2:0]
``a`` has the mask ``((1 << b) - 1) << a`` over 16 bytes, of which bits 7:0
are mask0 and bits 15:8 are mask1. Half 1 is PA-valid from the start when
mask1 is zero.

At S2 each half presents its translation. A hit writes that half's frame
and sets its PA valid, a fault sets exception, and a miss sets walk wait. An
S2 write in cycle t is visible from cycle t+1, so a load whose stage 2 is in
t or later finds the PA at its stage 3.

A store in walk wait moves to re-issue on the next ``walk_done`` pulse of
its thread after the miss. The TLB ends a walk for every miss in a later
cycle, so a pulse in the cycle of the miss belongs to an older walk and is
not counted. When both halves of a split store miss, the second miss
decides. A store is picked for re-issue only after the S2 of its last half,
so a split store re-enters once.

Re-issue entries are picked oldest first by the age matrix, across both
threads, into the re-issue register (``sq_rei_*``), which holds the store's
thread, entry, VA and size until ``sq_rei_ready``. The entry leaves re-issue
when it is loaded. Its next S1 marks it PA-pending again and it resolves as
before. A kill of the entry drops it from the register too, and the register
then stays empty for that cycle. The thread whose pick goes next is chosen
before any kill is applied, and a killed pick loads nothing, so a flush of
one thread never moves the other thread's store into the register early.

Store-data pipe
---------------

A store-data op accepted in cycle d (``std_valid`` while ``sq_std_ready`` of
its thread is high) writes the data and sets data valid, visible from d+1.
The SQ then asserts ``sq_wake_std_*`` with the store's thread and ROB id in
cycle d+1. A load that saw the entry without data at its stage 3 is at
stage 4 in cycle d+1 or earlier, so a waiter must match the event in the
cycle it parks. A store-data op to an entry that is not valid, or that a
kill removes in the same cycle, is dropped with no event.

Commit and release
------------------

A commit lane whose kind is a store kind marks its thread's next
uncommitted ring entry committed. At most one such lane comes per cycle.
The lane's ROB id must equal the entry's (asserted by the bound checker).

A thread's ring head is ready to leave when it is committed and:

- it is a fence, or
- it is an LR with offset valid and both halves PA-valid, or
- it is a store, SC or AMO with offset valid, both halves PA-valid and data
  valid.

An entry with exception never becomes ready, and the core never commits
it. The store buffer gives two registered readies per thread:
``sq_rel_ready[t]`` means room for one entry and ``sq_rel_pair_ready[t]``
room for two. A thread can be offered when its head is ready and its ready
is high, and, when the head is a store whose halves fall in two lines,
its pair ready is high too. The halves fall in two lines when mask1 is not
zero and either VA[5:3] is 7 or the two frames differ. The release port
carries the offered head's fields while ``sq_rel_valid`` is high, and every
offer is taken in its cycle. When both threads can be offered they
alternate, so at most one entry leaves per cycle and each thread's entries
leave in ring order. A thread whose ready is low never holds back the other
thread's releases. The data leaves in place: byte lane
``(VA[2:0] + k) mod 8`` holds store byte ``k``. A fence carries zero masks
and zero data, and an LR zero data.

An entry released in cycle r leaves its ring at the end of r, stays visible
on ``sq_fwd_*`` through r+1, so that the store buffer has until r+2 to show
it to the search, and is freed on ``sq_free`` in r+1. The allocation unit
can then hand it out from r+2, and its fields change at the end of that
cycle at the earliest, after the stage 3 of any load that saw it in r+1.

Flush
-----

A kill comes from two sources. The core flush arrives on ``kill_valid[t]``
with ``kill_rob``, a single id because the core flushes one thread per
cycle at most. The LSU's own violation arrives on ``viol_kill[t]`` with
``viol_rob``. Both threads can be killed in one cycle, and one thread can be
killed by both sources at once, in which case the older id decides.

A kill of thread ``t`` removes, in the cycle it is seen, every valid
uncommitted entry of that thread whose ROB id is at or after either id of
the thread, where at or after ``k`` means ``(rob - k) mod 256 < 128``. Each
entry compares its id with both, so the SQ never waits for the flush
controller to merge them. Committed entries are never killed, whatever their
ROB id, because a committed store can wait in the SQ while the core reuses
its id.

The killed entries are the youngest of the thread's ring, so its tail moves
back by their number. The kill mask is registered, and the ring counts it
and moves the tail back in the next cycle, before the slot write of any push
in that cycle, so an op allocated right after the flush lands on the
rolled-back tail. In that cycle the ring's count already leaves the killed
slots out. A killed entry keeps its thread field until it is handed out
again, which is two cycles after the kill at the earliest.

An alloc lane of a killed thread in the kill cycle whose ROB id falls in the
range is allocated and killed at once. Killed entries, and such a lane's
entry, are freed on ``sq_free`` in the next cycle. A kill of one thread
never changes the entries, ring, re-issue state or release of the other.

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
     - Waiters
   * - ``sq_wake_std_*`` (thread, ROB id X)
     - the cycle after the data write
     - STDATA waits of that thread on X
   * - ``sq_wake_drain_*`` (thread, ROB id X)
     - the cycle after ``sb_drain_*``
     - PARTIAL and ATOMIC waits of that thread on a ROB id at or before X

The store buffer reports ``sb_drain_*`` once per drained entry (or executed
atomic) with the ROB id of the youngest store merged into it, in a cycle in
which that entry's bytes can already be read from the L1 by a stage 3 read.
The SQ registers it once and passes it on. An entry holds stores of one
line, and entries drain out of program order, so a waiter can be woken by
a drain of another line. It then replays and waits again. A waiter is never
missed, because the entry that holds its store carries a ROB id at or after
the store's.

``sq_order_busy[t]`` is high while the SQ holds a fence of thread ``t``, or
an LR, SC or AMO with aq set, including the cycle after its release. The
store buffer ORs in the ops it holds until they complete, which gives the
LQ its ``fence_busy``.

Ports
-----

Lanes are flattened with lane 0 in the low bits, per-thread fields have
thread 0 in the low bits and per-entry vectors entry 0 in bit 0. ``N`` is
``SQ_ENTRIES`` and ``I`` the SQ index width.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
     - Cycle
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - clock, active-low asynchronous reset
     -
   * - ``alloc_valid``, ``alloc_thread``, ``alloc_kind``, ``alloc_amo_op``, ``alloc_aq``, ``alloc_rl``, ``alloc_rob``
     - 4 lanes
     - in
     - top alloc lanes (``alloc_rl`` is not read)
     - c
   * - ``alloc_sq_we``, ``alloc_sq``
     - 4, 4 x I
     - in
     - lane writes this entry (allocation unit)
     - c
   * - ``sta_s1_valid``, ``sta_s1_sq``
     - 1, I
     - in
     - S1 write of a store
     - S1
   * - ``sta_s1_va``, ``sta_s1_size``
     - 48, 2
     - in
     - VA of the first byte, log2 size
     - S1
   * - ``sta_s2_valid``, ``sta_s2_sq``, ``sta_s2_half``
     - 1, I, 1
     - in
     - S2 result of one half
     - S2
   * - ``sta_s2_miss``, ``sta_s2_fault``
     - 1, 1
     - in
     - TLB miss, translation fault (the pipe reports the cause)
     - S2
   * - ``sta_s2_frame``
     - 28
     - in
     - PA[39:12] of the half on a hit
     - S2
   * - ``walk_done``
     - 2
     - in
     - one-cycle pulse per thread, a walk of that thread has ended (TLB)
     - c
   * - ``sq_rei_valid``, ``sq_rei_thread``, ``sq_rei_sq``
     - 1, 1, I
     - out
     - store to re-present to S1, register
     - c
   * - ``sq_rei_va``, ``sq_rei_size``
     - 48, 2
     - out
     - its access, register
     - c
   * - ``sq_rei_ready``
     - 1
     - in
     - the store-address pipe takes the re-issue register
     - c
   * - ``std_valid``, ``std_thread``, ``std_sq``, ``std_data``
     - 1, 1, I, 64
     - in
     - top store-data issue
     - d
   * - ``sq_std_ready``
     - 2
     - out
     - store data accepted per thread, register (low in reset and in the
       first cycle after it)
     - d
   * - ``sq_wake_std_valid``, ``sq_wake_std_thread``, ``sq_wake_std_rob``
     - 1, 1, 8
     - out
     - store data written, register
     - d+1
   * - ``cmt_valid``, ``cmt_thread``, ``cmt_rob``, ``cmt_kind``
     - 4 lanes
     - in
     - top commit lanes, store-kind lanes mark the SQ
     - c
   * - ``sq_rel_valid``
     - 1
     - out
     - a ring head is ready to leave
     - r
   * - ``sq_rel_ready``
     - 2
     - in
     - per thread, the store buffer has room for one entry (register)
     - r
   * - ``sq_rel_pair_ready``
     - 2
     - in
     - per thread, the store buffer has room for two entries (register)
     - r
   * - ``sq_rel_thread``, ``sq_rel_kind``, ``sq_rel_amo_op``, ``sq_rel_aq``, ``sq_rel_rob``
     - 1, 3, 4, 1, 8
     - out
     - op fields
     - r
   * - ``sq_rel_size``
     - 2
     - out
     - log2 size
     - r
   * - ``sq_rel_word0``, ``sq_rel_mask0``
     - 37, 8
     - out
     - PA[39:3] and bytes of half 0
     - r
   * - ``sq_rel_word1``, ``sq_rel_mask1``
     - 37, 8
     - out
     - PA[39:3] and bytes of half 1 (mask zero when not split)
     - r
   * - ``sq_rel_data``
     - 64
     - out
     - data in place
     - r
   * - ``kill_valid``, ``kill_rob``
     - 2, 8
     - in
     - core flush of the thread from this ROB id on
     - c
   * - ``viol_kill``, ``viol_rob``
     - 2, 8
     - in
     - violation of the thread from this ROB id on (disambiguation)
     - c
   * - ``sq_free``
     - N
     - out
     - entries freed, register (to the allocation unit)
     - r+1, c+1
   * - ``sb_drain_valid``, ``sb_drain_thread``, ``sb_drain_rob``
     - 1, 1, 8
     - in
     - store buffer entry drained, youngest ROB id in it
     - c
   * - ``sq_wake_drain_valid``, ``sq_wake_drain_thread``, ``sq_wake_drain_rob``
     - 1, 1, 8
     - out
     - drained event, register
     - c+1
   * - ``sq_order_busy``
     - 2
     - out
     - a fence or acquire op of the thread is in the SQ
     - c
   * - ``sq_fwd_*``
     - per entry
     - out
     - entry state for the forwarding search (listed in the forwarding note)
     - c

The module takes ``LQ_ENTRIES``, ``SQ_ENTRIES`` and ``FLT_COUNTERS``. Only
``SQ_ENTRIES`` is used.

Rules for the neighbours
------------------------

- S1 and S2 writes name a valid entry. The store-address pipe kills its
  stages by ROB compare on a kill, so no write reaches an entry after its
  kill cycle.
- ``sq_rel_ready`` and ``sq_rel_pair_ready`` are registers. ``sq_rel_valid``
  depends on them in the same cycle, and ``sq_rel_pair_ready[t]`` is never
  high without ``sq_rel_ready[t]``.
- A commit lane names its thread's next uncommitted store-kind op.

Timing
------

Every output is a register except the release port, ``sq_order_busy`` and
the ``sq_fwd_*`` entry state, which are entry registers or a mux of them.
Each ring keeps its head entry decoded in a register, updated from the slot
after the head on a pop and from the push when the push lands in the head
slot. The release path starts from that one-hot. Each thread's port fields
(the head entry's fields, its data turned into place, and the zeroing for a
fence or an LR) are built from its own one-hot, while its flags and two-line
bit are gated with the readies. The thread choice then drives only the last
2:1 mux of the fields, because the pair ready is a late input. The fields
still arrive late in the cycle, and the store buffer must register them
before any compare. Each entry's two-line bit is a compare of its own two
frames, which runs beside the head select.

The flush path is the per-entry ROB compare and the kill mask, which is
registered. The population count per thread and the tail rollback run from
that register in the next cycle.

The re-issue pick finds the oldest waiting entry of each thread from
registers, with one AND-OR over N bits per entry through the age matrix,
and muxes both picks' fields. The choice between the two picks is made from
registers alone. The chosen pick is then compared with its thread's kill by
its own ROB id and committed bit, as its entry would be. The kill thus only
gates the grant and the load, and the per-entry kill mask stays off both.

The allocation lane takes its fields by an AND-OR over the four lanes with
their write enables, because at most one lane writes the SQ. Every lane is
compared with its thread's kill in parallel, and every lane's index is
decoded before its enable selects it. The kill of the new op arrives last,
so it reaches few flops:

- A killed allocation still writes its entry, clears the entry's state and
  takes its row of the age matrix. Only the valid bit stays clear, and the
  entry is freed in the next cycle as before.
- The ring writes the push into its slot and selects the head one-hot
  before the kill. Only the tail and the count take the kill, so a killed
  push lands beyond the tail, or in the head of an empty ring, where nothing
  reads it.

The high bits of the S1 VA leave the address adder last. The entry takes
the page offset in S1 and the page number one cycle later from a single
register, so the adder drives one register instead of every entry. Only
re-issue reads the page number, and an entry can wait for re-issue only
after its S2 miss and the end of a walk, which is later still.

We synthesized ``lk_sq`` alone at 56 entries (``make synth
SYNTH_TOP=lk_sq``) with the slow-corner RVT libraries of the PDK and the
block's port budget (inputs at 40% of the cycle, outputs due at 60%). An
earlier run met 3.125 ns on every path, the worst a route of seven cell
levels from ``sq_rel_ready`` to the release fields with 42.5 ps to spare.
On the release RTL (79,456 cells, 15,991 registers) that route misses by up
to 196.7 ps at 11 levels, to ``sq_rel_data``, and the estimate of the layout
meets the clock with 18 ps. The budget gives a route from input to output a
fifth of the cycle. In the block the readies are store buffer registers and
the fields end in store buffer registers, so the route is a full cycle
there. The layout of the 24-entry variant (``make pnr``) meets the clock
under the same budget. Synthesis spends spare time on area, so the slack
says little about the depth. With a mux for the thread
choice, synthesis merged the two next-word adders into one behind it, which
put 12 levels on ``sq_rel_word1``, so that field's choice is an AND-OR of the
two threads.

The allocation kill, the high VA bits and the re-issue grant are kept off
the entries' state as described above. In ``make synth`` of the whole block
on the release RTL no SQ end point misses the clock. The closest are the
re-issue flags behind the store address input ``sta_base`` (89.2 ps to
spare) and age matrix rows behind ``alloc_kind`` (95.1 ps), 30 SQ end points
in all within 150 ps.

Files
-----

``lk_sq`` holds the lanes, the flush, the rings, store data, events, frees
and the entries, and instantiates ``lk_sq_release`` (release select and
port fields) and ``lk_sq_reissue`` (re-issue pick and register) beside
``lk_sq_entry``, ``lk_sq_ring`` and ``lk_sq_age``.

Sizes
-----

The queue is built at 56 entries and tested at 24, 64 and 6. Each ring has
as many slots as a thread's cap (44 at 56 entries), which no thread can
pass. The age matrix is N by N flops, written at allocation, and serves
both the forwarding search and the re-issue pick.

Verification
------------

The unit testbench (``dv/unit/sq``) drives random allocation, S1, S2 with
misses and faults, walks, store data, commits, kills of one or both threads
and releases against a queue model written from this note, at 56, 24, 64 and
6 entries. Each thread's ready has its own long stalls, at different times,
and the pair ready is high on 60 percent of the cycles with the ready. The
run must see a release while the other thread had a ready head and a low
ready, and a store across two lines held back by its pair ready. It checks
every release, free, wake and re-issue, a page-crossing store that keeps
both frames, the tail rollback, and committed entries whose reused ROB id
falls in a kill range. Long store buffer stalls let committed stores fall
more than 128 ids behind. The port carries no entry index, so the
testbench compares the released entry with the release one-hot inside the
queue. ``alloc_rl`` is still driven at random.

The bound checker (``lk_sq_chk``) asserts ring consistency, that no entry is
lost or held twice, that releases leave in ring order at most one per cycle,
that an offer comes only with its thread's ready (and pair ready for a store
across two lines) and is taken, and that a kill changes only its thread. It
takes the released entry from the release one-hot and asserts that exactly
one entry leaves with each release.

Two formal proofs read the unit, ``f_sq_conserved`` and
``f_flush_isolation_sq`` (see the test plan). The isolation proof compares
the release one-hots of its two copies.

On this version we ran the five test lines of the unit, the top-level smoke
test, the top-level random test on seeds 1 and 2 and at LQ 32 with SQ 24
and LQ 96 with SQ 64, ``lsu_smoke`` and both proofs, and every run passed.
