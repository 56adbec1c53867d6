Disambiguation unit
===================

The disambiguation unit (``lk_dis``) decides which stores and line events
must search the load queue, and turns the search results into violations.
Each thread has a counting Bloom filter over the lines of its resident loads.
A store of the thread probes the filter at S3 and searches the LQ store CAM at
S4 on a hit. Snoop invalidations, evictions and the sibling's store buffer
writes enter an eight-entry probe queue, take an LQ snapshot in their event
cycle, probe the filter when their turn comes and then run the LQ line CAM.
The unit reports at most one violation per cycle to the flush controller.

Filters
-------

A filter has ``FLT_COUNTERS`` counters of 3 bits (512 in the default build).
A line is counted in the two counters that ``lk_h3_hash`` gives for it
(``index_a`` and ``index_b``), and a probe hits when both are non-zero. The
counters are flops, kept as three bit planes over all counters, so every
update is a set of bitwise operations.

A load half inserts its line at stage 3 when ``agu_flt_valid_s3`` names it,
``lq_flt_ins`` shows the half as not yet inserted, and ``lq_epoch`` of the entry
equals the half's epoch. The insert is passed to the LQ on ``s3_flt_*`` with
both indices in the same cycle, so the LQ records exactly what is counted. A
split load inserts each half in its own stage 3. The counters take the insert
in the next cycle from a register, and in that cycle a probe also matches the
registered insert's indices, so a load is seen by every probe from the cycle
after its stage 3.

Removals arrive on the LQ's five removal lanes, each carrying up to two halves
with their two indices. All five lanes are taken in every cycle, so
``flt_walk_ready`` is high from the first cycle after reset. The lanes are
registered on entry and counted in the next cycle. A late decrement only keeps
a counter high for one more cycle, which can add a search but never hide a
load. With inserts and removals both registered, the counter update starts
from flops. Per counter and cycle the unit adds up to 4 increments (two
pipes, two hashes) and subtracts up to 20 decrements.

Each filter also counts its resident halves (inserted, and not yet counted
as removed).

Full-search mode
~~~~~~~~~~~~~~~~

A counter whose new value would pass 7 puts its thread in full-search mode
from the next cycle. In that mode every probe of the thread hits, the
counters hold their values, and inserts and removals only change the
resident count. In the first cycle
in which the thread has no resident half, its counters are loaded with that
cycle's inserts (zero elsewhere) and the mode ends, so it takes effect from
the next cycle. The mode of each thread is output on ``dis_flt_mode``.

``reg_full_search[t]`` (CONTROL.FULL_SEARCH) also makes every probe of thread
``t`` hit. It does not change the counters.

Outside full-search mode every counter equals the number of resident halves
of its thread that hash to it, counting a half twice if both of its hashes
name that counter. A counter is therefore never zero while a half on a line
that maps to it is resident.

Store probes
------------

A translated store half in S3 (``agu_sta_*_s3``) probes its own thread's
filter with the line of its PA. On a hit it goes to the LQ store CAM in S4 on
``scam_*``, with the half's word and mask in the half's own position of the
port and a zero mask in the other. The LQ returns the oldest stale load in
S5, and the violation goes out in that cycle. A store whose PA was written at
the end of S2 in cycle ``t`` thus probes in ``t+1``, searches in ``t+2`` and
reports in ``t+3``. A store half that a kill of its thread covers in its S3
cycle does not search.

Probe queue
-----------

Line events
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Source
     - Entries
   * - Snoop invalidation or eviction
     - ``dc_sb_lev_valid`` with ``dc_sb_lev_inv``
     - one for thread 0 and one for thread 1
   * - Store buffer write of thread ``w``
     - ``dc_sbw_valid``, ``dc_sbw_thread``
     - one for the other thread

A line event without ``inv`` (a snoop that leaves the line shared) makes no
entry. The store buffer write event is the L1's report of the first written
doubleword, which is the first cycle in which a stage 3 read could see the new
data, because the L1 grants no write to a line that a stage 2 load reads in
the same cycle. ``sb_lev_*`` of the store buffer comes after the whole write
and ends the entry's hold (see `Probe and search`_).

Entries and snapshots
~~~~~~~~~~~~~~~~~~~~~

