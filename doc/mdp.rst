Memory dependence predictor
===========================

The memory dependence predictor (``lk_mdp``) tells the core, one cycle after
a load is allocated, which older store the load is likely to read from. It
uses store sets. The store set identifier table (SSIT) maps a PC to a set,
and the last fetched store table (LFST) holds, per set, the youngest store
of the set that is still in flight and has not resolved its address. Each
ordering violation that a store's check reports puts the load and that store
into one set. The prediction is advice. The core holds the load back until
the named store's ``sta`` has transferred, and a wrong or missing prediction
costs time but not correctness.

Tables
------

The SSIT has ``LK_SSIT_ENTRIES`` (1,024) entries, indexed by a hash of the
PC. The LFST has ``LK_LFST_ENTRIES`` (64) entries, one per set id, and a set
id is ``LK_SSID_W`` (6) bits. Both are tagged by thread, and an entry of the
other thread counts as empty.

.. list-table::
   :header-rows: 1

   * - Table
     - Entry
     - Storage
   * - SSIT
     - valid, thread, set id (8 bits)
     - eight entries per 64-bit row, 128 rows, in 1R1W register-file copies
   * - LFST
     - valid, thread, ROB id, SQ index of the store
     - flops, valid bits reset
   * - Store index
     - SSIT index of the store-kind op in each SQ entry
     - flops, written at alloc

The SSIT index of a PC folds PC[40:1] into ten bits:
``PC[10:1] ^ PC[20:11] ^ PC[30:21] ^ PC[40:31]``. Row is index[9:3] and the
entry within the row is index[2:0], at bits ``8 * index[2:0] + 7 : 8 *
index[2:0]`` with the valid bit on top and the set id at the bottom.

A violation names its store by SQ index, and the SQ index is reused after
the store leaves. We therefore keep the store's SSIT index in a small table
per SQ entry, written when the store-kind op is allocated, and read it when
the violation arrives. The store is still in the SQ then, because its check
runs before it can commit. Ten bits per entry are enough, because training
needs the index and not the PC itself.

Prediction
----------

Alloc lanes that carry an op read the SSIT with the hash of their PC in the
alloc cycle c. The read data arrives in c+1, where the LFST is read with the
set id and the prediction is driven. A lane's SSIT read in cycle c sees all
writes up to and including those of c. The register files return the old
row when it is written in the same cycle. The row written in c is therefore
kept in a register, and it replaces the read data of each lane that read
that row. The written row is compared with each lane's read row in c, and
the match is registered with the read.

An op joins the work of c+1 when it transferred in c (``alloc_valid`` and
``alloc_ready`` of its thread) and no kill of its thread in c covers its ROB
id. Its SSIT entry places it in set ``s`` when the entry is valid and of the
op's thread. For a load lane ``i`` in set ``s``:

#. If a lower lane of the same alloc cycle holds a store of the same thread
   in set ``s``, ``pred_sq[i]`` names that store's SQ entry. It is younger
   than any store in the LFST and has not reached it yet.
#. Otherwise, if ``LFST[s]`` is valid, of the load's thread and holds a ROB
   id older than the load's (wrap-aware compare), ``pred_sq[i]`` names that
   store.

``pred_valid[i]`` is high in c+1 when one of these holds and
``reg_mdp_enable`` is high in c+1. A load in a lower lane than the store,
or of the other thread, sees only the LFST. Ops of one alloc cycle thus see
each other in program order. The LFST is read as it stands at the start of
c+1. A store that it names is older than the load and has been in the SQ
since before the alloc, because every event that frees its SQ entry also
clears the LFST entry first (see below). A store removed by a kill in c+1
makes the load a target of the same kill, and the core ignores that
prediction.

LFST updates
------------

Only STORE, LR, SC and AMO enter the LFST, because they issue ``sta`` and
get a store complete. A FENCE does not enter, because nothing would clear
its entry. The updates of cycle c+1 take effect at its end:

- A store that joined the work of c+1 and is in set ``s`` writes
  ``LFST[s]`` with its thread, ROB id and SQ index, unless a kill of its
  thread in c+1 covers it. At most one store-kind op is allocated per
  cycle.
- A store complete (``stc_valid``) clears every valid entry that holds its
  SQ index. An SQ entry belongs to one thread at a time, so the index alone
  names the store. A store complete with an exception clears it too.
- A kill of thread ``t`` clears every valid entry of ``t`` whose ROB id is
  at or after the kill id, ``(rob - kill_rob[t]) mod 256 < 128``. Entries
  of the other thread are left alone. The core flush (``kill_*``) and the
  violation (``viol_*``) are taken apart, each with its own id, and an entry
  that either covers is cleared. The same rule drops a lane at alloc and a
  store before its LFST write.
