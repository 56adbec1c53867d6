Pipeline ordering model
=======================

The pipeline model (``model/lsu_pipe.m``) follows the load pipes, the
store-address pipe, the SQ, the LQ, the filter and the line events of one
thread cycle by cycle. It checks that every store-load and same-address
load-load ordering breach is caught before the stale load commits, and that
a violation never names a committed load. One rule firing chooses the
cycle's issue and a second one clocks every stage at once from the values
registered at the end of the previous cycle.

Model
-----

The thread runs a program of three ops, each a load or a store to one of
two lines. The model tries every program with op 0 on line 0, except those
whose ops 1 and 2 are both stores, which have no load younger than a store
or another load. A store may be followed by a gap of 5 ROB ids instead of
1, because only a store stays in the LSU (in the store buffer) after its
commit. ROB ids are 3 bits with a window of 4 ops in flight, which wraps the
way the 8-bit ids with their 128-op window do. An op is allocated only when
every op at least 4 ids older has committed.

.. list-table::
   :header-rows: 1

   * - Part
     - What the model has
   * - Load pipes
     - Two pipes, any op to either. Stage 2 takes the tag hit, the youngest
       older SQ store whose page offset is written, and the youngest store
       buffer entry on the line. Stage 3 forwards from the SQ store, else
       from the store buffer, else reads the cache, or replays on a miss.
       Stage 3 also inserts the load into the filter. Stage 4 sets the
       executed bit.
   * - Store-address pipe
     - S1 address, S2 with the PA written to the SQ at its end, S3 filter
       probe, S4 store CAM on a probe hit, S5 oldest stale load, violation
       and store complete. Store data arrives with the address.
   * - Store buffer
     - Committed stores, drained one per cycle in order. A drain yields to a
       load in stage 3 on the same line.
   * - Filter
     - One exact counter per line, so it never reports a false hit. False
       hits only add searches and cannot hide a breach.
   * - Line events
     - A snoop invalidation (new value in memory, line invalid) or a
       sibling store buffer write (new value written into the line). An
       invalidated line keeps its data for loads that passed a stage 2 hit.
       A line has two words. A sibling write is one event, in the cycle of
       its first word, and writes its second word in any later cycle. Each
       word write waits while a load in stage 3 reads the line. The store
       buffer reports the write complete two cycles after the last word,
       and only one sibling write is in progress at a time.
   * - Probe queue
     - Two entries. Each takes the snapshot in the event cycle and is
       searched 1 to 3 cycles later, chosen at the event, which stands for
       the wait behind other searches. Only the oldest entry not yet searched
       counts down. The filter is probed when the entry is searched. The
       entry of a sibling write stays after its search until the write is
       reported complete, and loads of the line replay for it meanwhile.
   * - Core
     - Issues in any order, commits up to two ops per cycle in order, each
       op only once it has executed or completed.
   * - Flush
     - A violation discards the named load and everything younger at the end
       of its cycle. Discarded ops leave the pipes, SQ and filter and can
       issue again.

The timing is that of the interface specification, section *Response
timing*. A store in S2 in cycle t probes the filter in t+1, runs the CAM in
t+2 and reports in t+3. A load issued in c is in stage 2 in c+1, reads and
inserts in c+2 (its count is visible from c+3) and sets its executed bit
at the end of c+3.

Checks
------

Every check is an assertion in the model. At commit of a load, a reference
check recomputes the value that RVWMO allows from the program and the order
of writes. Each word of the line is judged on its own, because a load that
reads during a sibling write can see the new first word and the old second
one, which RVWMO allows:

- a load that forwarded must have forwarded from the youngest older store
  on its line,
- a load that read the cache must have read each word at or after the
  write of that store,
- a load that read the cache must not have read an older write of any word
  than an older load on the same line that also read the cache.

The model also asserts that a violation never names a committed load, that
a stage 3 PA compare never meets a store whose PA is not yet written, and,
as a liveness property, that every program can finish. Rumur's deadlock
check runs too.

Race rules
----------

The model checks these rules of the interface specification (section
*Requests that meet*).