The queue has ``LK_PROBE_QUEUE`` (8) entries, and entry ``s`` owns LQ
snapshot slot ``s``. An entry holds its thread, its line, the line's two
filter indices and its age. Up to three entries arrive in one cycle, in the
order invalidation thread 0, invalidation thread 1, store buffer write, and
each takes the lowest-numbered entry that was free at the start of the cycle.
In the same cycle ``lsnap_valid[s]`` and ``lsnap_thread[s]`` tell the LQ to
capture the snapshot of that thread into slot ``s``. Two entries of one thread
written in one cycle receive the same snapshot.

Probe and search
~~~~~~~~~~~~~~~~

In every cycle the oldest entry not yet probed reads its thread's filter
(the probe stage). In the next cycle (the search stage) a hit drives
``lcam_valid`` with the entry's slot and line, and a miss ends the entry. The
probe stage registers the slot both as a number and one-hot, with the entry's
line and thread, so the LQ selects the snapshot without decoding it. The
LQ result comes in the cycle after the search (the result stage). The filter
is read after the event cycle on purpose, because a load that inserts in the
event cycle is visible only from the next one. A load that inserts later is
on the line only if it replays for the entry, so it has not read.

An entry is pending from the cycle after its event until it ends. While it
is pending, a stage 3 load half of the entry's thread on the entry's line
gets ``dis_probe_replay_s3`` with the lowest such slot on
``dis_probe_slot_s3``, and its slot is set in ``dis_probe_busy``. An
entry ends when the filter misses, when its search finds nothing or names a
killed load, or when its violation has been reported or covered (see
`Violations`_).

A store buffer write entry is also held until its write is complete, because
the L1 writes the banks of one entry over several cycles and the search can
end before the last one. The entry is marked writing when it arrives, and
``sb_lev_*`` with the writing thread and the entry's line clears the mark. That
report comes two cycles after the last bank write, so every load of the thread
whose stage 3 falls between the first and the last bank write replays. A search
that ends while its entry is writing is remembered, and the entry ends in the
cycle in which both are over.

``dis_probe_done[s]`` is high in the cycle after slot ``s`` ended, which is
also the first cycle in which the slot can take a new event.
``dis_probe_busy`` shows per thread the slots in use and those written in
the cycle. The store buffer records them when a fence or acquire has
performed and holds its completion until each of those slots is done.

Room
~~~~

Events cannot wait, so both readies promise room for every event that can
still arrive. In each cycle we count

- the entries in use,
- the entries arriving in the cycle,
- the store buffer writes that may still give an event, which are those seen
  on ``sb_dc_wr_valid`` (a new request that writes a bank) minus the write
  events received.

A new request is seen in the cycle after the store buffer sent it, and its
event comes at least two cycles later. With ``need`` the sum above,
``dis_lev_ready`` is high when ``need + 2 <= 4``, and ``dis_sb_ready`` when
``need + 1 <= 4`` with two more entries added while ``dis_lev_ready`` is high.
An invalidation decided under a ready and a write sent under a ready therefore
find their entries, and an idle queue keeps both readies high.

Violations
----------

A store CAM result counts when ``scam_hit`` is high and the named load is not
covered by the kill of its thread in the previous cycle, the cycle in which
the CAM ran against the LQ as it was before that kill. A line result is
judged in the same way. Each thread has one held line violation.

In each cycle, per thread:

#. the line result of the cycle and the held line violation merge, the older
   load standing for both (the line result, when both name one load),
#. a store violation of the thread goes ahead of that line violation,
   whichever of the two loads is older.

The store violation's thread is reported if there is one, because the store
completes in S5 and the core could commit the stale load in the next cycle.
Reporting the store also lets the dependence predictor train on it.
Otherwise, when both threads have a candidate, they alternate.

A line violation that is not reported is held, and its searches stay
pending, which keeps the loads that make it stale from reading and its own
load from committing. It goes out in a later cycle. It is dropped instead
when a store violation of its thread names the same load or an older one, or
when a kill of its thread covers the load. Every search that a reported
violation covers ends in that cycle. These are the reported one, those of
the same thread merged into it, and those of a line violation that the
reported store violation covers.

A kill does not end probe queue entries. The loads older than the kill point
stay in the LQ, and an entry's search must still judge them.

A violation carries the load's ROB id and PC. ``dis_viol_store`` is high for
a store CAM violation, which also carries the store's SQ index on
``dis_viol_sq`` for the dependence predictor. The index is zero for a line
violation.

Counter events
--------------

