Known issues
============

Every failing test, missed target and missing feature is listed here with its reason.
The test flow still runs a listed test and reports it, but its failure does not fail
the run. A listed test that passes is reported so that its row can be removed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or item
     - Reason
   * - Fence completion under line searches
     - A fence or acquire completion waits while its thread has any pending line
       search, not only the searches pending when it became ready. A steady
       stream of searches can delay it without bound.
   * - Filter removal bandwidth
     - The LQ hands the filter up to five removals a cycle (three commit pops and
       two flush-walk entries, up to 20 counter decrements). Commit removals
       cannot be throttled, so the filter must take all of them.
   * - Multi-word drain event
     - A store buffer entry written over several cycles is one line event whose
       search stays pending until after its last word. The pipeline model drains
       one word per entry, so this rule is not model-checked.
   * - Timing margins
     - Unit synthesis estimates, run by hand outside the make targets with inputs
       taken at or near the clock edge, met 3.125 ns with a few picoseconds to
       spare for ``lk_lq``, ``lk_alloc``, ``lk_tlb`` and ``lk_sq``. The units
       have not been timed together, placed or routed.
   * - Mutant waivers
     - Both waivers of the mutant table are used (m02, m06), so every later
       survivor needs a test or an equivalence proof.
   * - Replay queue reference model
     - The ``rpl`` testbench model and the RTL follow one reading of the unit
       note, so that test is not independent of the design.
   * - L1 ownership requests and snoops
     - Store buffer ownership requests wait in a one-entry register and count
       against the MSHR quota, so one thread's stores can hold back the
       sibling's. The snoop engine and the fill installer each handle one line
       at a time. The throughput cost has not been measured.
   * - L1 replacement observed only by a directed test
     - The independent ``dc`` bench does not check the victim choice. The PLRU
       order is checked by the replacement phase of ``dc_smoke`` only.
   * - Split load arbitration
     - The upper half of a split load goes ahead of a woken replay, because the
       two halves must take consecutive slots of one pipe. The replay goes in the
       next slot, still ahead of core issue.
   * - Top level without disambiguation and prediction
     - ``lk_dis`` is not built yet, and ``lk_mdp`` is built and tested on its own
       but not instantiated. ``lk_lsu`` ties the inputs they will drive to their
       idle values: no filter insert, no pending line search, no store or line
       CAM search, no violation, a probe queue that always has room, and no
       prediction. A load that runs ahead of an older store to the same bytes
       keeps its stale value without a violation, and line events order no
       loads. The top-level core model therefore keeps each load behind the
       older store-kind ops of its thread on the same line, and behind older
       same-line loads, fences and acquires.
   * - Disambiguation reference model
     - The ``dis`` testbench model and the RTL follow one reading of the unit
       note, so that test is not independent of the design.
   * - MSHR hold of a lone issuing thread
     - While its sibling is active, a thread's load readies drop when its MSHRs
       plus its loads in stages 1 to 3 reach 6. A thread that takes two loads a
       cycle on L1 hits while its active sibling issues none gets 1.5 loads a
       cycle. The L1 does not report its stage 3 tag hit to the pipe control,
       which would let hits leave the count.
   * - Line search snapshot of replaying halves
     - The pipes name on ``lsnap_pipe_*`` every translated stage 3 half and
       every stage 4 half with a TLB hit, also those that replay (bank
       conflict, pending line search, miss, SQ waits). A line event's snapshot
       then counts such a half as read, so an older load that replays in the
       event cycle hides a younger load of the same line that read the old
       value. Under a sibling store buffer write, the older load later reads
       the new value and the younger keeps the old one, which the RVWMO
       reference model rejects.
   * - Ordered mark of loads behind a stream of fences
     - The LQ marks a load ordered while its thread's ``fence_busy`` is high and
       clears the mark only when it falls. Younger fences and acquires keep it
       high, so a load stays marked after the fence that ordered it has
       completed. A line event on its line then names it, and because nothing
       holds its commit the violation can name a committed load, which the
       port checker rejects (``top 6 +TEST=random +XLAT=1 +ATOMICS=5
       +FENCES=3``).
   * - ``top_filter``
     - The filter measurement needs ``lk_dis`` in the top, which is not yet
       instantiated, so no probe is counted and no violation is reported.
   * - ``top_isolation``
     - Thread 0 keeps 74 % of its solo throughput (2.86 against 2.13 loads and
       stores per cycle) while thread 1 misses on every load, against the
       target of 85 % (``make perf``, seed 1).
