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
       -208.4 ps and total negative slack -147,785 ps (the layout estimate of
       the same netlist meets with 2 ps to spare). Nearly all of it is in the
       L1, from ``u_dc.u_svc.line_q`` into the writeback buffer's line and set
       and the line state, where synthesis left one register output driving
       64 loads without a buffer. The best whole-block figure so far,
       -149.7 ps and -6,688 ps, came from the RTL before the AGU add, store
       buffer release and TLB victim paths were shortened. That change took
       those paths from -88, -221 and -44 ps to -11, +389 and +247 ps, and
       equivalence runs found it logically unchanged.
       The remaining paths outside the L1 run from the probe queue's search
       slot into the LQ's line CAM outputs (about -166 ps), from
       ``flt_walk_ready`` into the LQ removal walk (about -122 ps), and from
       ``reg_write`` into the register read data (about -50 ps). The merged
       flush kill drives fan-outs of 136 and 146 before any unit sees it.
       Three rounds of fixes have been made (allocation picks, TLB victim,
       SQ flush; replay credits, violation select, counters; filter mode,
       LQ park and wake, SQ allocation, AGU add, readies, release counts).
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
   * - ``f_lq_conserved`` is bounded
     - The LQ conservation proof runs as a bounded proof of depth 3, which
       covers only the first two cycles after reset. Its harness carries the
       invariants for induction, and the base case passes, but the induction
       step was still undecided after 55 minutes of wall time with Yices and 30
       with Bitwuzla, on a machine loaded well past its eight cores. A bounded run of
       depth 4 did not finish in six minutes either. The conservation
       assertions of ``lk_lq_chk`` hold on every LQ and top-level run.
   * - Depth of the isolation proofs
     - The LQ, SQ and replay isolation proofs are bounded at depths 4, 5 and 5
       to stay near two minutes each, so a flush is checked only within the
       first three, four and four cycles after reset. That reaches at most nine
       loads in the LQ, four stores in the SQ and eight replay inserts, short of
       a full queue. The replay proof also fixes each thread's ROB window at
       reset, so it never sees the window wrap.
   * - Formal proofs and the allocation unit
     - The conservation proofs take the allocation unit's port rules as
       assumptions. The allocation unit's own side (free vector, owners, counts)
       is checked only by its bound checker and unit test, because the cluster
       of ``lk_alloc`` with ``lk_lq`` or ``lk_sq`` did not get past four cycles
       of bounded proof in several minutes.
   * - Function reading in the formal flow
     - The SystemVerilog reader of the formal flow keeps one copy of a static
       function's locals and arguments for all call sites and shorts them
       together (``lk_lq`` elaborates with conflicting drivers on ``kill_rob``).
       Every proof script therefore rewrites each RTL function as automatic in
       its own copy of the sources before reading them.
