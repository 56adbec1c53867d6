Load queue
==========

The load queue (``lk_lq``) holds every load from allocation to commit. It
has ``LQ_ENTRIES`` entries (72 in the default build), an age matrix over all
entries, and one order ring per thread. Every search is done in parallel
over all entries, and every "oldest" is picked by the age matrix through the
common select ``lk_age_oldest``, which the replay queue also uses.

Entries
-------

An entry is written at allocation, at stage 2 and stage 4 of a load pipe,
when the filter inserts the load at stage 3, and when the load parks.
A misaligned load is split into two halves, each an aligned doubleword, and
the entry keeps both.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Written
     - Meaning
   * - live
     - 1
     - allocation
     - entry holds an uncommitted, unkilled load
   * - removing
     - 1
     - flush
     - killed, waiting for the removal walk
   * - thread, ROB id, PC
     - 1, 8, 48
     - allocation
     - from the alloc lane
   * - prior ROB id
     - 8
     - allocation
     - ROB id of the next older load of the thread, read only while that
       load is in the ring
   * - epoch
     - 1
     - allocation
     - flips at every allocation of the entry
   * - ring slot
     - log2(cap + 1), rounded up
     - allocation
     - slot of the entry in its thread's ring
   * - ordered
     - 1
     - allocation, cleared by performed reports
     - ordered by an older fence or acquire that has not completed
   * - VA, size, signed, split
     - 48, 2, 1, 1
     - stage 2, half 0
     - for re-issue of a parked load
   * - PA word, byte mask
     - 37 + 8 per half
     - stage 2
     - PA[39:3] and the bytes of the half
   * - executed
     - 1 per half
     - stage 4
     - the half read its data
   * - addressed
     - 1 per half
     - stage 2
     - the half's PA word and mask are in the entry
   * - forwarded from SQ, ROB id
     - 1 + 8 per half
     - stage 4
     - the half forwarded from the store with this ROB id
   * - forwarded from store buffer
     - 1 per half
     - stage 4
     - the half forwarded from the store buffer
   * - filter inserted, indices
     - 1 + 2 x 9 per half
     - stage 3
     - counters the filter incremented for the half's line
   * - parked, woken, reason, event
     - 1, 1, 3, 8
     - park port, wake events
     - parked wait (store ROB id or MSHR id)

A stage write names the entry and its epoch, and it is dropped unless the
entry is live with that epoch. A stage 4 write sets the half's executed bit
to the outcome (set when it read its data, clear on replay or exception) and
replaces its forwarded-from fields, so the entry always describes the last
run of each half.

Allocation
----------

The allocation unit picks the entry and asserts its lane's write enable.
The entry becomes live with the lane's thread, ROB id and PC, its epoch
flips, its other state clears, it takes the youngest place in the age
matrix and it is pushed at its thread's ring tail. Lanes of one cycle are
in program order, lane 0 oldest.

A load is marked ordered when its thread's ordering list (below) still
holds an op after the cycle's report, or when an earlier lane of the
same cycle and thread allocates a fence, or an LR, SC or AMO with aq set.

Ordering
--------

A load is ordered while a fence or acquire of its thread that is older than
the load has not performed. A fence has performed when every older store of
its thread has been written to the L1, and an acquire when its atomic has
its result. The store buffer reports this on ``ord_valid``, ``ord_thread``
and ``ord_rob``, which can come before the op's completion to the core,
because the completion also waits for the line searches that were busy in
that cycle. Each thread keeps an ordering list of the ROB
ids of its fences and acquires that have not performed, oldest first. An op joins the
list when its lane writes the SQ (``alloc_sq_we``), which happens on one
lane per cycle at most. It leaves when the report names it
(``ord_rob`` equal to the list head of ``ord_thread``), or when
a kill of its thread covers it. The kill covers the youngest ops of the
list, so the tail moves back to the oldest killed one. A thread holds at
most its SQ cap of these ops plus the one that has been committed and not
yet completed, so the list has ``LK_SQ_CAP + 1`` slots.

The core commits nothing younger than a fence or acquire before its
completion, so the ops of a thread perform in list order, and a load is
ordered exactly while the list head is older than the load. Every listed op
is older than a newly allocated load, so a load is ordered at allocation
when the list is not empty. When the head completes, an ordered load stays
ordered only if the next op of the list is older than it. Each entry
therefore compares its ROB id with the second list op of its thread, which
is a register read, and no entry looks at the rest of the list. Younger
fences and acquires never keep an older load ordered. A report that names
no listed op changes nothing.