``dis_event_inc`` has the layout of ``reg_event_inc``, with zero in every
field except these four per thread.

.. list-table::
   :header-rows: 1

   * - Counter
     - Events per cycle
   * - FLT_PROBES
     - a store half in S3, and the probe queue's filter probe
   * - LQ_SEARCHES
     - ``scam_valid`` and ``lcam_valid``
   * - NEEDLESS
     - a store CAM or line search result without a hit
   * - VIOLATIONS
     - ``dis_viol_valid``

Ports
-----

``P`` is 2 (load pipes), ``I`` the LQ index width, ``J`` the SQ index width
and ``F`` the filter index width. Vectors have pipe, lane, slot or thread 0 in
the low bits.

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
   * - ``agu_flt_valid_s3``, ``agu_flt_thread_s3``, ``agu_flt_lq_s3``, ``agu_flt_epoch_s3``, ``agu_flt_half_s3``, ``agu_flt_line_s3``
     - P, P, P x I, P, P, P x 34
     - in
     - stage 3 load half with a translation
   * - ``lq_epoch``, ``lq_flt_ins``
     - LQ entries, 2 x LQ entries
     - in
     - entry epochs and inserted halves (LQ)
   * - ``s3_flt_valid``, ``s3_flt_lq``, ``s3_flt_epoch``, ``s3_flt_half``, ``s3_flt_idx``
     - P, P x I, P, P, P x 2 x F
     - out
     - insert made, to the LQ, index_a in the low bits
   * - ``dis_probe_replay_s3``, ``dis_probe_slot_s3``
     - P, P x 3
     - out
     - the stage 3 half replays on a pending search, and its slot
   * - ``rm_thread``, ``rm_flt_valid``, ``rm_flt_idx``
     - 5, 5 x 2, 5 x 2 x 2 x F
     - in
     - removal lanes (LQ)
   * - ``flt_walk_ready``
     - 1
     - out
     - removal walk accepted, register
   * - ``agu_sta_valid_s3``, ``agu_sta_thread_s3``, ``agu_sta_rob_s3``, ``agu_sta_sq_s3``
     - 1, 1, 8, J
     - in
     - store half in S3
   * - ``agu_sta_half_s3``, ``agu_sta_word_s3``, ``agu_sta_mask_s3``
     - 1, 37, 8
     - in
     - its half, PA[39:3] and bytes
   * - ``scam_valid``, ``scam_thread``, ``scam_rob``, ``scam_word``, ``scam_mask``
     - 1, 1, 8, 2 x 37, 2 x 8
     - out
     - store CAM search in S4, registers
   * - ``scam_hit``, ``scam_ld_rob``, ``scam_ld_pc``
     - 1, 8, 48
     - in
     - oldest stale load in S5 (LQ)
   * - ``dc_sb_lev_valid``, ``dc_sb_lev_line``, ``dc_sb_lev_inv``
     - 1, 34, 1
     - in
     - L1 line event
   * - ``dis_lev_ready``
     - 1
     - out
     - room for an invalidation in the next cycle
   * - ``dc_sbw_valid``, ``dc_sbw_thread``, ``dc_sbw_line``
     - 1, 1, 34
     - in
     - first doubleword of a store buffer write written (L1)
   * - ``sb_dc_wr_valid``, ``dc_sb_wr_ready``, ``sb_dc_wr_banks``
     - 1, 1, 8
     - in
     - store buffer write request to the L1, observed
   * - ``sb_lev_valid``, ``sb_lev_thread``, ``sb_lev_line``
     - 1, 1, 34
     - in
     - store buffer write complete (store buffer)
   * - ``dis_sb_ready``
     - 1
     - out
     - room for a store buffer write sent in this cycle
   * - ``lsnap_valid``, ``lsnap_thread``
     - 8, 8
     - out
     - capture the thread's snapshot into each marked slot
   * - ``lcam_valid``, ``lcam_hot``, ``lcam_line``
     - 1, 8, 34
     - out
     - line search, from registers (slot one-hot)
   * - ``lcam_hit``, ``lcam_ld_rob``, ``lcam_ld_pc``
     - 1, 8, 48
     - in
     - oldest load to flush (LQ)
   * - ``dis_probe_done``
     - 8
     - out
     - the slot's search ended (register)
   * - ``dis_probe_busy``
     - 2 x 8
     - out
     - the slot holds an entry of the thread or takes one in this cycle,
       thread 0 in the low bits
   * - ``kill_valid``, ``kill_rob``
     - 2, 2 x 8
     - in
     - kill of each thread (flush controller)
   * - ``dis_viol_valid``, ``dis_viol_thread``, ``dis_viol_rob``, ``dis_viol_pc``
     - 1, 1, 8, 48
     - out
     - violation, naming the load to flush from
   * - ``dis_viol_kill``
     - 2
     - out
     - the violation's thread, one-hot, zero without a violation
   * - ``dis_viol_store``, ``dis_viol_sq``
     - 1, J
     - out
     - found by a store, with the store's SQ index
   * - ``reg_full_search``
     - 2
     - in
     - CONTROL.FULL_SEARCH
   * - ``dis_flt_mode``
     - 2
     - out
     - the thread is in full-search mode, register
   * - ``dis_event_inc``
     - 64
     - out
     - counter events

