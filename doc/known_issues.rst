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
       clock. On the latest RTL the synthesis path report gives worst slack
       -216.1 ps and total negative slack -46,291 ps (the layout estimate of
       the same netlist meets with 3 ps to spare). No endpoint of the L1 or
       the register block is among the 500 worst any more, all of which are
       below -31 ps. The failing paths run from ``u_dis.flt_walk_ready`` into
       the LQ removal walk (-216 ps), from ``flush_rob`` into the SQ entries
       (-177 ps), the MDP's LFST (-111 ps) and the LQ tail (-68 ps), from
       ``sta_offset`` into the SQ page address (-88 ps) and the AGU
       (-72 ps), and from the probe queue's search slot into the LQ's line
       CAM outputs (-78 ps). Whole-block results move by more than 200 ps
       with small changes anywhere in the block. The same RTL without the
       register read data change met the clock with 2.2 ps to spare and no
       negative slack, with the latest path from ``sta_offset`` into the
       AGU. The merged flush kill drives fan-outs of 136 and 146 before any
       unit sees it.
       Four rounds of fixes have been made (allocation picks, TLB victim,
       SQ flush; replay credits, violation select, counters; filter mode,
       LQ park and wake, SQ allocation, AGU add, readies, release counts;
       L1 service state read, register read data).
       Nothing is placed or routed.
   * - Replay queue reference model, split re-issues
     - The independent ``rpl_ref`` model counts a split load's re-issue as in
       flight for one more cycle, the rule the unit note gained when the cap
       failures were traced to it. That change was written by the unit's
       designer, so this one rule of the model is not independent.
   * - Store buffer write report for one line
     - A probe queue entry of a store buffer write stays until the store
       buffer reports the write complete on ``sb_lev_*``, and a report clears
       every such entry of that thread and line. Two writes of one thread to
       one line are taken to never overlap, because the drain takes a line's
       younger entry only after the older one has left. That has been
       reasoned, not checked.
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