The logic does not use ``fence_busy``. The bound checker asserts that it is
high whenever the thread's list is not empty.

Commit
------

The commit lanes carry at most three loads per cycle, in program order per
thread. A load lane pops its thread's ring head. The popped entry stops
being live, its filter indices go out on a removal lane in the next cycle,
and it is freed to the allocation unit in the same cycle as the removal.
The bound checker asserts that the popped entry's ROB id equals the lane's.

Flush
-----

A kill comes from two sources. The core flush arrives on ``kill_valid[t]``
with ``kill_rob``, a single id because the core flushes one thread per
cycle at most, and the LSU's own violation on
``viol_kill[t]`` with ``viol_rob``. A core flush of one thread and a
violation of the other can land in one cycle, so both threads may be killed
together, and the LQ applies both in that cycle. When both sources name one
thread, the older id decides. Every compare below is made against both
sources of the thread, so the LQ never waits for the flush controller to
merge them. Each kill acts on its own thread alone:

- every live entry of thread ``t`` whose ROB id is at or after
  the thread's kill id (modulo 256, within the 128-op window) is killed,
- alloc lanes of thread ``t`` in that cycle are compared too, and a lane
  that falls in the range is allocated and killed at once,
- the ring tail of thread ``t`` moves back to the ring position of the
  oldest killed entry of thread ``t``.

A kill takes the youngest loads of its thread, so the oldest killed entry
is the ring head or the one killed entry whose prior load is not killed.
Each entry compares its prior ROB id with the kill beside its own ROB id,
and no age select is needed. Each thread finds its own oldest killed entry
from its own kill mask, so a kill of the other thread never hides it.
Entries of a thread without a kill, its ring and its parked loads are never
changed, whatever the other thread's kill does.

Each thread keeps the ROB id of its youngest load in the ring. An alloc lane
takes it, or the ROB id of the last earlier lane of its thread in the same
cycle, as its prior ROB id. A rollback sets it to the prior ROB id of the
oldest killed entry. The value is stale while the ring is empty, but the next
load then becomes the ring head, whose prior ROB id is never used.

A killed entry stays allocated, with ``removing`` set, until the removal
walk takes it. Killed entries of both threads join the same walk. The walk
takes the two lowest-numbered removing entries per cycle, whatever their
thread, while ``flt_walk_ready`` is high, sends their filter indices out on
removal lanes 3 and 4 in the next cycle and frees them in that cycle. An
entry is therefore never reallocated before its filter removal. A commit
and a kill of the same thread may meet in one cycle, and the commit must
then pop only entries older than the kill.

Removal lanes
-------------

The removal lanes are registers. Lanes 0 to 2 carry the cycle's commit pops
in lane order, lanes 3 and 4 the walk. A lane carries the thread and, per
half, a valid bit with the two indices that the filter incremented. A lane
whose halves are both invalid still frees its entry. The filter takes all
five lanes in every cycle.

Parking and re-issue
--------------------

A load that waits on store data, a partial overlap, an atomic or a line
fill parks in its entry with the reason and the event (store ROB id or
MSHR id). It wakes on its event:

- store data written for ROB id X (``wake_std``) wakes a store data wait
  of that thread with event X,
- a store drained (``wake_drain``) wakes partial-overlap and atomic waits of
  that thread whose event is at or before X,
- MSHR k filled (``wake_fill``) wakes every line-fill wait on k.

A park in cycle c also matches the events of cycles c and c-1, because the
load decided to park at stage 3 in c-1 from state that did not yet show
those events. A split load parks at its upper half's stage 4. When its lower
half replays, the load parks with the lower half's reason and event, which
were judged at stage 3 in c-2, so a park of an entry whose split bit is set
also matches the events of c-2. A lower half can merge into an MSHR in the
cycle in which ``wake_fill`` names it, for example. A drain wake may be
early, since the SB reports per entry and a load waiting on an older store
of another line may wake with it. Such a load replays and parks again.

Woken loads are picked oldest first across both threads, one per cycle,
into the re-issue register, which holds the VA, size, sign and split state,
the entry and its epoch. The register is held until ``rei_ready``, and the
entry leaves the woken set when it is loaded. A kill of the load's thread
at or before its ROB id drops it, either from the woken set or from the
register.

Store CAM
---------

