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
   * - Timing margin at 320 MHz
     - ``make synth`` of the whole block meets the clock at the slow corner with
       a worst setup slack of +9.4 ps and no failing end point (the layout
       estimate of the same netlist meets with 19 ps to spare). Runs of nearly
       the same RTL have given results up to 200 ps apart, because synthesis
       chooses structures such as the address adds and the LQ removal walk by
       heuristics that a change elsewhere can flip, so a later change may bring
       a miss back. The latest paths run from ``cmt_valid`` into the LQ removal
       lanes.
   * - Replay queue reference model, split re-issues
     - The independent ``rpl_ref`` model counts a split load's re-issue as in
       flight for one more cycle, the rule the unit note gained when the cap
       failures were traced to it. That change was written by the unit's
       designer, so this one rule of the model is not independent.
   * - Store buffer write report for one line
     - A probe queue entry of a store buffer write stays until the store
       buffer reports the write complete on ``sb_lev_*``, and a report clears
       every such entry of that thread and line. Two writes of one thread to
       one line must therefore never overlap. The store buffer checker asserts
       this (``writes_apart``) in every simulation, and ``f_sb_order`` shows it
       for every trace of up to 13 cycles after reset. That is a bounded proof,
       not a full one.
   * - Filter proof, decrement count
     - ``f_filter_complete`` takes the filter's per-counter decrement count
       (the slot counts of its twenty removal slots) to equal the number of
       removal slots that name the counter. None of the solvers here (yices,
       bitwuzla, btormc, ABC) proved that equality within two minutes, even
       for the count alone at 2 counters, so it is assumed in the proof and
       checked only in simulation (``a_exact_counts`` and the ``dis`` models).
   * - Store buffer proof depth
     - ``f_sb_order`` is a bounded proof of depth 13. At that depth it finds a
       drain select that ignores the line conditions (at cycle 11) and one that
       ignores the epoch (at cycle 12), but longer traces are not covered. It
       takes 92 to 110 s in ``make formal``, but took up to five
       minutes while the machine was loaded.
   * - Replay progress proof
     - ``f_replay_progress`` reads ``lk_rpl`` with the formal tool's own
       Verilog reader rather than the SystemVerilog one (``read_slang``), which
       elaborates ``lk_rpl_entries`` with conflicting drivers: the loop
       variables shared by several always blocks and the static variables of
       its event and ROB age functions become latches that, once flattened,
       also drive ``entry_rob`` and ``ins_reason_s4``. The proof is bounded at
       depth 7, where a bound one cycle shorter already fails. Depth 8 did not
       finish in ten minutes on the loaded machine.
   * - Mutant waivers
     - Both waivers of the mutant table are used (m02, m06), so every later
       survivor needs a test or an equivalence proof.
   * - L1 snoops and fill installs
     - The snoop engine and the fill installer each hold two lines. A fill
       install that must evict still waits while the probe queue has no room
       for its line event, as the event rule requires.
   * - Protocol model run time
     - ``make model`` allows each model five minutes. With the machine lightly
       loaded, ``l1_mesi.m`` (5,587,676 states) finished in 165 s and
       ``lsu_pipe.m`` (1,058,084 states) in 154 s, with no error and liveness
       proved. With a load average of 30 to 45 on 8 cores, ``l1_mesi.m`` ran
       past the limit, so the margin depends on the machine.
   * - Split load arbitration
     - The upper half of a split load goes ahead of a woken replay, because the
       two halves must take consecutive slots of one pipe. The replay goes in the
       next slot, still ahead of core issue.
   * - ``top_isolation_s3``
     - With thread 1 running a stream of 75 % stores on L1 hits (``+STORE_SHARE=75``),
       thread 0 keeps 50.9 % of its solo throughput (2.945 and 1.498 loads and
       stores per cycle), against the 85 % that the isolation runs are held to.
       Thread 0's solo stream already completes 0.98 stores per cycle, and both
       threads together complete 1.0 store per cycle in the shared window, the
       limit of the one store-kind alloc lane and the one store-address pipe that
       they share. Every store of thread 1 is therefore taken from thread 0.
       Meeting the figure would need more store bandwidth or a priority between
       the threads, which the specification does not give.
   * - ``dir_snoop`` and a pending UPGRADE
     - The case sends a snoop while an UPGRADE of the line is outstanding, but
       the L2 model answered the UPGRADEs of the run with DATA, and the case
       does not check that the snoop met the UPGRADE in flight.
   * - Two snoops of one line in the snoop engine
     - The L2 serializes the snoops of each line, so two snoops of one line
       never reach the engine together and the rule that the younger one waits
       is exercised by no test or model.
   * - ``f_lq_conserved`` is bounded
     - The LQ conservation proof is a bounded proof of depth 4, which checks
       the first three cycles after reset, before a committed entry is
       allocated again. Filling the queue and wrapping a ring needs depth 6
       (see the test plan), but the check of cycle 4 alone took about 15 CPU
       minutes, against 58 CPU seconds for all of depth 4. The harness
       carries the invariants for induction and the base case passes, but the
       induction step at depth 1 stayed undecided: Yices and the PDR engine
       ran 20 minutes each on an earlier form of the harness with the machine
       loaded to 45 to 80 on its eight cores, and Bitwuzla ran 15 minutes (28
       CPU minutes, load 8 to 18) on the current one. The conservation
       assertions of ``lk_lq_chk`` hold on every LQ and top-level run.
   * - Depth of the isolation proofs
     - The LQ isolation proof is bounded at depth 4, so a flush and its check
       fall within the first three cycles after reset, with at most nine loads
       and no entry allocated twice. Depth 7 would fill the queue and wrap a
       ring before the flush, but runs of depth 5 and 7 were still checking
       cycle 4 after 12 and 8 CPU minutes. Its induction failed on states with
       a ring or ordering-list pointer past the last slot. A read there is
       free in each copy, so the copies part before the flush, and the
       invariants that rule such states out are those of the LQ conservation
       proof, which does not close either. The replay isolation proof is
       bounded at depth 5, which reaches eight inserts of the 16 entries. Depth 12 would fill the
       queue and use an entry twice (see the test plan). Its harness carries
       the invariants for induction, but the induction step at depth 1 was
       still undecided after about 15 CPU minutes. The replay harness also
       fixes each thread's ROB window at reset, so it never sees the window
       wrap.
   * - ``f_flush_isolation_sq`` fails
     - A flush of one thread can move a store of the other thread into the SQ
       re-issue register a cycle early. The register is shared, and when the
       kill covers the store it holds, ``lk_sq_reissue`` loads the surviving
       pick in the same cycle, which may be the other thread's. A bounded run
       of the proof's harness found this at cycle 7. Cycle 1: thread 0
       allocates a store (entry 5). Cycle 2: thread 1 allocates an AMO (entry
       3), and entry 5 passes S1. Cycles 3 to 5: both miss in S2, their walks
       complete, and entry 5 enters the re-issue register while the pipe is
       not ready and entry 3 waits. Cycle 6: the first copy alone takes a core
       flush of thread 0 at ROB id 0x96, which covers entry 5. Expected in
       cycle 7: thread 1's state alike in both copies, with entry 3 still
       waiting. Seen: the flushed copy holds entry 3 of thread 1 in the
       register, the other still holds entry 5 of thread 0. Thread 1 loses
       nothing, but its store re-issues earlier because of the flush. The
       proof stays in ``make formal`` and fails until the register is left
       empty for a cycle, as the LQ and replay re-issue registers do, or the
       specification allows the early take.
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
   * - Layout of units by parts
     - ``lk_dc`` (92,524 cells), ``lk_sb`` (78,722), ``lk_tlb`` (40,486),
       ``lk_dis`` (104,627) and ``lk_lq`` (196,500) are laid out as their part
       tops by ``make pnr``, the filter of ``lk_dis`` at ``FLT_COUNTERS`` =
       256 and the LQ's entry array at ``LQ_ENTRIES`` = 8. No layout holds the
       whole block, and no complete ``make pnr`` has been run on the current
       RTL (doc/layout.rst says which units were). The logic of each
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
       slow corner by 277.6 ps on the current RTL (271.3 ps before the last
       timing round), from the input ``tag_rd_data`` to the output
       ``fil_res_retry``. That path is about 25 cells of logic from the tag
       compare to the fill retry, and the port budget leaves it 625 ps,
       although in the block the tag data comes from the RAM macros and the
       retry goes to a register of the fill part. Synthesis of the part misses
       it as well, and ``make synth`` of the whole block meets it. The other
       corners and hold meet.
   * - Layout of ``lk_sb_atomic``
     - ``make pnr-unit PNR_UNIT=lk_sb_atomic`` (8,377 cells, a core at 10 %
       utilization for its 11,000 port bits) routes with no DRC violation and
       proves it equal to its RTL, but misses setup at the slow corner by
       429.5 ps, from the input ``ent_banks`` to the output ``amo_data``, a
       path through the part that the port budget leaves 625 ps. The other
       corners and hold meet. Laid out once.
   * - Layout of ``lk_lq_retire``
     - ``make pnr-unit PNR_UNIT=lk_lq_retire.lq32`` routes with no DRC
       violation and proves it equal to its RTL, but misses setup at the slow
       corner by 105.7 ps, from the input ``viol_rob`` to the output
       ``rollback_slots``, a path through the part that the port budget leaves
       625 ps. The other corners and hold meet. Laid out once.
   * - Layout of ``lk_sb_drain``
     - ``make pnr-unit PNR_UNIT=lk_sb_drain`` routes the drain part (14,351
       cells) with no DRC violation and proves it equal to its RTL, but misses
       setup at the slow corner by 117.4 ps, from the input ``ent_thread[9]``
       to the output ``pick_index[1]``, 20 cells through the drain pick, which
       the port budget leaves 625 ps. Synthesis of the part misses by 82.5 ps.
       The other corners and hold meet. No second attempt has been made yet.
   * - Cover points not hit
     - ``make coverage`` reports these cover points of ``dv/sva/lk_cov.sv`` as
       not hit by the runs of the coverage list. Each condition has been read
       against its signals but not traced in a waveform, so a cover whose
       condition is written wrongly cannot yet be told from a case the runs miss.

       - ``lk_cov.c_sb_fence_epoch``: the coverage list holds no random run
         with fences, which were left out for time.
       - ``lk_cov.c_rpl_alone_full``, ``lk_cov.c_rpl_shared_max``: no run
         keeps 8 or 16 loads of one thread waiting in the replay queue.
       - ``lk_cov.c_tlb_thread_max``, ``lk_cov_tlb_entry.c_hit_1g``,
         ``lk_cov_tlb_entry.c_hit_512g``: the translated runs with 1 GiB and
         512 GiB leaves and many pages were left out for time.
       - ``lk_cov.c_viol_after_eviction``, ``lk_cov.c_probe_full_held``: no
         run evicts a line that a younger load has read before its older
         loads, or fills the probe queue while an event waits.
       - ``lk_cov.c_wbuf_both_busy``: not hit although the random runs with
         snoops evict dirty lines. The cover is written too narrowly.
         ``busy_valid`` of ``lk_dc_wb`` leaves out a buffer waiting for its
         PUTACK, which only ``held_valid`` marks, so both buffers in use
         should read ``busy_valid | held_valid``.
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
   * - Random runs and a flush in a violation cycle
     - The core model of the random test drives no transfer and no core flush
       of a thread in the cycle of its own violation, so no listed
       ``top_random`` line makes a core flush and a violation of one thread
       meet, and only ``dir_flush_rules`` (with ``+VIOL_TRANSFERS=1``) does.
       After the LQ and the SQ took the two kills apart we ran 18 random seeds
       with ``+VIOL_TRANSFERS=1`` at the three sizes, and all passed. The
       testbench does not count how often the two met in those runs.
