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
   * - Replay queue reference model, split re-issues
     - The independent ``rpl_ref`` model counts a split load's re-issue as in
       flight for one more cycle, the rule the unit note gained when the cap
       failures were traced to it. That change was written by the unit's
       designer, so this one rule of the model is not independent.
   * - top_random_s116
     - A load reads a line part-way through the other thread's multi-word
       store buffer write with no PROBE replay and no violation: t0's write
       of line 0x8_0020_0000 runs from cycle 125 to 134, t1's younger load
       rob 0x51 reads the old value in its stage 3 at 130 while the older
       rob 0x4f later reads the new one, and the reference model rejects the
       pair. The rule is the one the "Multi-word drain event" row says is not
       model-checked.
   * - top_random_s108
     - As ``top_random_s116`` at LQ 96 and SQ 64, with the load also ordered by
       an older FENCE of its thread that has not yet performed.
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