At S4 the store-address pipe presents the store's thread, ROB id, and per
half the PA word and byte mask (a zero mask marks an absent half). A load
matches when it is live, of the same thread, younger than the store, and one
of its executed halves overlaps one of the store's halves in the same
doubleword without having forwarded from this store or a younger one. A
half that forwarded from the store buffer counts as having forwarded from a
store older than every store in the SQ. The load pipe reports a half that
forwarded from an SQ store that had already committed in the same way
(``s4_fwd_sb``), because a committed store is older than every store that
can still resolve and its ROB id may lie outside the load's 128-id window.
The oldest matching load is the result. It is registered, so the result is
valid at S5 in the next cycle.

Line CAM and snapshots
----------------------

A line search is judged against the LQ as it stood at its event. The LQ
keeps eight snapshot slots, one per probe queue entry. In the event cycle the
probe queue marks each slot it writes (``lsnap_valid``, one bit per slot) with
the thread of that slot (``lsnap_thread``). An invalidation is probed for both
threads, so up to three slots are written in one cycle. For each marked slot
the LQ captures, per half, for every live load of the slot's thread:

- whether the half had read its data: its executed bit is set, or the pipes
  name it on ``lsnap_pipe_*``,
- whether it had not (every other half, including those of loads in stage 2
  or earlier),
- and, per load, whether it is still ordered once the performed op reported
  in the event cycle is applied.

The pipes name every half with a translation in stage 3 or 4 in the event
cycle. Whether such a half takes its data (an L1 hit or a forward) is known
only in its stage 4, from the stage 4 write (``s4_exec``). A half whose
stage 4 write in the event cycle is not executed is captured as not read. A
half named in stage 3 has its stage 4 in the next cycle, and if that write is
not executed, the half is moved to the not-read set of every slot captured
in the event cycle. A half that replays for a bank conflict, a miss, a
pending line search or an SQ wait therefore never counts as read, while one
that took its data in stage 3 or 4 still does.

A split load is issued again whole when either half replays. Its upper half
is written as executed only when the whole load took its data, so the stage 4
write of an upper half that is not executed also discards the lower half,
both at capture and in the correction. The lower half's executed bit stays
set across such a replay, so it counts as read only while the upper half is
executed or named in stage 4. A lower half named in stage 3 learns the
load's outcome two cycles after the event, too late for the correction, so
it is captured both as read and as not read. That can name a load, or a
younger one, that turns out not to need the flush, and never misses one.

The correction lands at the end of the cycle after the event, so a search in
that cycle would see the snapshot as captured. The probe queue never
searches a slot before the second cycle after its event. A load in stage 2
in the event cycle is never named, whatever the kind of event, so it counts
as not having read. Its stage 3 comes after the event and replays on the
pending search.

A bit is cleared from every slot when its entry is allocated again, so a
slot never speaks for a later load in the same entry. A search names the
slot and the line, and a load ``L`` matches when it is live and:

- one of its halves lies on the line and had read in the snapshot, and
- either ``L`` was ordered in the snapshot, or an older live load of its
  thread has a half that had not read in the snapshot and lies on the line.

An older load on another line never makes ``L`` stale, because loads to
different lines are not ordered against each other without a fence. Halves
are judged one by one, so an older split load whose half on the line had
read does not make ``L`` stale through its other half.

The LQ knows a half's line only once its stage 2 has written the PA, so a
half whose PA is not yet in the entry (addressed clear) counts as lying on
the line for the second test. Such a load may turn out to be on the line and
would then read the new data after the search, so ``L`` has to be named now.
When it turns out to be on another line the flush is not needed, and the
search names a load that the interface rule, stated with the lines that the
loads will read, would not name. A half that receives its PA between the
event and the search is compared by that PA.

The named load is never committed. Every older load that makes ``L`` stale
has not read by the search, because a load on the line replays until the
search has ended and a load without a PA has not yet reached stage 3. A
fence or acquire that orders ``L`` in the snapshot had not been reported as
performed by the end of the event cycle. The store buffer decides that
report one cycle before the LQ sees it, and holds the op's completion until
every search of the thread that was busy in the deciding cycle has ended,
including those of events in that cycle. The event of ``L``'s snapshot came
no later than that cycle, so the core cannot commit ``L`` before the search
names it. Events after the deciding cycle take their snapshots once the op
has left the list, so they never name a load through that op, and the
completion never waits for them. The oldest match is registered and output
in the next cycle.

