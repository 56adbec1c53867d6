Store buffer
============

The store buffer (``lk_sb``) holds committed stores until they are written
into the L1, and executes fences, LR, SC and AMO. It has 16 line entries
(``LK_SB_ENTRIES``), each holding one 64-byte line of one thread with its
data, byte mask, fence epoch and drain state. A thread holds at most 12
entries (``LK_SB_THREAD_MAX``). Every entry compares and updates in
parallel. There is no search loop and no RAM.

Stores arrive from the SQ one per cycle at commit, merge into an open entry
of their line or take a new one, and drain to the L1 one entry per cycle
under a line lock that the L1 grants. Entries stay visible to the
forwarding search until their bytes can be read from the L1.

Entries
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - entry holds a store or an atomic (reset)
   * - thread
     - 1
     - owning thread
   * - line
     - 34
     - PA[39:6]
   * - mask, data
     - 64, 512
     - bytes written and their values, byte 0 in the low bits
   * - epoch
     - 2
     - the thread's fence epoch when the entry was taken
   * - open
     - 1
     - stores of the thread, line and epoch merge into it
   * - state
     - 3
     - drain state (table below, reset)
   * - kind, AMO op, size, aq
     - 3, 4, 2, 1
     - store, LR, SC or AMO
   * - ROB id
     - 8
     - youngest store merged into the entry
   * - retry
     - 3
     - cycles left before a line found leaving is tried again

Two matrices are kept beside the entries. The age matrix has bit ``e*16+f``
set when entry ``e`` was taken after entry ``f``. The line matrix has bit
``e*16+f`` set when both hold the same line. Both are written when an entry
is taken, from the compares that the merge needs anyway, so no line compare
runs in the drain select.

Release and merge
-----------------

The SQ offers its ring heads on ``sq_rel_*`` (see *Store queue*, section
Commit and release). The store buffer registers the transfer in cycle ``r``
and applies it in ``r+1``, so the bytes are on ``sb_fwd_*`` from ``r+2``.

A store has half 0 in doubleword ``sq_rel_word0`` with bytes
``sq_rel_mask0`` and, when split, half 1 in ``sq_rel_word1`` with bytes
``sq_rel_mask1``. Byte lane ``k`` of ``sq_rel_data`` belongs to whichever
half has bit ``k`` set. Each half with a non-zero mask goes to the line
PA[39:6] of its doubleword. When both halves fall in one line they form one
line update. When they fall in two lines (a line or page crossing, with two
frames in the second case) each line is merged or taken on its own, in the
same cycle.

A line update merges into the thread's open entry of that line and of the
thread's current epoch, if there is one. Otherwise it takes the free entry
of lowest index (the second line of a split store takes the free entry of
highest index). The merged bytes overwrite older bytes, and the entry's ROB
id becomes the store's. At most one entry of a thread is open for a line and
epoch at any time.

An entry stays open while its lock is requested and after it is granted,
until its write is loaded, so that stores to a line being drained combine
into the write. Such a locked entry has read, or will read, only the
doublewords that were partly written when it was picked. It therefore takes
a merge only when every doubleword that the update writes in part already
has bytes in the entry. Any other update of its line closes the entry and
takes a new one, which becomes the open entry and drains after it.

The store buffer gives the SQ two registered readies per thread.
``sq_rel_ready[t]`` is high when thread ``t`` has room for one more entry,
and ``sq_rel_pair_ready[t]`` when it has room for two. Both are computed a
cycle ahead. They count the store being applied at its exact need after
merging, and the store being taken as one new entry, two for a store across
two lines and none for a fence. Each must fit the free entries as well as
the thread's cap. A transfer happens when ``sq_rel_valid`` is high with
``sq_rel_ready`` of ``sq_rel_thread``. The SQ offers a thread only while
its ready is high, and a store across two lines only while its pair ready
is high, so every offer is taken and a thread can fill all of its entries
with single-line stores.