The module takes ``LQ_ENTRIES``, ``SQ_ENTRIES`` and ``FLT_COUNTERS``.

Rules for the neighbours
------------------------

- The LQ captures a snapshot into every slot whose ``lsnap_valid`` bit is set,
  each for the thread on its ``lsnap_thread`` bit, up to three slots in one
  cycle. This replaces the LQ note's single ``lsnap_slot``, because an
  invalidation needs a snapshot of each thread in its event cycle.
- The pipes send ``agu_flt_*_s3`` only for live loads that no earlier kill
  removed. A kill in the same cycle is allowed, and the LQ's walk removes the
  insert.
- The L1 decides an invalidation only while ``dis_lev_ready`` is high and
  shows it in the next cycle. The store buffer sends a write only while
  ``dis_sb_ready`` is high, and every write request with a bank gives exactly
  one ``dc_sbw_valid``, two or more cycles after the request register shows it.
- The register block shows ``dis_flt_mode`` as STATUS.FLT_MODE and adds
  ``dis_event_inc`` to its counters.
- The flush controller takes ``dis_viol_*`` in the cycle it is presented.

Timing
------

``scam_*``, ``lcam_*``, ``flt_walk_ready``, ``dis_flt_mode`` and
``dis_probe_done`` are registers. ``dis_viol_*`` are combinational from the LQ's result registers, because the
flush controller turns the violation into the kill of every queue in the
same cycle. The S5 store result keeps its thread decoded in a register
(``store_hot``), so each thread's store violation is an AND of that bit, the
hit and its own kill check. The line violation to report (line result or
held load, by thread and round robin) is chosen without the store, and the
store's violation only steers the last select of ``dis_viol_rob``,
``dis_viol_pc`` and ``dis_viol_kill``. The three ROB compares
(line result against held load, store load against each) only decide what
is held, so they stay off the violation outputs. The readies are
combinational from the entries, the event registers of the L1 and the
request register of the store buffer, and ``dis_probe_replay_s3`` from a
34-bit compare with every entry. ``s3_flt_*`` follow the stage 3 line
through the hash and the read of ``lq_flt_ins`` and ``lq_epoch``.

The counter update starts from the insert and removal registers, adds the four
insert vectors per plane, and adds and subtracts over all counters. The
twenty removal slots are not added one by one. Each slot compares its index
with the other slots and counts the valid slots that share it, and a counter
takes the decrement count from any slot that names it, through an OR of
twenty terms per plane. The compares and the counts are made a cycle ahead,
from the removal lanes as the LQ sends them, and registered beside the
removal registers (``lk_dis_rm_count``, one per thread), so the counter
update and the mode start from flops. The mode does not wait for the
subtraction. A counter saturates when its count plus increments is 8 to 11
and the decrements are few enough, which is decided from the sum and the
decrement count side by side, and an OR over all counters sets the mode.

We synthesized ``lk_dis`` alone at 512 counters with the slow-corner RVT
libraries of the PDK and the block's port budget (inputs arriving at 40 % of
the period, outputs due at 60 %). On the release RTL it meets 3.125 ns by
21 ps in the estimate of the layout, with 103,343 cells, 4,367 of them flops,
and 13,520 square microns. The latest paths in the timing report run from
``lcam_ld_rob`` to ``dis_viol_kill`` and ``dis_event_inc``, which the budget
holds to a fifth of the period, with 13.2 ps to spare. The path through the filter update into the mode register has
625 ps to spare.