Ports
-----

All ports use cycle c for the cycle they are presented. Lanes and pipes are
flattened with lane 0 in the low bits, and per-entry vectors have entry 0 in
bit 0, with half 1 above half 0 where a vector covers both halves.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
     - Cycle
   * - ``alloc_thread``, ``alloc_kind``, ``alloc_aq``, ``alloc_rob``, ``alloc_pc``
     - 4 lanes
     - in
     - top alloc lanes
     - c
   * - ``alloc_lq_we``, ``alloc_lq``
     - 4, 4 x LQ index
     - in
     - lane writes this entry (allocation unit)
     - c
   * - ``alloc_lq_pick``, ``alloc_lq_take``
     - 3 x LQ entries, 3
     - in
     - the allocation unit's three LQ picks as one-hot vectors, and which
       of them are written, in lane order
     - c
   * - ``alloc_sq_we``
     - 4
     - in
     - lane writes the SQ (allocation unit), one lane at most
     - c
   * - ``fence_busy``
     - 2
     - in
     - a fence or acquire op of the thread is incomplete, read only by the
       bound checker
     - c
   * - ``ord_valid``, ``ord_thread``, ``ord_rob``
     - 1, 1, 8
     - in
     - a fence or acquire has performed (store buffer ``ord_performed_*``)
     - c
   * - ``s2_valid``, ``s2_lq``, ``s2_epoch``, ``s2_half``
     - per pipe
     - in
     - stage 2 write of one half
     - c
   * - ``s2_word``, ``s2_mask``
     - 37, 8 per pipe
     - in
     - PA[39:3] and byte mask of the half
     - c
   * - ``s2_va``, ``s2_size``, ``s2_signed``, ``s2_split``
     - 48, 2, 1, 1 per pipe
     - in
     - access for re-issue, taken with half 0
     - c
   * - ``s3_flt_valid``, ``s3_flt_lq``, ``s3_flt_epoch``, ``s3_flt_half``, ``s3_flt_idx``
     - per pipe, 2 x filter index
     - in
     - filter inserted the half's line with these indices
     - c
   * - ``s4_valid``, ``s4_lq``, ``s4_epoch``, ``s4_half``, ``s4_exec``
     - per pipe
     - in
     - stage 4 result of one half
     - c
   * - ``s4_fwd_sq``, ``s4_fwd_rob``, ``s4_fwd_sb``
     - 1, 8, 1 per pipe
     - in
     - forwarded from the SQ store with this ROB id, or from the SB or a
       committed SQ store
     - c
   * - ``park_valid``, ``park_lq``, ``park_epoch``, ``park_reason``, ``park_event``
     - per pipe
     - in
     - park the load on an event
     - c
   * - ``wake_std_valid``, ``wake_std_thread``, ``wake_std_rob``
     - 1, 1, 8
     - in
     - store data written
     - c
   * - ``wake_drain_valid``, ``wake_drain_thread``, ``wake_drain_rob``
     - 1, 1, 8
     - in
     - store drained to the L1
     - c
   * - ``wake_fill_valid``, ``wake_fill_mshr``
     - 1, 4
     - in
     - MSHR filled
     - c
   * - ``rei_valid``, ``rei_thread``, ``rei_lq``, ``rei_epoch``, ``rei_rob``
     - 1, 1, LQ index, 1, 8
     - out
     - woken load to re-issue, register
     - c
   * - ``rei_va``, ``rei_size``, ``rei_signed``, ``rei_split``
     - 48, 2, 1, 1
     - out
     - its access, register
     - c
   * - ``rei_ready``
     - 1
     - in
     - the pipe takes the re-issue register
     - c
   * - ``cmt_valid``, ``cmt_thread``, ``cmt_rob``, ``cmt_kind``
     - 4 lanes
     - in
     - top commit lanes, load lanes pop the LQ
     - c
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
   * - ``flt_walk_ready``
     - 1
     - in
     - the filter accepts walk removals
     - c
   * - ``rm_thread``
     - 5
     - out
     - thread of each removal lane, register
     - c+1 after the pop or walk pick
   * - ``rm_flt_valid``, ``rm_flt_idx``
     - 5 x 2, 5 x 2 x 2 x filter index
     - out
     - per half, the indices to decrement, register
     - c+1
   * - ``lq_free``
     - LQ entries
     - out
     - entries freed, register (to the allocation unit)
     - c+1
   * - ``lq_epoch``
     - LQ entries
     - out
     - epoch bit of every entry, register
     - c
   * - ``lq_rob``
     - LQ entries x 8
     - out
     - ROB id of every entry, register (the pipe control names a core issue's
       load by it, because ``ld_*`` carries no ROB id)
     - c
   * - ``lq_flt_ins``
     - 2 x LQ entries
     - out
     - half already inserted in the filter, register
     - c
   * - ``scam_valid``, ``scam_thread``, ``scam_rob``, ``scam_word``, ``scam_mask``
     - 1, 1, 8, 2 x 37, 2 x 8
     - in
     - store CAM search at S4
     - c
   * - ``scam_hit``, ``scam_ld_rob``, ``scam_ld_pc``
     - 1, 8, 48
     - out
     - oldest stale load, register
     - c+1 (S5)
   * - ``lsnap_valid``, ``lsnap_thread``
     - 8, 8
     - in
     - capture a snapshot of the slot's thread into each marked slot at a
       line event
     - c
   * - ``lsnap_pipe_valid``, ``lsnap_pipe_lq``, ``lsnap_pipe_half``
     - 4 lanes
     - in
     - halves with a translation in stage 3 or stage 4 in this cycle (one
       lane per stage and pipe, stage 3 lanes first)
     - c
   * - ``lcam_valid``, ``lcam_hot``, ``lcam_line``
     - 1, 8, 34
     - in
     - line search against the snapshot of the one-hot slot
     - c
   * - ``lcam_hit``, ``lcam_ld_rob``, ``lcam_ld_pc``
     - 1, 8, 48
     - out
     - oldest load to flush, register
     - c+1