The readies of the two threads are independent. A thread at its cap, for
example with every entry waiting for ownership, does not hold back the
other thread's releases, which can be taken in every cycle while two or
more entries are free. Note that a store being taken is counted as a new
entry although it may merge, because its line hits are only registered in
that cycle. A thread that streams stores into lines whose entries are still
draining can therefore see its ready drop for a cycle when a single entry
is left.

A fence takes no entry. It advances the thread's epoch and is held as the
thread's pending fence. LR, SC and AMO each take a new entry. They do not
merge and are not open. Their mask is the bytes of the access and their data
holds the rs2 operand in place (unused for LR).

Drain
-----

Each entry moves through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Open
     - Meaning
   * - IDLE
     - yes
     - waiting to be picked
   * - LOCKREQ
     - limited
     - lock requested, waiting for the answer
   * - OWNREQ
     - yes
     - line not owned, ownership request to be sent
   * - OWNWAIT
     - yes
     - ownership requested, waiting for ``dc_sb_own_done``
   * - BACKOFF
     - yes
     - line was leaving, waits ``retry`` cycles
   * - WRREADY
     - limited
     - line locked and data merged, waiting for the write port
   * - WRWAIT
     - no
     - write sent, waiting for ``dc_sb_wr_done``
   * - AMOEXEC
     - no
     - atomic line locked, result being computed

A store entry can be picked for drain when it is IDLE and:

- no older entry of its thread has another epoch, so it belongs to the
  thread's oldest epoch,
- no older entry of its thread holds the same line,
- no entry of either thread holding the same line is between LOCKREQ and
  WRWAIT, so the store buffer holds at most one lock per line.

An LR, SC or AMO can be picked when it is IDLE, no older entry of its thread
exists, no other atomic is executing, no entry of its line is locked and,
for an LR, its line is not being yielded to a snoop (see `LR hold`_).

Each cycle one entry is picked and placed in the lock request register. The
conditions above are evaluated a cycle ahead, and the choice of each thread
for the next cycle is registered. It is the oldest eligible entry whose
banks were all free by ``dc_sb_bank_busy``, else the oldest eligible entry.
The choice
already leaves out the entry picked in the cycle it was made, entries of
that entry's line, every atomic when that pick started one, and every LR
when a yield starts. Any other change of state only makes an entry eligible
later. An entry therefore becomes eligible one cycle after it becomes IDLE,
and the bank hint is a cycle old when the pick uses it.

An entry whose line the release register updates in the same cycle is not
picked in that cycle, and its write is not loaded in that cycle, so a merge
does not race the pick or the write. When the registered choice of a thread
is such an entry, the thread has no pick in that cycle. The threads
alternate when both have a choice. The read banks are fixed at the pick,
which is why a locked entry takes only the merges described in `Release
and merge`_.

The lock request names the words to be read (``sb_dc_lock_rd_banks``).
These are the doublewords whose mask is neither all zero nor all ones, or
the doubleword of an LR, SC or AMO. The L1 answers each request once, naming
the entry:

.. list-table::
   :header-rows: 1

   * - Answer
     - L1 state of the line
     - Entry goes to
   * - GRANT
     - M, or E (the L1 moves it to M)
     - WRREADY (store) or AMOEXEC (atomic), with the read words merged under
       the entry's mask (a merge in the same cycle keeps its bytes)
   * - NOTOWN
     - S, I or a pending fill
     - OWNREQ
   * - LEAVING
     - marked leaving for an eviction or a dirty snoop, or a snoop of the line waits
     - BACKOFF for 7 cycles

A store entry that was closed by an update it could not take opens again on
NOTOWN or LEAVING only when no younger entry of its thread holds its line.
A granted line is locked in the L1 until the write of the entry is done.
Until then it is not evicted or marked leaving, and no snoop is answered
for it.