The slot counts are registered a cycle ahead because, formed in the update
cycle, they made the path from the removal registers into the mode registers
miss by 81 ps in the synthesis of the whole block with the setup
uncertainty. The whole-block figure moves with changes far from a unit (see
the timing row of the known issues), and one later synthesis of the whole
block, on RTL that was not kept, missed at the mode registers by up to
85.8 ps. The release synthesis (``make synth``) has no failing end point in
the unit.
The mode is taken from the sum and the decrement count because, from the net
count, the unit at 2,048 counters (710,101 cells, 13,118 flops) missed the
clock by 21 ps in the layout estimate.

In the block
~~~~~~~~~~~~

``lk_lsu`` connects the unit by the names above. The kill is the flush
controller's ``kill_valid`` and ``kill_rob``, which merges the core flush with
``dis_viol_*`` in the same cycle. The dependence predictor names the store by
``dis_viol_sq``. The LQ, the SQ and the dependence predictor take the
violation as ``dis_viol_kill`` with ``dis_viol_rob``, apart from the core
flush, and so do not wait for the merge.

The two readies are combinational, and both partners take that. The L1 uses
``dis_lev_ready`` only to decide an invalidation or eviction in its service
port, whose result is registered before ``dc_sb_lev_*``. The store buffer uses
``dis_sb_ready`` only to load its write request register. Every input behind
the readies (``dc_sb_lev_*``, ``dc_sbw_*``, ``sb_dc_wr_*`` and
``dc_sb_wr_ready``) is a register in its unit, so no loop forms, which the
elaboration check of the block confirms.

Reset
-----

Reset clears every counter, the resident counts and the modes, empties the
probe queue and the search pipeline, drops held violations and the store
probes in S4 and S5, and clears the count of writes in flight. The readies and
``flt_walk_ready`` are low in the first cycle after reset and rise in the
second.

Verification
------------

The unit testbench (``dv/unit/dis``) drives the unit with an LQ, L1 and store
buffer environment and checks every output in every cycle against a reference
model written from this note (``dis_model.sv``). The model keeps the counts of
every counter, the modes and resident counts, and computes the hashes from the
H3 matrices by columns. The environment keeps loads with their lines, records
inserts as the LQ does and returns them on removal lanes, answers each CAM
search with a random result in the next cycle, sends invalidations only after
a ready and store buffer writes under the two-write limit, and reports each
write complete on ``sb_lev_*`` 1 to 12 cycles after its event, so that reports
come both before and after the entry's search ends. A directed bench of the
probe queue alone (``dv/unit/dis_hold``) checks the hold for a long write, a
single-bank write, a search ending after the write, and reports of another
line or thread. In every cycle it
checks that every resident half's counters are non-zero, and every 32 cycles
that all counters equal the model's.

Directed cases cover saturation by eight loads on one line with the other
thread's counters untouched, a search in full-search mode, the drain back to
an all-zero filter, the S5 timing of a store violation with the half in its
place on the CAM port, the store going first when a store and a line search
of one thread meet and the line violation following unless the store's
flush covers it, a line violation waiting for the other thread's store
violation across a flush of that other thread, and a held violation dropped
by a kill of its own thread. Random phases run with events and full search
dense enough to fill the queue, with dense loads and kills, and with a reset
in mid-traffic. The run fails unless both readies went low, the queue was
full, three events arrived in one cycle, every slot was used, a violation was
held, and needless searches, probe replays, and both kinds of violation were
seen. It runs at 512, 256 and 2,048 counters, and also builds and passes in
Verilator.

The bound checkers (``dv/sva/lk_dis_chk.sv``) keep shadow counts from the
filter's own inputs and assert that outside full-search mode no resident half
has a zero counter and every counter is exact, that the mode holds until the
thread drains and then ends, that invalidations and writes come only under
their readies, that every arrival finds a free entry, that searches and
results name valid entries, that every entry ends within 64 cycles, that a
store violation goes out in its S5, and that no violation names a load the
previous cycle's kill removed.

The model was written from this note by the author of the RTL, so it shares
its reading of the note. A second model (``dis_ref.sv``), written from this
note's port tables and the interface specification without the RTL, runs
beside it and checks every output in every cycle.

At the top, the random test with ``+DIS=1`` lets the core model issue loads
ahead of older stores and loads of the same line, so violations and line
searches decide the committed values, which the RVWMO reference model checks.