Rules for the neighbours
------------------------

- The filter sends ``s3_flt_*`` exactly when it increments counters, and
  only for a live entry and a half that ``lq_flt_ins`` shows as not yet
  inserted. An insert in the cycle of the flush that kills the load is
  recorded and later removed by the walk. An insert in a later cycle would be
  dropped and the counters would never come down, so the filter must not
  insert for a pipe stage that a flush has killed.
- Stage 4 of a half follows stage 2 of the same half, and a load parks only
  after its stage 2, so that every executed half and every parked load has
  its PA and VA in the entry.
- The pipes name on ``lsnap_pipe_*`` only halves in stage 3 or 4, never a
  load in stage 2, and only after the half's stage 2 wrote its PA. A half
  named in stage 3 has its stage 4 write in the next cycle unless a kill
  removes it.
- A line search never names a slot in the cycle after the slot's capture.
- A load parks only for store data, a partial overlap, an atomic or a line
  fill. The other replay reasons belong to the replay queue.
- Stage writes for an entry that is not live, or carries an old epoch, are
  dropped. They are expected after a flush and a reallocation.
- A commit lane must name the ring head of its thread.
- The fences and acquires of a thread perform in program order, and an op
  reported as performed is never killed. At most one lane per cycle writes the SQ.
- The core's own flush never meets alloc or commit traffic of its thread in
  one cycle, but a violation can, and both are handled as above. A commit
  lane never names a load that the same cycle's kill of its thread covers.

Timing
------

Every output is a register except ``lq_epoch``, ``lq_rob`` and
``lq_flt_ins``, which are entry state.

A store CAM search takes one cycle. The compares, the age select and the
result mux run in S4, and the result is registered for S5. A line search
also takes one cycle from ``lcam_valid`` to ``lcam_hit``. Its slot arrives
one-hot and its line from a register of the probe queue, so the snapshot
read is an AND-OR of the eight slots and the line compare starts at the
clock edge.

The removal walk picks the two lowest removing entries from the removing
bits alone, and ``flt_walk_ready`` gates only the walk mask and the walk
lanes' filter valids at the end. Each entry learns whether one or more than
one removing entry lies below it from a prefix network of log2(N) levels.
The network is written out because synthesis sometimes built the lowest set
bit (``x & (~x + 1)``) as a chain across all 72 entries, and the whole-block
result then moved with unrelated changes.

Re-issue picks from the registered woken set and loads the re-issue
register, so a load woken in cycle c can leave in c+2.

Each thread's kill mask, its oldest killed entry and its tail rollback are
done in the cycle the kill is seen. The rollback path is the ROB compare of
the entry and of its prior load, one gate, the one-hot slot mux and the ring
tail, and the age matrix is not on it. Each ring counts its surviving alloc
lanes from its own thread's lane kills.