Each thread has one pending ownership request register, which takes the
thread's oldest OWNREQ entry when it is empty or being emptied. The entry
then waits in OWNWAIT. The L1 gives each thread its own ready
(``dc_sb_own_ready``), which it holds low while the thread's register in the
L1 is full or the thread's ownership requests are at their quota. The output
register ``sb_own_*`` is loaded from a pending register only while that
thread's ready is high, and not for the thread it shows in the same cycle,
whose ready falls once the L1 takes it. When both threads can be loaded they
alternate. The output shows a request for one cycle. The pending register is
emptied only when the L1 takes the request, so a request shown in a cycle in
which its ready fell is shown again later. A thread whose ready stays low
therefore never holds the output against the other thread, and a thread with
many lines to own gets at most every other request slot while the other
thread has a request waiting. The L1 chooses GetM or Upgrade. Every accepted
ownership request gets one ``dc_sb_own_done`` for its line, which returns
every OWNWAIT entry of that line to IDLE. The line may have been taken away
again by then, in which case the next lock answer is NOTOWN once more. An
entry waiting for ownership keeps merging, and entries of other lines and of
the other thread keep draining.

The write request carries the whole doublewords of every touched bank with
the merged data, because the data macros have no write mask. A write ends
the entry's lock. An entry whose write is done (``dc_sb_wr_done``) in cycle
``d`` is freed at the end of ``d``, its bytes can be read by a stage 3 read
from ``d+1``, and the store buffer reports it on ``sb_drain_*`` and, when it
wrote any byte, on ``sb_lev_*`` in ``d+1``.

At most three writes are outstanding, counting those in WRWAIT other than
the one whose done comes in the cycle. A counter of the WRWAIT entries
stands for a count over the entries. The L1 takes a write in the cycle
after it is loaded and reports it done two cycles later at the earliest, so
three keep one write per cycle going. A write is sent only while
``dis_sb_ready`` is high, so a full probe queue holds back the drain.

Fences
------

A fence released in cycle ``r`` becomes the thread's pending fence in
``r+1``. Every store of the thread in the store buffer is then older than
the fence, because the core commits nothing younger before the fence
completes. The fence has performed once the thread holds no entry. It is
then reported to the LQ and completes after the line searches it waits for
(see `Ordered completion`_). All fence kinds are treated as rw,rw. Its
ordered completion carries data 0.

The epoch field is still kept and checked, so that drain order stays right
if the core ever commits past a fence. Two epoch bits cover the at most two
epochs that the ordered completion rule leaves live.

Atomics
-------

An atomic executes when it is the oldest entry of its thread, one atomic at
a time over both threads. It locks its line as a drain does, reading its
doubleword. In the cycle after the pick, the atomic unit reads the op, size,
line and rs2 operand from the entry into its registers, extending a WORD
operand as the compare needs, and the loaded doubleword is taken in the same
way at the grant. AMOEXEC lasts two cycles. The result is computed and
registered in the first, and written into the entry in the second:

.. list-table::
   :header-rows: 1

   * - Kind
     - Write
     - ``ord_data``
   * - LR
     - none
     - loaded value, sign-extended for WORD
   * - SC, reservation valid on its line
     - rs2
     - 0
   * - SC, otherwise
     - none
     - 1
   * - AMO
     - ``op(loaded, rs2)``
     - loaded value, sign-extended for WORD

WORD operations use the 32 bits at the access's address and leave the other
half of the doubleword unchanged. MIN and MAX compare signed, MINU and MAXU
unsigned. The add and the compares (a minus b) each have a 64-bit Sklansky
prefix tree, written out gate by gate, so the op only selects the result.
An atomic without a write sends a write request with no banks, which only
ends the lock. The ordered completion is sent after the write is done. An
acquire (aq) has performed at that point and waits for its line searches as
a fence does. The entry is freed and reported on ``sb_drain_*``
like a store.

The atomic unit keeps the op's fields and its entry number until the ordered
completion is sent, so the next atomic of either thread is picked only after
that. An atomic released into the freed entry in the meantime is not offered
to the pick, because it would otherwise pass for the running one.

Reservation
~~~~~~~~~~~

Each thread has one reservation (a line). An LR sets it when it executes,
in the cycle after its line is granted. It is cleared by:

