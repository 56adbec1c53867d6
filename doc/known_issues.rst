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
   * - Margin of the whole-block timing at 320 MHz
     - ``make synth`` of the whole block on the current RTL meets the clock at
       the slow corner, with the SDC's 50 ps setup uncertainty, by +20.7 ps
       (706,125 cells), and its estimate of the layout by 2 ps. The figure
       moves with changes far from the paths it reports. The last ten runs
       gave +34.3, -103.3, -18.2, -143.2, +30.8, -12.3, -162.1, -88.4,
       +23.8 and +20.7 ps, and in each the estimate of the layout met the
       clock (0 to 17 ps to spare). The failing runs missed on the replay queue's
       re-issue registers, 15 levels from the core's ``ld_thread`` through
       the AGU's re-issue ready, on nets of fan-out 28 to 90 that synthesis
       leaves to layout to buffer. The next RTL change can therefore miss
       again. Taking ``ld_valid`` and ``ld_thread`` off the load of the
       re-issue registers (load whenever the register is free, with only its
       valid behind the ready) is the fix to try.
   * - Replay queue reference model, split re-issues
     - The independent ``rpl_ref`` model counts a split load's re-issue as in
       flight for one more cycle, the rule the unit note gained when the cap
       failures were traced to it. The model took that rule in the same
       change as the note, so this one rule of the model is not independent.
       The same holds for its match of a split insert against the events of
       two cycles before, which the model took from the note together with
       the RTL. The top-level cases ``dir_split_wake_*`` check that rule from
       the ports.
   * - Store buffer write report for one line
     - A probe queue entry of a store buffer write stays until the store
       buffer reports the write complete on ``sb_lev_*``, and a report clears
       every such entry of that thread and line. Two writes of one thread to
       one line must therefore never overlap. The store buffer checker asserts
       this (``writes_apart``) in every simulation, and ``f_sb_order`` shows it
       for every trace of up to 15 cycles after reset, which can fill the
       buffer and then reuse an entry. That is a bounded proof, not a full
       one.
   * - Filter proof, decrement count
     - ``f_filter_complete`` takes each counter's decrement to equal the number
       of valid removal slots that name the counter. Three proofs give that
       equality on the current RTL. ``f_filter_slots`` shows, at 2 and at 512
       counters, that the registered counts of ``lk_dis_rm_count`` equal a
       plain count of the valid slots of the cycle before with the same index.
       ``f_filter_wiring`` shows, at both sizes, that ``lk_dis`` hands each
       filter the lanes its counts were formed from, in the same cycle.
       ``f_filter_count`` shows that the filter, given lanes and their plain
       slot counts, decrements each counter by the number of valid slots that
       name it, but at 2 counters only, the size of ``f_filter_complete``.
       At 512 counters this last step is not proved. k-induction of every
       counter with bitwuzla stopped after 10 minutes in its induction step,
       and so did bitwuzla and yices on one free watched counter after 10
       minutes (load average 40 to 60), while ABC's PDR on that counter left
       its output undecided after 6 minutes. BDDs had not finished in 15
       minutes before. At 512 counters the step is covered by simulation
       (``a_dec_count``) only, so the assumption of ``f_filter_complete`` is
       proved in full at 2 counters only.
   * - Store buffer proof depth
     - ``f_sb_order`` is a bounded proof of depth 15, the depth that fills the
       buffer and then reuses an entry (the arithmetic is in the test plan,
       section Formal properties). It is not a full proof. The ABC PDR engine
       ran for 11 minutes without deciding any of its 360 outputs (load
       average 60 to 75), and k-induction has no invariants for the buffer
       yet. It passes in 229 s (load average 40 to 56) only because the solver
       skips its per-step check that the assumptions can still be met
       (``--nopresat``). With that check, depth 15 took 449 s with bitwuzla
       (load average falling from 24 to 8), 447 s with boolector (40 to 24)
       and 1051 s with yices (31 to 60). Should a change to ``lk_sb`` or the
       harness make the assumptions contradict each other, the proof would
       pass without checking anything, so a run with the check is due after
       every such change. After the drain choice change of this release it
       passed with the check in 149 s with bitwuzla. ABC's bmc3 could not be
       run, because the model that the proof tool writes for ABC keeps
       undefined constants after its memory mapping. Tying off the store and
       line data changes nothing, because the tool already drops them as they
       lie outside the property's cone. At depth 15 the proof finds a drain
       select that ignores the epoch (at cycle 13).
   * - Replay progress proof
     - ``f_replay_progress`` reads ``lk_rpl`` with the formal tool's own
       Verilog reader rather than the SystemVerilog one (``read_slang``), which
       elaborates ``lk_rpl_entries`` with conflicting drivers. The loop
       variables shared by several always blocks and the static variables of
       its event and ROB age functions become latches that, once flattened,
       also drive ``entry_rob`` and ``ins_reason_s4``. The proof is bounded at
       depth 7, where the re-issue bound one cycle shorter already fails. It
       needs depth 11 to fill the queue and reuse an entry (test plan, section
       Formal properties), but no run got there. The ABC PDR engine stopped
       after 25 minutes in frame 5 (load average 50 to 80), ABC's bmc3 spent 16
       minutes in step 6, and the SMT solver was still in step 8 when it
       stopped at 30 minutes, after 25 minutes on that step (load average 8 to
       34). k-induction at depth 7 without invariants fails its induction step
       (164 s). Later runs at depth 11 with boolector, and with yices on
       unrolled functions (``--unroll``), each spent 11 to 12 minutes in step 7
       before we stopped them (load average 24 to 60). Without the per-step
       check of the assumptions (``--nopresat``), which brings the store buffer
       proof under four minutes, bitwuzla was still in step 8 and boolector in
       step 7 when we stopped them after 11 minutes (load average 16 to 49).
       Tying off the address and data inputs cannot help, because the tool
       already drops the entry fields outside the property's cone before the
       solver sees them, and every state bit of the harness feeds an
       assumption or the bound. No invariants for the queue have been written
       yet, so the bound stays at 7, where at most 12 loads have been
       inserted. A full queue and the reuse of an entry are not covered by the
       proof.
   * - Mutant waivers
     - Both waivers of the mutant table are used (m02, m06), so every later
       survivor needs a test or an equivalence proof.
   * - L1 snoops and fill installs
     - The snoop engine and the fill installer each hold two lines. A fill
       install that must evict still waits while the probe queue has no room
       for its line event, as the event rule requires.
   * - Protocol model run time
     - ``make model`` allows each model five minutes. With the machine lightly
       loaded, ``lsu_pipe.m`` (1,058,084 states) finished in 154 s, with no
       error and liveness proved. Since its writeback buffer limit,
       ``l1_mesi.m`` has 3,494,648 states and finished in 86 s at a load
       average of about 20 on 8 cores, in the same run in which
       ``lsu_pipe.m`` took 296 s at a load average of about 25. The margin
       of ``lsu_pipe.m`` therefore depends on the machine.
   * - Split load arbitration
     - The upper half of a split load goes ahead of a woken replay, because the
       two halves must take consecutive slots of one pipe. The replay goes in the
       next slot, still ahead of core issue.
   * - ``top_isolation_s3``
     - With thread 1 running a stream of 75 % stores on L1 hits (``+STORE_SHARE=75``),
       thread 0 keeps 51.8 % of its solo throughput (2.886 and 1.495 ops per
       cycle, solo and shared, in ``make perf``), against the 85 % that the
       isolation runs are held to.
       Thread 0's solo stream already completes 0.98 stores per cycle, and both
       threads together complete 1.0 store per cycle in the shared window, the
       limit of the one store-kind alloc lane and the one store-address pipe that
       they share. Every store of thread 1 is therefore taken from thread 0.
       Meeting the figure would need more store bandwidth or a priority between
       the threads, which the specification does not give.
   * - ``top_filter_s2187``
     - With 256 filter counters (``-GFLT_COUNTERS=256``) and 36 loads resident,
       5.53 % of the filter probes searched needlessly, against the 4 % target,
       and 7.75 % on seed 2405. For random lines at that occupancy the testbench's
       estimate, from the counters and hashes of the filter, is 6.03 %, so a
       filter of this size is not expected to meet it. The same measurement gave
       0.07 % at 2048 counters (seed 2191) and 1.11 % to 2.02 % at the default 512
       (seeds 2236 to 2239). The requirement's 4 % is for the 512-counter
       filter of the default build, so this is not a miss of the target. The
       measurement holds every size to 4 %, and the run stays listed.
   * - ``f_lq_conserved`` is bounded
     - The LQ conservation proof is a bounded proof of depth 4, which checks
       the first three cycles after reset, before a committed entry is
       allocated again. Filling the queue and wrapping a ring needs depth 6
       (see the test plan), but the check of cycle 4 alone took about 15 CPU
       minutes, against 58 CPU seconds for all of depth 4. The harness
       carries the invariants for induction and the base case passes, but the
       induction step at depth 1 stayed undecided. Yices and the PDR engine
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
   * - Formal proofs and the allocation unit
     - ``f_alloc_entries`` proves the allocation unit alone by k-induction,
       with no bound: free vectors, owners and counts agree, no entry is
       handed out twice, and the reservations and caps hold. The conservation
       proofs take the same port rules as assumptions, and the allocation
       proof in turn assumes that a queue frees only entries it holds. The two
       sides are joined by that argument and not by a proof of the cluster,
       because ``lk_alloc`` with ``lk_lq`` or ``lk_sq`` did not get past four
       cycles of bounded proof in several minutes.
   * - Function reading in the formal flow
     - The SystemVerilog reader of the formal flow keeps one copy of a static
       function's locals and arguments for all call sites and shorts them
       together (``lk_lq`` elaborates with conflicting drivers on ``kill_rob``).
       Every proof script that reads a source with a function through that
       reader therefore rewrites each function as automatic in its own copy of
       the sources first. The replay progress proof uses the formal tool's own
       Verilog reader instead.
   * - Layout of units by parts
     - ``lk_dc`` (94,197 cells), ``lk_sb`` (77,465), ``lk_tlb`` (40,836),
       ``lk_dis`` (103,343) and ``lk_lq`` (197,575) are laid out as their part
       tops by ``make pnr``, the filter of ``lk_dis`` at ``FLT_COUNTERS`` =
       256, the LQ's entry-sized parts at ``LQ_ENTRIES`` = 32 and its entry
       array at ``LQ_ENTRIES`` = 8. No layout holds the whole block. The logic
       of each unit top and the wires between its parts are not laid out, and each
       part's ports are timed with the block's port budget of the SDC, which
       is not their real budget.
   * - Reset tree of the whole block
     - Recovery and removal are timed in each unit layout, from the unit's
       ``rst_n`` port with the port budget of the SDC. The block's own reset
       tree, from the synchronizer to the units, is never laid out, so no step
       times it. The unit figures hold only if that tree brings the release to
       every unit between 156 ps and 1,250 ps after the clock edge at both
       corners, and nothing checks that. The reset between the parts of a unit
       laid out by parts is not timed either.
   * - Unit checkers in the gate-level run
     - ``make gls`` keeps only ``lk_sb`` and ``lk_dc`` as modules of their own,
       for the L1 write monitor. The other units are flattened, so their bound
       checkers are left out of the gate-level runs, and the checkers of
       ``lk_sb`` and ``lk_dc`` are not bound there either.
   * - Cover points not hit
     - ``make coverage`` reports ``lk_cov.c_sb_fence_epoch`` as not hit, and we
       hold it to be unreachable. It asks for two store buffer entries of one
       thread from different fence epochs. A FENCE performs only once its
       thread holds no store buffer entry, and by the core's rule for ordered
       ops (``core_commit_ordered`` in the interface specification) no younger
       store commits before the FENCE completes, so the entries of one thread
       always share an epoch. We traced this in the simulator's waveform of
       ``top 2 +TEST=random +FENCES=10 +OPS=300`` as ``make test`` runs it:
       57 fences committed and the epochs took all four values, but in no
       cycle did one thread hold entries of two epochs. That is an argument
       from the specification and one traced run, not a proof. The drain's
       epoch check stays as a guard, as the store buffer note says.
   * - Coverage run set
     - The coverage list holds the RAM wrapper benches, six short top-level
       runs and the case files that the test plan names. Under Verilator
       with the C++ compiled at -O0 a random run with translation, atomics and fences took 49 s of CPU,
       and one with translation, registers and atomics had not finished after
       12 minutes on the shared machine. So the longer random runs, the size
       variants, the trace runs and the measurements are left out, and the
       lines and branches that only they reach are missed. Six short case
       files reach the cover points that the random runs miss, among them the
       superpage hits and a thread's 40 TLB entries. The other unit
       benches are not built under Verilator yet. Several declare class
       handles in loop bodies, which Verilator does not reset on each pass
       (the fault the top-level core model had), and each such place needs a
       look first.
   * - Collisions of the leaving-line and pinned-set cases
     - ``dir_drain_leaving``, ``dir_drain_leaving_snoop``,
       ``dir_fill_pinned_set``, ``dir_fill_pinned_rmw`` and
       ``dir_fill_pinned_locks`` check their outcome by load values (no store
       or AMO result is lost, also once the line is back in the L2), but not
       that the collision they aim at happens. The case language checks an
       L2 request only in an exact cycle, and has no check of PUTM or ACKDATA
       data, of the kind of a snoop answer, of GRANTACK order or of a cover
       point. The collisions are shown by the covers of the L1 service port
       instead. In the coverage runs of the five cases (seed 1, each run
       alone through its rule of
       ``make coverage``, such as
       ``make build/coverage/run/top.1.+TEST-case.+CASE-dir_fill_pinned_rmw.+L2_LAT-40/status``),
       ``lk_cov_svc.c_drain_leaving`` (a drain or atomic lock that hits a way
       marked leaving) counted 7 in ``dir_drain_leaving``, 12 in
       ``dir_drain_leaving_snoop`` and 1 each in ``dir_fill_pinned_set``,
       ``dir_fill_pinned_rmw`` and ``dir_fill_pinned_locks``.
       ``lk_cov_svc.c_fill_pinned_set`` (a victim choice with all four ways
       pinned) counted 2 in ``dir_fill_pinned_set``, 6 in
       ``dir_fill_pinned_rmw`` and 12 in ``dir_fill_pinned_locks``, and
       ``lk_cov_svc.c_fill_lr_pinned`` (the PLRU way passed over for an LR
       hold) counted 1, 4 and 8. The counts are lookups, not rounds, so they
       do not tell which rounds of a sweep collide. A change of the design's
       timing that moves the collisions out of these cases still passes them,
       and fails ``make coverage`` only if no other run of the coverage list
       hits the cover.
       ``dir_fill_pinned_rmw`` pins one way of a set with an AMO's
       read-modify-write lock while an LR hold and two open UPGRADEs pin the
       other three. ``lk_cov_svc.c_fill_pinned_lock`` (a victim choice with
       all four ways pinned and one of them locked) counted 6 in its coverage
       run, so a lock was among the pins at every such choice.
       ``dir_fill_pinned_locks`` puts a store buffer drain's lock in place of
       the AMO's, and then locks all four ways of a set, by drains of both
       threads or by drains of thread 0 and an AMO of thread 1.
       ``c_fill_pinned_lock`` counted 12 in its coverage run, as did
       ``c_fill_pinned_set``, so a lock was among the pins at every such
       choice. ``lk_cov_svc.c_fill_locked_set`` (a victim choice with all
       four ways locked) counted 6 of them. At most one of the four locks can
       be an atomic's, because the store buffer executes one atomic at a time
       over both threads (*Store buffer*, section Atomics).
   * - Held request channel at the top level
     - The L1 needs the L2 to take every request without waiting for a busy
       line (interface specification, section L2 channels). With the former
       hold mode of the L2 model, ``dir_grantack_wb_full`` and the random
       lines of seeds 15 and 17 with the hold, ``+XLAT=2`` and
       ``+EXTRA_PAGES=60`` deadlocked. A fill whose dirty victim waited for a
       writeback buffer sent no GRANTACK, because the buffers' PUTMs sat
       behind the held request. An L2 that holds its request channel for a
       line is not supported. The design change that would lift this is not
       made. It would put PUTMs on a channel that the L2 never holds, and
       never let a fill wait on a way pinned by an UPGRADE that is still
       behind a held request. The L1 protocol model finds the same cycle
       with one writeback buffer, four lines and an L2 that holds its request
       channel (*L1 protocol model*, constant ``L2_TAKES_ALL``). The same
       model shows that the L2 must also answer a stale PUTM at once while its
       line is busy (constant ``STALE_PUTM_AT_ONCE``). The testbench's L2
       model does so, but none of the top-level runs we checked (the
       ``+L2_BUSY`` lines on seeds 4, 15 and 17, and five others) took a
       PUTM into a busy line, so that rule is not exercised at the top level.
   * - Assertions of the top-level checker under Verilator
     - Before the core model's load pick was cleared by hand, Verilator issued
       one load on both pipes, and ``lk_lsu_chk`` caught it. Since then every
       coverage run passes with all assertions on, but only the runs of the
       coverage list have been run under Verilator.
   * - Port checker and ROB ids
     - ``core_rob_window`` bounds the ids of the thread's uncommitted ops and
       of the ops presented, but not ``flush_rob``, and it does not check the
       bound of the Conventions past a committed FENCE, LR, SC or AMO that
       has not completed. ``core_flush_range`` compares a flush with the last
       committed id only while every id allocated since lies in the 127 ids
       after it, so it cannot judge a flush once the core has gone further
       without a commit.
   * - Case file expectations after ROB id reuse
     - An ``expect any`` line of a case file is matched by thread and ROB id,
       and only discarded ops are passed over. Once a thread's ids wrap, a
       later op that reuses the id of a named load is judged against the
       line of the earlier one. The case files with more than 256 ops per
       thread (``dir_split_wait_mshr``, ``dir_split_wait_probe``) name no
       load whose id is reused.