Commit finds the three head entries of each ring without reading the ring.
A live entry is head k of its thread when its own ring slot equals the ring
head plus k, and every term of that compare is a register. The filter state
of the six heads is read from there. The commit lanes only count the loads
per thread and pick one of these six reads for each removal lane, so
``cmt_valid`` passes a small lane count and a 6-to-1 select on its way to
the removal lane registers and the pop mask.

A performed report compares ``ord_rob`` with the list head of its thread.
Each entry then picks its next ordered bit with one 8-bit compare against
the second list op, which also feeds the snapshot capture. No output
depends on ``ord_*`` in the same cycle.

The stage 4 writes are decoded once more into the halves that take no data,
which gate the capture and, in the cycle after a capture, the slot update.
That is one gate ahead of the slot registers, beside the executed bit's own
write into the entry. ``s4_exec`` comes from the pipes' stage 4 registers
through the outcome select.

The kill arrives late, because the core flush comes from a port at 40 % of
the cycle and the violation from the disambiguation unit's selects. No
select over the entries waits for it:

- The re-issue pick runs from registers. The pick's own thread and ROB id
  are compared with the kill, as are those of the held register. A pick
  that the kill covers leaves the register empty for that cycle instead of
  giving way to the next woken load, which costs one re-issue slot in a
  flush cycle.
- A kill or a pop leaves the parked and woken bits as they are, and the
  entry's outputs qualify both with its live bit.
- The replay queue gates its park valid with the kill of the same cycle.
  The wake of a parking load is therefore judged for each park port and
  thread from the port's reason and event, and the park valid only selects
  the result in the entry. The entry's split bit adds the match against the
  events of c-2, which are registers.
- Each ordering list takes the cycle's pop off every slot's offset before
  the kill picks the oldest killed slot, so no subtract follows the kill on
  the way to the count.

The age matrix takes the allocation unit's three registered picks as
one-hot vectors and a take bit for each. A taken pick is younger than the
taken picks before it, which are the earlier lanes. A new row is the
complement of the cycle's new entries plus the entries of all earlier picks,
taken or not, and every column of a new entry is cleared. The picks are
distinct whenever one is taken, so an earlier pick that is not taken is not
new and counts as older anyway. Each take bit therefore only selects the
rows of its pick and clears their columns, and no index is decoded on the
way.

Synthesis
---------

We synthesized ``lk_lq`` alone at 72 entries (``make synth
SYNTH_TOP=lk_lq``) with the slow-corner RVT libraries of the PDK, the block's
port budget on its ports and the clock uncertainty of the SDC. On the
release RTL it meets 3.125 ns with 24.8 ps to spare, and with 4 ps in its
estimate of the layout (197,575 cells, 30,152 of them flops). The margin of
the estimate is what is left after synthesis trades spare time for area.

- The latest paths run from ``lcam_line`` through the line search to its
  result registers. An earlier run met them with 115 ps to spare on the
  same line search RTL.
- The latest path from ``cmt_valid`` ends at the removal walk's filter
  index with 277 ps to spare, and at an entry's live bit with 383 ps. That
  from ``viol_rob`` ends at an ordering list tail with 454 ps.
- No path from the kill to a ring tail, and none from the take bits of the
  age matrix, is among the 500 worst, which reach 613 ps of slack.

Earlier syntheses of the whole block (``make synth``) showed four LQ
misses, each removed by the change named with it:

- The merged kill reached the LQ at about 1.9 ns, after the flush
  controller's compare of the two ids and a wide buffer tree, and the
  ordering list tails missed by up to 144 ps. The LQ now takes the two kill
  sources apart.
- The search slot's decode and the line mux left the line CAM result
  fields up to 77 ps short. The slot and line now arrive one-hot and from
  registers.
- ``flt_walk_ready`` left the removal lanes up to 47 ps short. The ready is
  now applied last.
- The removal lanes behind ``cmt_valid`` and the ring head read were up to
  49 ps short. The heads are now found by the compare on entry slots.