- an SC of the thread, which checks it first,
- ``dc_sb_lev_valid`` with ``dc_sb_lev_inv`` for the line (snoop invalidation
  or eviction),
- a write of the other thread into the line, at its ``dc_sb_wr_done``.

Stores of the thread itself leave it.

LR hold
~~~~~~~

When an LR executes and neither thread holds its line, the hold of the
thread starts. ``sb_dc_hold_valid`` and ``sb_dc_hold_line`` then tell the L1
to answer no snoop, choose no victim and mark no leaving for that line. The
hold is set before the write of the LR ends the lock, so the line stays
protected. It lasts 64 cycles (``LK_LR_HOLD_CYCLES``) and ends earlier at
the next SC of the thread or when the reservation is cleared. A repeated LR
to the held line leaves the hold and its count unchanged. An LR to another
line ends the hold and starts one for its own line.

The L1 raises ``dc_sb_hold_snoop`` of a thread while a snoop waits for its
held line. When a hold ends with that bit high, the line is yielded (one
yield register per thread). No LR to it is picked, and no LR starts a hold
on it, until a line event for it (``dc_sb_lev_valid``) shows that the snoop
was answered. The second rule covers an LR that was granted as a repeated
LR just before the hold expired and executes just after. The hold does not
delay drains of either thread to the line, which lock it as usual.

While a snoop waits for the held line, the L1 answers LEAVING to every lock
of the line except the SC of the holding thread, which the lock request
marks with ``sb_dc_lock_sc``. That SC is granted, succeeds and ends the
hold, and the snoop is answered after its write.

Ordered completion
------------------

A fence or acquire that has performed is reported to the LQ on
``ord_performed_*``, one op per cycle with the threads alternating, so that
line events from then on take their snapshots without the ordering of the
op. In the cycle that decides the report we record the probe queue entries
of the thread that are busy (``dis_probe_busy``), including those of events
in that cycle, because their snapshots were taken while the op still
ordered the younger loads of the thread. The op completes once each of
those entries has reported its end on ``dis_probe_done``, or in the
reporting cycle itself when none is busy. Later events never delay it, so
the wait is bounded by the life of the entries that were busy, at most
eight. Without that, a steady stream of events of the thread could hold a
fence indefinitely.

``ord_*`` is a register. An atomic result has priority over fences, and the
two threads' fences alternate. ``sb_order_busy`` of a thread is high from
the cycle after the store buffer applies a fence or an atomic with aq
(``r+2``) through the cycle after its ordered completion. The SQ covers the
cycles before.

Files
-----

``lk_sb`` holds the entries, the per-entry decode and the forwarding view,
and instantiates one module for each section above:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lk_sb_release``
     - release register, line compares and merge, free entry picks, age and
       line matrices, release readies
   * - ``lk_sb_drain``
     - drain conditions and select, lock, ownership and write requests,
       write done events
   * - ``lk_sb_atomic``
     - atomic state and execution, with the ALU ``lk_sb_amo``
   * - ``lk_sb_hold``
     - both threads' reservations and holds (``lk_sb_resv``) and the yields
   * - ``lk_sb_order``
     - fence epochs and pending fences, performed reports, ordered completion,
       order busy
   * - ``lk_sb_entry``
     - one entry

Ports
-----

