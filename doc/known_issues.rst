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
   * - Multi-word drain event
     - A store buffer entry written over several cycles is one line event whose
       search stays pending until after its last word. The pipeline model drains
       one word per entry, so this rule is not model-checked.
   * - Timing at 320 MHz
     - ``make synth`` of the whole block at the slow corner, with inputs
       arriving at 40 % of the period and outputs due at 60 %, misses the
       clock: worst slack -407 ps and total negative slack -29,570 ps over 259
       end points on the synthesis path report (the layout estimate of the same
       netlist meets with 2 ps to spare). The worst paths run from
       ``alloc_thread`` into the LQ free-entry picks of ``lk_alloc``
       (188 end points), from ``sfence_thread`` into the TLB replacement state
       (49), and into the filter-mode registers of ``lk_dis`` (-87 ps). Two
       rounds of fixes were made. The first (allocation picks, TLB victim
       search, SQ flush) took the block without the disambiguation unit from
       -292 ps to -145 ps, the best figure so far. The second (replay credits
       and claims, violation select, register counters) cleared those units,
       but the latest run, with the disambiguation unit and the larger probe
       queue in the block, shows the misses above, the largest in the next-pick
       registers that the first round added. Nothing is placed or routed.
   * - top_random_s10
     - The replay queue's cap check (``a_cap`` of its bound checker) fires for
       thread 0 near cycle 64,600: the thread holds more entries than its cap
       allows once the sibling has been active for eight cycles. The run passed
       before the L1 took two snoops and two fill installs at a time, which
       changed the timing. Cause not yet found.
   * - Replay queue lost insert
     - The replay queue's bound checker (``a_no_lost_insert``, a load that
       found no free entry on insert) fired on ``top 22`` and once on
       ``top 8`` with design changes in progress. Neither fires on this
       commit, and the cause has not been found.
   * - Mutant waivers
     - Both waivers of the mutant table are used (m02, m06), so every later
       survivor needs a test or an equivalence proof.
   * - L1 snoops and fill installs
     - The snoop engine and the fill installer each hold two lines. A fill
       install that must evict still waits while the probe queue has no room
       for its line event, as the event rule requires. The Murphi model takes
       one snoop at a time, so the overlap of two snoops is not model-checked.
   * - L1 replacement observed only by a directed test
     - The independent ``dc`` bench does not check the victim choice. The PLRU
       order is checked by the replacement phase of ``dc_smoke`` only.
   * - Split load arbitration
     - The upper half of a split load goes ahead of a woken replay, because the
       two halves must take consecutive slots of one pipe. The replay goes in the
       next slot, still ahead of core issue.
   * - dis_s5
     - When a store check and a line search of one thread find violations in
       the same cycle, the unit reports the line search's load (the older,
       with the store flag low). The interface specification has the store
       check go first and the line search follow while its load is live, so
       the predictor trains on the store. Seen in the timing and priority
       case, cycle 3143. The independent model checks this order only with
       ``+REF_STRICT=1``.
   * - dis_s6
     - As ``dis_s5`` (same case on seed 6).
   * - Line search snapshot of replaying halves
     - The pipes name on ``lsnap_pipe_*`` every translated stage 3 half and
       every stage 4 half with a TLB hit, also those that replay (bank
       conflict, pending line search, miss, SQ waits). A line event's snapshot
       then counts such a half as read, so an older load that replays in the
       event cycle hides a younger load of the same line that read the old
       value. Under a sibling store buffer write, the older load later reads
       the new value and the younger keeps the old one, which the RVWMO
       reference model rejects.
   * - top_case_dir_snap_bank
     - The line search snapshot problem above: the older load replays on a bank
       conflict in the cycle the sibling's write lands, no violation names the
       younger load, and the model rejects the two values.
   * - top_case_dir_snap_partial
     - As ``top_case_dir_snap_bank``, the older load replaying behind an older
       byte store of its thread.
   * - top_case_dir_snap_miss
     - As ``top_case_dir_snap_bank``, the older load split across two lines
       with its lower half missing.
   * - top_random_s16
     - Random traffic on two hot lines with repeated load addresses (``+HOT``,
       ``+REPEAT``) breaks load-load order of one address, the pattern of the
       line search snapshot problem above.
   * - top_random_s17
     - As ``top_random_s16``.
   * - top_case_dir_fence_stream
     - The fence completion problem above: a FENCE ready at cycle 120 completes
       at 200, against the testbench's bound of 27 cycles, only when the
       sibling's stream of writes ends.
   * - top_case_dir_fence_acquire
     - As ``top_case_dir_fence_stream`` for an AMO with aq (63 cycles).
   * - top_random_s14
     - The fence completion problem above in random traffic (36 cycles against
       27).