In the whole-block run with a worst slack of -95.7 ps (in the store
buffer), no removal lane, ring tail or kill path of the LQ was among the
500 worst end points. The LQ end points in that list were 368 rows of the
age matrix, up to 90.5 ps short, behind ``alloc_thread`` and the allocation
unit's take bits. The rows of earlier picks in a new row are now taken from
the picks alone, so that each take bit passes one row select or one column
clear. In ``lk_lq`` alone that moved the rows from about 480 ps of slack to
past the 500 worst. In ``make synth`` of the whole block on the release RTL
no LQ end point misses the clock. The closest are the entries' slot
registers behind ``alloc_thread``, with 5.3 ps to spare, among 151 LQ end
points within 150 ps.

Sizes
-----

The queue is built at 72 entries and tested at 32, 96 and 8. Each ring has
as many slots as a thread's cap (56 at 72 entries), which no thread can pass.

Verification
------------

The unit testbench (``dv/unit/lq``) drives allocation, stage writes,
commits, kills, parks and wakes, and both CAM ports against a reference
model of the queue written from this note. Every output is compared in
every cycle. The searches give only the ROB id and PC of the load they
name, so the testbench also registers the one-hot pick inside each search
and checks the entry it names, and for a line search that entry's thread.
The random runs include:

- stage writes with a stale epoch and kills that cut through a cycle's
  alloc lanes,
- kills of both threads in one cycle beside commits and allocations,
- a reset in mid-traffic with traffic in the first cycle after it, and a
  random start state,
- fences and acquires on the SQ lane, completed in order, and completions
  of ops that order nothing,
- all eight snapshot slots written, up to three in a cycle, with the halves
  of the cycle's stage 4 writes named on the stage 4 lanes.

A run fails unless every slot was captured, searched and hit, unless
halves without data were left out of a capture and moved in the following
cycle, and unless a random park of a split load matched an event of c-2.

The directed sequences cover:

- the forwarded-from reuse sequence of the design review (finding R9), a
  kill that leaves the other thread untouched, and the removal walk,
- loads of both threads interleaved and killed in one cycle at every pair
  of ring positions (or at the cycle's lanes only, or not at all), with a
  commit of each older head and a new load of each thread in the same
  cycle, then every survivor committed through the rolled-back rings,
- the cycles of the pipeline model's cases ``dir_probe_commit``,
  ``dir_probe_commit_backward``, ``dir_probe_stage2`` and
  ``dir_probe_other_line``, replayed at the LQ ports from their events to
  their searches, with the named load (or none) checked against the case,
- an older load in stage 3 at the event, which counts as having read, and a
  load ordered by a fence that completed after the event, which is named,
- halves that take no data. The older load of a line is in stage 3 at one
  event and in stage 4 without data at the next, and the younger load is
  named by both searches. The older load takes its data in stage 4, and
  neither search names the younger one. The older load is split, with its
  lower half on the line taking its data and its upper half not, and a
  later event on the line names the younger load,
- parks with the event two cycles before the park, of a split and a whole
  load on a fill and on store data and of a split load on a partial overlap
  and an atomic, and fill parks with the event one cycle before (split and
  whole) and three cycles before (split). The load must be re-issued
  exactly when the park matches the event, and a load left parked must wake
  on its next event. A woken load is also killed in the cycle of its
  re-issue pick,
- fences. A load between two fences is named while the older fence is
  incomplete and not after it completes, though the younger fence is still
  incomplete. With a fence allocated in every cycle after the load, the
  load is not named at an event in whose cycle its fence completes, and is
  named at an event one cycle earlier. A younger load stays ordered by the
  fences before it through a kill of the youngest fences, until each has
  completed. A full list of a thread completes one fence at a time, and the
  load behind them is named until the last one completes.

The bound checker (``lk_lq_chk``) asserts ring consistency, that no entry
is lost or held twice between the free list and the rings, that a commit
names the ring head, that each thread's kill covers exactly its own entries
and lanes in its range and rolls back only its own ring, and that an entry
of a thread without a kill keeps its state. It also asserts that filter
inserts come only for live entries, that every removal lane with a filter
half frees an entry in the same cycle, and that every half named by the
pipes at a line event has its PA. For the ordering lists it asserts that a
listed op keeps ``fence_busy`` of its thread high, that a list never
overflows, that a completion never names a listed op behind the head, and
that the ordered bit of every live entry equals the list-head compare.

The testbench runs at 72, 32, 96 and 8 entries on the seeds in the test
list, and it also builds and passes in Verilator. Two formal proofs at 8
entries cover the queue (``f_lq_conserved`` for entry conservation and
``f_flush_isolation_lq`` for flush isolation). Both are bounded at depth 4,
and the test plan gives what they check.
