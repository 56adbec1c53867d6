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
   * - Cover points not hit
     - ``make coverage`` reports these cover points of ``dv/sva/lk_cov.sv`` as
       not hit by the runs of the coverage list. Each condition has been read
       against its signals but not traced in a waveform, so a cover whose
       condition is written wrongly cannot yet be told from a case the runs miss.

       - ``lk_cov.c_replay_p0_atomic``, ``lk_cov.c_replay_p1_atomic``,
         ``lk_cov.c_sb_fence_epoch``: the coverage list holds no random run
         with atomics or fences, which were left out for time.
       - ``lk_cov.c_rpl_alone_full``, ``lk_cov.c_rpl_shared_max``: no run
         keeps 8 or 16 loads of one thread waiting in the replay queue.
       - ``lk_cov.c_tlb_thread_max``, ``lk_cov_tlb_entry.c_hit_1g``,
         ``lk_cov_tlb_entry.c_hit_512g``: the translated runs with 1 GiB and
         512 GiB leaves and many pages were left out for time.
       - ``lk_cov.c_viol_flush_older``, ``lk_cov.c_viol_flush_equal``,
         ``lk_cov.c_viol_flush_younger``: no case file puts a core flush in
         the cycle of a violation (``dir_flush_rules`` is planned).
       - ``lk_cov.c_viol_after_eviction``, ``lk_cov.c_probe_full_held``: no
         run evicts a line that a younger load has read before its older
         loads, or fills the probe queue while an event waits.
       - ``lk_cov.c_snoop_from_wbuf``, ``lk_cov.c_snoop_over_putm``,
         ``lk_cov.c_wbuf_both_busy``: not hit although the random runs with
         snoops evict dirty lines. The covers are written too narrowly.
         ``busy_valid`` of ``lk_dc_wb`` leaves out a buffer waiting for its
         PUTACK, which only ``held_valid`` (with ``held_line``) marks, so
         both buffers in use should read ``busy_valid | held_valid``, and a
         snoop over a PUTM should match ``held_line``.
       - ``lk_cov_half.c_upper_fault``, ``lk_cov_half.c_both_fault``: not hit
         although ``dir_xcpt_split`` and ``dir_page_cross_fault`` run, so the
         use of ``split_s4`` and ``half_s4`` in these covers is suspect.
   * - Coverage run set
     - The coverage list holds the RAM wrapper benches, five short top-level
       runs and every case file. Under Verilator with the C++ compiled at -O0
       a random run with translation, atomics and fences took 49 s of CPU, and
       one with translation, registers and atomics had not finished after
       12 minutes on the shared machine. So the longer random runs, the size
       variants, the trace runs and the measurements were left out, and the
       cover points they would reach are missed. The other unit benches are not
       built under Verilator yet. Several declare class handles in loop
       bodies, which Verilator does not reset on each pass (the fault the
       top-level core model had), and each such place needs a look first.
   * - Assertions of the top-level checker under Verilator
     - Before the core model's load pick was cleared by hand, Verilator issued
       one load on both pipes, and ``lk_lsu_chk`` caught it. Since then every
       coverage run passes with all assertions on, but only the runs of the
       coverage list have been run under Verilator.