- A write wins over a clear of the same entry in the same cycle. The
  cleared store is then an older one that the new store replaces anyway.

An LFST entry cannot outlive its store's SQ entry, because a store cannot
commit before its store complete and a store that is discarded is killed.
The store complete of a store comes at least five cycles after its alloc,
after its ``sta``, and cannot meet the store's own LFST write.

Training
--------

A violation with ``dis_viol_store`` high names the load by its PC and the
store by its SQ entry. In its cycle v we compute the load's SSIT index from
``dis_viol_pc`` and read the store's from the store index table, and push
both with the thread into a four-entry FIFO at the end of v. A violation
that finds four requests waiting at the start of its cycle is not learnt.
Violations from a line search have no store and are not learnt either.

Because each SSIT write covers a whole row, training is a read-modify-write.
A fifth copy of the SSIT serves the trainer's reads, because the read ports
of the lane copies are busy in each alloc cycle. Writes go to all five
copies through one write port. The trainer handles one request at a time:

===== ================================================================
Cycle Action
===== ================================================================
a     trainer idle, FIFO not empty, no sweep pending or running: pop
      the request and read the load's row
a+1   read the store's row
a+2   merge, and write the load's row with the new entry. When both
      entries are in one row, both are written here and the trainer is
      idle again in a+3
a+3   write the store's row with the new entry, idle again in a+4
===== ================================================================

The merge sees the table as it stands in a+2, because nothing else writes
the SSIT between the reads and the writes. For thread ``t`` an entry is in a
set when it is valid and of thread ``t``, and the merge follows these rules:

- If neither entry is in a set, both get a new set id from a counter that
  starts at 0 after reset and counts up by one, wrapping, for each new set.
- If one entry is in a set, the other joins that set.
- If both are in sets, both take the smaller of the two set ids.

The loser of a merge keeps its other members, which join the winner when
they violate in their turn. Training and the LFST run whatever
``reg_mdp_enable`` says, so that a predictor that is switched on again
starts warm.

Clearing and reset
------------------

The SSIT is cleared by a sweep that writes one row of zeros per cycle, rows
0 to 127 in 128 consecutive cycles, through the common write port. A read
of a row in the cycle of its clear sees it invalid through the same bypass
as any other write.

A free-running 31-bit cycle counter, reset to zero, counts every cycle. With
``reg_ssit_clear_log2`` at N, a sweep falls due in each cycle in which N is
not zero and the low N bits of the counter are zero, unless a sweep is
already pending or running in that cycle. A sweep that falls due in c is
pending from c+1. It starts at the end of the first cycle from c+1 on in
which the trainer is idle, and clears its rows in the 128 cycles after that.
A training that is under way therefore completes first, because it writes
back rows that it read before the sweep. The trainer does not start while a
sweep is pending or running, and requests wait in the FIFO meanwhile. A
sweep takes at least 130 cycles from the cycle it falls due in, so for N
below 8 the sweeps that fall due while one runs are skipped. The reset value
of 20 gives a sweep every 3.3 ms at 320 MHz.

Reset clears the LFST valid bits, empties the FIFO and starts a sweep at
once. The first cycle after reset clears row 0 and cycle 127 clears row
127. The SSIT copies are not reset and hold unknown bits until the sweep
reaches them. A lane read made in those 128 cycles is therefore taken as an
invalid entry. Alloc works as usual meanwhile, but no load is predicted and
no store enters the LFST. A violation in that time waits in the FIFO.

SSIT copies
-----------

Four lanes can read the SSIT in each cycle, and a read cannot be dropped or
delayed, because the prediction is due in the next cycle. We keep
one copy per lane, each a 128 x 64 ``lk_ram_1r1w`` on one
``fakeregfile_128x64``, plus the trainer's copy, five macros in all.
Banking by index bits would need one macro per bank as well, and two lanes
whose PCs hash to one bank would collide. The row of eight entries makes the
copies cheap, and the cost is the read-modify-write for training, which the
trainer's copy absorbs.

Ports
-----