.. list-table::
   :header-rows: 1

   * - Race rule
     - Result
   * - A load whose stage 2 is in cycle t or later sees a store that
       resolves at the end of t at its stage 3
     - Holds only if the SQ takes the page offset and mask at the end of S1.
       Stage 2 searches by page offset, so with the offset written at the
       end of S2 a load in stage 2 in t misses the store (case b below).
   * - A load whose stage 2 was in t-1 or earlier has its filter count in
       place for the probe in t+1 and its executed bit for the CAM in t+2
     - Confirmed. With the insert moved one cycle later (stage 4) and no
       line events, the model finds a store-load breach.
   * - The CAM therefore misses no load that missed the store
     - Confirmed with the offset written at the end of S1.
   * - The line search judges the LQ as it stood at the event
     - Confirmed. Without the snapshot and without the probe replay below,
       same-address loads go backward. With the probe replay, a search that
       judges the LQ at search time also passes, because no load on the
       line can read while the search is pending. The snapshot still
       matters for fence ordering, which the model leaves out.

Cases settled by the model
--------------------------

Each fix is a constant at the top of the model, and ``make model`` runs the
model with every fix in. The counterexamples were found with one fix
removed at a time, and each is kept as a case file in ``dv/tests/cases/``.
The one for ``SNAPSHOT_READ`` 1 needs two line events, so it was found with
``EVENTS`` 2 and ``PROGRESS`` false.

.. list-table::
   :header-rows: 1

   * - Constant
     - Counterexample without the fix
     - Fix
     - Case file
   * - ``OFFSET_AT_S1`` (case b)
     - A store and a younger load to its line issue in the same cycle. The
       load's stage 2 runs with the store in S2, before the SQ holds its
       address, so the load reads the old value at stage 3. The store's CAM
       runs before the load's executed bit is set, and its probe may also
       miss the load's filter count, so nothing flags the load, which
       commits stale.
     - The SQ takes the page offset and byte mask at the end of S1 and the
       PA at the end of S2. Stage 2 selects candidates by offset, and stage
       3 compares their PA, which is then always written.
     - ``dir_sta_ld_race``
   * - ``SB_FORWARD_FLAG`` (case c)
     - Store S0 (ROB 0) commits and waits in the store buffer. Store S1
       (ROB 5, allocated after S0 left the window) and load L (ROB 6)
       follow. L forwards S0's data from the store buffer before S1
       resolves, and records ROB 0. S1's CAM computes that ROB 0 is younger
       than ROB 5 and flags nothing, and L commits S0's value.
     - A load that forwarded from the store buffer records a flag, not a
       ROB id. It counts as having forwarded from a store older than every
       store in the SQ, so any older resolving store that overlaps it
       flags it.
     - ``dir_fwd_sb_age``
   * - ``HOLD_PROBED_LOADS`` (case d)
     - Loads L0 and L1 (younger) on one line. L1 has read the old value.
       A snoop invalidation arrives while L0 is in stage 2, and its search
       waits 3 cycles. L0 executes and both commit in the cycle the search
       names L1. If the search drops matches that have committed, the same
       timing with a sibling write gives L0 the new value and L1 the old
       one, and both commit.
     - While a search of the thread is pending for a line, a load of the
       thread to that line replays at stage 3 (``LK_RPL_PROBE``) until the
       search has ended. A stale load on the line then cannot commit before
       the search reports.
     - ``dir_probe_commit``, ``dir_probe_commit_backward``
   * - ``SAME_LINE_ORDER``
     - With the looser condition (any older load not yet performed), L0 on
       line 0 is pending and L1 on line 1 has read when line 1 is
       invalidated. L0 is not held, both commit, and the search then names
       the committed L1.
     - A line search names a load only if an older load of the thread on
       the same line had not read its data at the event (or, outside the
       model, if a fence or acquire ordered it). RVWMO needs no more for
       loads without fences.
     - ``dir_probe_other_line``
   * - ``SNAPSHOT_READ`` 1
     - Here a load counts as having read once it is past a stage 2 hit.
       With two line events, the first one invalidates the line and a load
       L1 misses in stage 2 but forwards from an older store in stage 3 in
       the cycle of the second event. L1 counts as pending, yet
       it reads in that cycle, before the probe replay can hold it. A
       younger load that also forwarded is named by the search after both
       have committed.
     - A load counts as having read if it has its data by the end of the
       event cycle. A load in stage 3 that hits or forwards in that cycle
       has read, and one that replays in it has not.
     - ``dir_probe_forward_event``
   * - ``HOLD_WRITE``
     - The younger load L1 is in stage 2 when a sibling write lands the
       first word of its line, so the snapshot has no load that had read,
       and the search, one cycle later, names nothing and ends. L1 reads in
       the next cycle the new first word and the old second word. The second
       word is written a cycle later, and the older L0, issued after the
       event, then reads both new words. Both commit, and L0 has read a
       newer second word than L1.
     - The probe queue entry of a sibling write stays pending, after its
       search, until the store buffer reports the whole write, so every
       load of the line whose stage 3 falls between the first word and the
       report replays ``LK_RPL_PROBE``.
     - the multi-word part of ``dir_line_snapshot``
   * - ``SNAPSHOT_READ`` 2
     - If a load in stage 2 in the event cycle also counts as having read,
       L0 in stage 2 hides that the younger L1 read the old value. L0 then
       replays for the pending search, reads the new value, and both
       commit.
     - A load in stage 2 in the event cycle counts as not yet read. The
       probe replay holds it at stage 3.
     - ``dir_probe_stage2``

