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
   * - Layout of ``lk_lq``
     - Synthesis gives 196,500 cells, and 81,052 at the smallest size variant
       (``LQ_ENTRIES`` = 32). It is not laid out yet, so ``make pnr`` fails
       on it at the cell limit.
   * - Layout of units by parts
     - ``lk_dc`` (92,524 cells), ``lk_sb`` (78,722), ``lk_tlb`` (40,486) and
       ``lk_dis`` (104,627) are laid out as their part tops by ``make pnr``,
       the filter of ``lk_dis`` at ``FLT_COUNTERS`` = 256. The logic of each
       unit top and the wires between its parts are not laid out, and each
       part's ports are timed with the block's port budget of the SDC, which
       is not their real budget.
   * - Gate-level run without the L1 write monitor
     - The flat netlist has no ``lk_sb`` or ``lk_dc`` for the testbench's L1
       write monitor and the unit checkers to bind to, so ``make gls`` and
       ``make gls-reset`` leave them out. The reference model then sees no
       store buffer write into the L1 (0 in the smoke run), so a load that
       reads stored data back from the L1 would be flagged.
   * - Layout of ``lk_dc_svc``
     - ``make pnr-unit PNR_UNIT=lk_dc_svc`` routes the L1 service part with no
       DRC violation and proves it equal to its RTL, but misses setup at the
       slow corner by 271.3 ps, from the input ``tag_rd_data[395]`` to the
       output ``fil_res_retry``. That path is 25 cells of logic from the tag
       compare to the fill retry, and the port budget leaves it 625 ps.
       Synthesis of the part misses it by 294 ps as well. The other corners
       and hold meet. No second attempt was made, because the miss is logic
       depth that no placement or repair setting of the flow takes out.
   * - Layout of ``lk_sb_atomic``
     - The store buffer's atomic unit is in ``PNR_UNITS`` but has not been laid
       out yet, so ``make pnr`` reports it as not synthesized. It has over
       11,000 port bits, and the config gives it a core at 10 % utilization
       for that reason.
   * - Layout of ``lk_sb_drain``
     - ``make pnr-unit PNR_UNIT=lk_sb_drain`` routes the drain part (14,351
       cells) with no DRC violation and proves it equal to its RTL, but misses
       setup at the slow corner by 117.4 ps, from the input ``ent_thread[9]``
       to the output ``pick_index[1]``, 20 cells through the drain pick, which
       the port budget leaves 625 ps. Synthesis of the part misses by 82.5 ps.
       The other corners and hold meet. No second attempt has been made yet.