``B`` is 16. Per-entry vectors have entry 0 in the low bits, thread vectors
thread 0 in bit 0.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - clock, active-low asynchronous reset
   * - ``sq_rel_valid``, ``sq_rel_thread``, ``sq_rel_kind``, ``sq_rel_amo_op``, ``sq_rel_aq``, ``sq_rel_rob``, ``sq_rel_size``
     - 1, 1, 3, 4, 1, 8, 2
     - in
     - SQ release, op fields
   * - ``sq_rel_word0``, ``sq_rel_mask0``, ``sq_rel_word1``, ``sq_rel_mask1``, ``sq_rel_data``
     - 37, 8, 37, 8, 64
     - in
     - PA[39:3] and bytes of each half, data in place
   * - ``sq_rel_ready``
     - 2
     - out
     - room for one entry per thread, register (low in reset)
   * - ``sq_rel_pair_ready``
     - 2
     - out
     - room for two entries per thread, register (low in reset)
   * - ``sb_dc_lock_valid``, ``sb_dc_lock_entry``, ``sb_dc_lock_thread``, ``sb_dc_lock_sc``, ``sb_dc_lock_line``, ``sb_dc_lock_rd_banks``
     - 1, 4, 1, 1, 34, 8
     - out
     - lock request, register, held until taken. ``sb_dc_lock_sc`` is high for an SC
   * - ``dc_sb_lock_ready``
     - 1
     - in
     - L1 takes the lock request
   * - ``dc_sb_lock_rsp_valid``, ``dc_sb_lock_rsp_entry``, ``dc_sb_lock_rsp_status``
     - 1, 4, 2
     - in
     - lock answer: GRANT 0, NOTOWN 1, LEAVING 2 (no ready)
   * - ``dc_sb_lock_rsp_data``
     - 512
     - in
     - the requested doublewords with GRANT
   * - ``sb_dc_wr_valid``, ``sb_dc_wr_entry``, ``sb_dc_wr_thread``, ``sb_dc_wr_line``
     - 1, 4, 1, 34
     - out
     - write request, register, held until taken
   * - ``sb_dc_wr_banks``, ``sb_dc_wr_mask``, ``sb_dc_wr_data``
     - 8, 64, 512
     - out
     - doublewords written, store bytes among them, line data
   * - ``dc_sb_wr_ready``
     - 1
     - in
     - L1 takes the write request
   * - ``dc_sb_wr_done_valid``, ``dc_sb_wr_done_entry``
     - 1, 4
     - in
     - write is in the data macros and the lock is released
   * - ``sb_own_valid``, ``sb_own_thread``, ``sb_own_line``
     - 1, 1, 34
     - out
     - ownership request, register, shown for one cycle and only after a
       cycle in which the thread's ready was high
   * - ``dc_sb_own_ready``
     - 2
     - in
     - per thread, the L1 takes a request of the thread
   * - ``dc_sb_own_done_valid``, ``dc_sb_own_done_line``
     - 1, 34
     - in
     - an ownership request for the line has ended
   * - ``dc_sb_bank_busy``
     - 8
     - in
     - bank hint for the drain select
   * - ``sb_dc_hold_valid``, ``sb_dc_hold_line``
     - 2, 2 x 34
     - out
     - LR hold per thread, register
   * - ``dc_sb_hold_snoop``
     - 2
     - in
     - a snoop waits for the thread's held line
   * - ``dc_sb_lev_valid``, ``dc_sb_lev_line``, ``dc_sb_lev_inv``
     - 1, 34, 1
     - in
     - the L1 answered a snoop or evicted a line, ``inv`` when the line left
   * - ``sb_lev_valid``, ``sb_lev_thread``, ``sb_lev_line``
     - 1, 1, 34
     - out
     - store buffer write into the L1 (line event for the other thread's
       filter), register
   * - ``dis_sb_ready``
     - 1
     - in
     - probe queue has room for the writes in flight
   * - ``sb_drain_valid``, ``sb_drain_thread``, ``sb_drain_rob``
     - 1, 1, 8
     - out
     - entry drained or atomic done, youngest ROB id in it, register
   * - ``sb_fwd_valid``, ``sb_fwd_thread``, ``sb_fwd_line``, ``sb_fwd_mask``, ``sb_fwd_data``
     - B, B, B x 34, B x 64, B x 512
     - out
     - entry state for the forwarding search, registers
   * - ``sb_fwd_atomic``, ``sb_fwd_rob``, ``sb_fwd_younger``
     - B, B x 8, B x B
     - out
     - atomic entry, youngest ROB id, age matrix, registers
   * - ``ord_valid``, ``ord_thread``, ``ord_rob``, ``ord_data``
     - 1, 1, 8, 64
     - out
     - ordered completion, register
   * - ``ord_performed_valid``, ``ord_performed_thread``, ``ord_performed_rob``
     - 1, 1, 8
     - out
     - fence or acquire performed, to the LQ, register
   * - ``dis_probe_busy``
     - 2 x 8
     - in
     - probe queue entry in use by the thread, or written in this cycle
       (thread 0 entries in the low bits)
   * - ``dis_probe_done``
     - 8
     - in
     - the entry's search ended in the previous cycle
   * - ``sb_order_busy``
     - 2
     - out
     - a fence or acquire of the thread is held, register