Decisions
---------

- A load whose stage 2 candidate store moved to the store buffer before
  stage 3 replays in the model.
- A line event probes the filter when its probe queue entry is searched,
  not in the event cycle. A probe in the event cycle would miss the count
  of a load that inserts in that same cycle.
- The probe replay applies from the cycle after the event, so a load that
  was in stage 2 in the event cycle replays at stage 3. A load in stage 3
  in the event cycle cannot be held, so the snapshot takes its outcome in
  that cycle.
- A store buffer drain and a sibling write yield the bank to a load in
  stage 3 on the same line, so no load reads a line in the cycle it is
  written. A word of a sibling write that yields is written in a later
  cycle, so the write stretches over several cycles.
- The hold of a sibling write's entry ends with the write-complete report.
  The model also passes (``PROGRESS`` false) with the report in the cycle
  after the last word write, the least that the interface specification
  allows, and it fails as above when the entry ends with its search.
- While a sibling write is in progress on a line, no snoop invalidation of
  the line and no drain of the thread's own store into it is taken, because
  the L1 holds the line locked for the write.

What the model leaves out
-------------------------

- Fences, acquire atomics and the ordered-by-fence set. The hold of fence
  and acquire completions for pending searches is not checked.
- A second thread, except as a writer through line events. Cross-thread
  isolation is left to the formal proofs.
- Byte masks, partial overlap, split accesses and store data that arrives
  after the address. An access covers its whole line.
- TLB misses, bank conflicts, MSHRs and fill latency. A miss replays and
  its fill arrives at the end of the same cycle.
- The replay queue, its credits and the dependence predictor. A replayed
  load may issue again in any later cycle.
- Filter saturation and sticky full-search mode, and the two-per-cycle
  removal walk after a flush (removal is immediate).
- Evictions, which act like a snoop invalidation without a new value.
- More than two words per line, two sibling writes in progress at once, and
  two writes of one thread to one line that overlap. The thread's own
  drains write the whole line in one cycle.
- More than one line event per program in ``make model``. With ``EVENTS``
  2 the search alone took about 90 s on an idle machine before the
  multi-word write was added, but the liveness proof does not finish in
  five minutes, so that configuration runs with ``PROGRESS`` false (see
  `Run`_).
- Core flushes other than violations, and reset.

Run
---

``make model`` builds and runs the model with one line event and the
liveness check. The runs below were made while the machine (8 cores) was
shared with other jobs at a load average of about 40, so their wall times
are far above those of a quiet machine, where the model before the
multi-word sibling write took 48 to 92 s. Under the same load that model
took 257 s (93 s of CPU). The ``PROGRESS`` false runs check every assertion
but not progress.

.. list-table::
   :header-rows: 1

   * - Configuration
     - States
     - Rules fired
     - Time
     - Result
   * - ``make model`` (``EVENTS`` 1, ``PROGRESS`` true)
     - 1,058,084
     - 2,058,934
     - 232 s
     - no error, liveness proved
   * - the same settings, beside the L1 model
     - 1,058,084
     - 2,058,934
     - 798 s (224 s of CPU)
     - no error, liveness proved
   * - ``EVENTS`` 2, ``PROGRESS`` false, three threads
     - 11,718,604
     - 26,702,908
     - 1,432 s (1,049 s of CPU)
     - no error
   * - ``REPORT_DELAY`` 0, ``PROGRESS`` false, two threads
     - 982,891
     - 1,949,117
     - 85 s
     - no error
   * - ``HOLD_WRITE`` false, two threads
     - 394,951
     - 557,932
     - 42 s
     - the counterexample above