Lane fields are flattened with lane 0 in the low bits, and per-thread fields
with thread 0 in the low bits. ``J`` is the SQ index width.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
     - Driven at the top by
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - clock, active-low asynchronous reset
     - the internal clock and reset
   * - ``alloc_valid``, ``alloc_thread``, ``alloc_kind``
     - 4, 4 x 1, 4 x 3
     - in
     - alloc lanes, cycle c
     - top ports of the same names
   * - ``alloc_rob``, ``alloc_pc``
     - 4 x 8, 4 x 48
     - in
     - ROB id and PC of each lane, cycle c
     - top ports of the same names
   * - ``alloc_ready``
     - 2
     - in
     - thread may allocate, cycle c
     - ``alloc_ready`` of ``lk_alloc``
   * - ``alloc_sq``
     - 4 x J
     - in
     - SQ entry of a store-kind lane, cycle c
     - ``alloc_sq`` of ``lk_alloc``
   * - ``pred_valid``, ``pred_sq``
     - 4, 4 x J
     - out
     - prediction of the lane's load, cycle c+1, from the macro outputs
     - top ports of the same names
   * - ``stc_valid``, ``stc_sq``
     - 1, J
     - in
     - store complete
     - ``stc_*`` of ``lk_agu``
   * - ``kill_valid``, ``kill_rob``
     - 2, 2 x 8
     - in
     - core flush of each thread from this ROB id on
     - the core's ``flush_*``
   * - ``viol_kill``, ``viol_rob``
     - 2, 8
     - in
     - violation of each thread from this ROB id on
     - ``dis_viol_kill`` and ``dis_viol_rob`` of ``lk_dis``
   * - ``dis_viol_valid``, ``dis_viol_thread``, ``dis_viol_pc``
     - 1, 1, 48
     - in
     - violation and the PC of its load
     - the disambiguation unit's S5 register
   * - ``dis_viol_store``, ``dis_viol_sq``
     - 1, J
     - in
     - the violation comes from a store's check, and that store's SQ entry
     - the disambiguation unit's S5 register
   * - ``reg_mdp_enable``
     - 1
     - in
     - predictions on
     - ``reg_mdp_enable`` of ``lk_regs``
   * - ``reg_ssit_clear_log2``
     - 5
     - in
     - sweep interval of 2^N cycles, none for 0
     - ``reg_ssit_clear_log2`` of ``lk_regs``

The module takes ``LQ_ENTRIES``, ``SQ_ENTRIES`` and ``FLT_COUNTERS``
(defaults 72, 56 and 512). Only ``SQ_ENTRIES`` is used.

Timing
------

The alloc-cycle path is the PC fold, two levels of XOR, into the address
setup of the macros and into the bypass row compare. The compare is
registered, because from the write row register it made the longest path to
``pred_valid``. The prediction path starts at the macro outputs (218 ps
clock-to-output) and runs through the bypass mux, the 8:1 entry select, the
thread compare, the 64:1 LFST read, the ROB compare and the lane priority to
``pred_valid`` and ``pred_sq``, which are combinational outputs. The LFST
clear compares every entry against the store complete, the core flush and
the violation. The violation is the latest of them, because it is formed in
the cycle from the LQ's CAM result registers. Each entry therefore compares
its ROB id with the violation's id directly, and the violation's decoded
thread (``viol_kill``) only gates the result, rather than waiting for the
flush controller's merge of the two kills. The same holds for the kill
checks of the alloc lanes and of the LFST write.

Verification
------------

The unit testbench (``dv/unit/mdp``) drives both threads through a model of
the core and the SQ: alloc groups of up to three loads and one store-kind op
with PCs drawn from a few store-load pairs per thread, lanes of threads that
are not ready, store completes, commits, kills from core flushes and from
violations (some meeting alloc lanes of their thread), violations that name
live stores, enable toggles, sweep intervals of 2^1 to 2^12 cycles and
none, and resets in mid-traffic. A reference model written from this note
predicts ``pred_valid`` and ``pred_sq`` of every lane in every cycle. The
testbench also checks each prediction against its own record of the SQ: the
named entry must hold an older store-kind op of the load's thread at the
alloc. Each kill of the model reaches the unit on the core flush port, on
the violation port, or on both with the second at the same or a younger id,
and the run must show all three.

Directed cases come first and check their own expected values as well:

- a store-load pair that is not predicted before its violation and is
  predicted after one training,
- a flush of thread 0 that removes its store and leaves thread 1's
  prediction,
- a store and a load of one set in one alloc cycle in both lane orders, and
  with the store on the other thread,
- a store of thread 1 whose set id equals that of a thread 0 set, in the
  same cycle as a thread 0 load and before one,
- a pair whose two entries share one SSIT row,
- a trained pair allocated while the sweep after reset has not reached its
  rows, and again after the sweep.

The run fails unless it counted predictions from the LFST and from the same
alloc cycle, set merges, sweeps, kills that met alloc lanes and loads while
the predictor was off. It runs at SQ 56, 24, 64 and 6, and also builds and
passes in Verilator. The bound checker (``lk_mdp_chk``) asserts that a
prediction follows a load's transfer and is low while the predictor is off,
one store lane per cycle, no two live LFST entries naming one SQ entry, no
store complete in the cycle of its store's LFST write, the FIFO bounds, one
writer of the SSIT per cycle, the trainer and sweep sequencing, and the sweep
from reset.