The module takes ``LQ_ENTRIES``, ``SQ_ENTRIES`` and ``FLT_COUNTERS`` and uses
none of them.

Rules for the L1
----------------

- Ready inputs must not depend on the matching valid in the same cycle.
- ``dc_sb_own_ready`` of a thread, once high, should stay high until a
  request of the thread is taken. A ready that falls without a take costs
  the request a later showing but loses nothing.
- A lock answer comes in a cycle after the request was taken, once per
  request. GRANT means the line is M, is locked, and the data of the
  requested doublewords is the line's current content.
- A write request names a locked entry. The L1 writes the banks in any
  order and raises ``dc_sb_wr_done`` when every bank is written, at most
  once per cycle. From the next cycle a stage 3 read returns the new data,
  and the line is unlocked. The order of ``dc_sb_wr_done`` is the global
  order of the store buffer's L1 writes for the memory model.
- A line under a lock or an LR hold is not a victim and is not marked
  leaving, and no snoop is answered for it. When a hold ends, a waiting
  snoop for the line is answered before the L1 grants a new lock to that
  line.
- A line event is reported for every snoop answered and every line
  evicted.

Timing
------

Every output is a register: the request registers, ``sq_rel_ready`` and
``sq_rel_pair_ready``, ``ord_*``, ``sb_drain_*``, ``sb_lev_*``,
``sb_order_busy``, the holds, and ``sb_fwd_*``, which are the entry
registers and the age matrix themselves. The two lines of a store are
compared with every entry in the cycle it is taken, against the entries as
they will stand in the next cycle (an entry taken or written out in this
cycle is accounted for), and the hits are registered with whether the store
spans two lines. The release then applies in the next cycle from registers:
the merge decision, the free-entry picks and the byte merge. The doubleword
check of a locked entry (the update's partly written doublewords against the
entry's banks) is eight gates per entry beside the merge decision. The
registered line hits of the release also hold back the write select and the
drain pick, which adds one AND per entry, so no line compare reaches the
registered drain choice. The drain conditions are one AND-OR over 16 bits per
entry for each condition (age, line and epoch matrices) and an oldest pick
over the same matrix, and they end in the registered choices. In the cycle
of the pick only the line hits of the release against the two choices, the
thread alternation and the index select remain.

The pick of a cycle also decides the next choice, because the picked entry,
the entries of its line and, for an atomic, every atomic leave the next
pool. A new yield likewise takes every LR out. Feeding the pick into the
conditions put the release register, the line hits, the thread alternation
and the oldest pick in one path of 38 levels. The next choice of each thread
is therefore made for each of the three pick outcomes (no pick, or the
choice of either thread) and for a new yield or none, 12 choices in all,
and the pick and then the yield only select among them. This costs about
2,600 cells and leaves the cycle behaviour unchanged.

Two cycles were added for timing, and neither costs a stated figure:

- An entry becomes eligible for the pick one cycle after it becomes IDLE,
  because the drain conditions are registered. The pick rate stays one per
  cycle, so the store drain rate is unchanged. An entry of a store stream
  lives one cycle longer, which holds at most one more entry per stream (11
  rather than 10 in the streaming phase of the unit test).
- AMOEXEC lasts two cycles, because the 64-bit ALU takes most of a cycle at
  the slow corner and its result goes into the entry data. An atomic holds
  its line one cycle longer. No throughput figure counts atomics.

The op fields of an atomic are read in the cycle after the pick, which is
before the lock answer can come, so the ALU starts from registers.

The release readies start from the L1's write-done report, which ends an
entry's count in the same cycle. Each thread's kept entries and the free
entries are counted by adder trees over the 16 entries. Every count is
compared in advance with each amount the two stores can add (0 to 4, and one
more for the pair ready), and the two needs only select among the results.
The need of the store being applied comes from its line compares and picks
by a shift, and the need of the store being taken comes from the SQ's offer,
which arrives last, and picks by an index.

Note that synthesis does not keep the prefix trees. Where a path has time to
spare it rebuilds the add as a chain of full-adder and majority cells, so the
slack of the atomic result depends on that choice.

The store buffer is laid out by its six parts (one entry, the release, the
drain, the atomic unit, the hold and the order), each part top at full size.
Every part routes with no unrouted net and no DRC violation, meets setup and
hold at both corners and is proved equal to its RTL, and *Layout*, section
Results, gives the figures. In ``make synth`` of the whole block on the
release RTL no store buffer end point comes within 150 ps of the clock, and
``make synth SYNTH_TOP=lk_sb`` reports the slack and worst paths of the unit
alone.

Reset
-----

Reset empties the store buffer. Entries, states, epochs, the pending fences,
reservations and holds are cleared, and committed stores not yet written
are lost. The L1 side is reset with the store buffer, so answers for
requests sent before the reset do not arrive after it. A flush does not
touch the store buffer, whose entries are committed.

Verification
------------

The unit testbench (``dv/unit/sb``) drives the release port as the SQ does
(offers held until taken, threads alternating, nothing younger than a fence
or atomic before its completion) and models the L1 behind the drain port.
The L1 model answers locks and writes after random delays with random
readies, grants ownership in M or E after 3 to 30 cycles, marks lines
leaving while a dirty snoop or eviction copies them, snoops and evicts lines
that are neither locked nor held, makes outside writes to snooped lines, and
raises random bank hints and probe queue stalls. A model of the probe queue
takes line events of each thread into its lowest free entry and keeps each
busy for 2 to 24 cycles. A reference model written from this note keeps,
per thread, the stores released and not yet written and the reservation,
and checks:

- every L1 write: its mask, banks and every byte of every written
  doubleword, including the bytes kept by the read-modify-write,
- that a write goes only to a locked line in M that is not leaving,
- the forwarding view every third cycle, and that every store is visible
  from the second cycle after its release until its write,
- every ordered completion (fence after all older writes, LR and AMO values,
  SC results), ``sb_order_busy``, the drained and line events,
- every performed report (only for a waiting fence after all older writes or
  an acquire after its atomic, once per op, with its ROB id), that a fence or
  acquire completes only after such a report and after every entry that was
  busy for its thread in the reporting cycle has ended, and that it does not
  wait more than six cycles after the last of them,
- that a snoop waits for a hold at most 72 cycles and that no LR to a
  yielded line is requested.

The release side offers a thread only while its ready is high and a store
across two lines only while its pair ready is high, as the SQ does.

The directed phases are:

- a release in the first cycle after reset,
- merging of twelve stores to one unowned line into at most two writes,
- one thread draining 40 stores while eight entries of the other wait for
  ownership,
- the cap of 12 reached through a store across two lines,
- isolation at the cap. Thread 0 fills all 12 entries with single-line
  stores to lines whose ownership is withheld, its 13th store is not taken,
  and 64 word stores of thread 1 to four owned lines must be taken in 64
  consecutive cycles while the ready of thread 0 stays low,
- ownership turns. Thread 0 has ten ownership requests behind an L1 that
  takes one request in ten cycles, and once the lock of thread 1 is
  answered NOTOWN at most two requests of thread 0 may go before that of
  thread 1. Both readies rise in the same cycles and stay high until a
  take, as those of the L1 do,
- the ownership quota. The L1 model holds the ready of thread 0 low, as at
  its quota, while six stores of thread 0 wait for ownership, and four
  stores of thread 1 to unowned lines must get their requests taken and be
  written within 400 cycles,
- fences,
- a search stream, in which thread 0 has a new line event in every cycle
  with a free probe queue entry while six fences and three AMOs with aq of
  thread 0 and six fences of thread 1 run. All nine ops of thread 0 must
  complete, at least one must wait for a search, and none may wait longer
  than 30 cycles after its report,
- LR/SC success, SC without a reservation, and a store of the sibling
  breaking a reservation,
- every AMO operation on a doubleword and on both words,
- an SC that succeeds because the hold keeps a snoop away, and a hold
  expiring with a waiting snoop and repeated LRs,
- an LR, SC or AMO of thread 1 released into the entry that an acquire AMO
  of thread 0 freed while the acquire waits for its searches (twelve times,
  zero to three cycles after the drained event),
- stores across a page into two frames,
- a reset in the middle of traffic followed by a release in the first cycle
  after it.

In every cycle the model checks that a shown request follows a cycle in
which the ready of its thread was high.

A streaming phase offers a doubleword store of each thread in turn
in every cycle, 200 per thread, each thread to eight owned lines in turn so
that no store merges. The L1 model then answers a lock four cycles and a
write two cycles after taking it, with its readies and ``dis_sb_ready`` held
high, as the L1 does for an M line. Every one of the 400 stores must be
taken in 400 cycles, and a thread's ready must be high in every cycle after
one in which at least three entries were free and the thread held at most
nine. At most 12 entries may be in use, which shows that the drain keeps
pace. A random phase of 4,000 ops (stores of every size and alignment,
fences and atomics on ten lines) follows, and the final memory is compared.

The test list runs seeds 1 to 4, each in under a second in the simulator.
The split into the present files was checked by running seeds 1 to 4 before
and after it, which printed the same summary lines.

With the ownership requests of the earlier design (one register, oldest
first over both threads) the ownership phase saw four to nine requests of
thread 0 first, and with a ready that left room for two entries the
isolation phase saw thread 0 stop at 11 at seed 1. With the write limit of
the earlier design (two in WRWAIT, counting the one done in the cycle), the
streaming phase took 778 cycles for its 400 stores and filled all 16
entries at seed 1.

Four single-line faults in the merges into locked entries (no doubleword
check, a write loaded in the cycle of a merge, a failed merge that leaves
the entry open, the fill of the lock answer dropped in the cycle of a
merge) were each caught at seed 1. Earlier, eight single-line faults (merge
byte order, the read-modify-write fill, the MIN compare, the same-line
drain order, the reservation clear by the sibling, the probe wait of a
fence, the hold start after a yield and the release cap) were each caught
at seed 1. Before the split, the testbench also passed in Verilator, where
seeds 1, 2 and 4 together covered every line and branch point of the four
RTL files of that time except the default arm of the AMO operation case,
which no defined operation reaches. Three runs from a random register state
(seeds 7 to 9) passed as well.

The bound checker (``lk_sb_chk``) asserts:

- the per-thread cap, and that the pair ready implies the ready and comes
  with every store across two lines,
- one open entry per thread, line and epoch,
- the drain conditions, with lines compared directly,
- writes only under a granted lock (so not after a LEAVING answer), write
  banks that match the mask, and written doublewords that are either whole
  in the mask or were read under the lock,
- no merge into an entry whose write is loaded,
- a write counter equal to the number of WRWAIT entries,
- one atomic at a time, with its fields read before its lock answer,
- the request handshakes and quiet outputs in reset,
- holds no longer than ``LK_LR_HOLD_CYCLES`` and no two holds on one line,
- for ownership requests, that a request is shown only after a cycle with
  the ready of its thread high, and that a pending request whose ready
  stays high is taken by the third cycle, whatever the other thread does.

An output register that loads a request whatever the ready and holds it
until taken, as before the per-thread readies, fails seed 1 at once on the
check that a request follows a cycle with its ready high. A write counter
that misses the write done fails seed 1 on the counter check.
