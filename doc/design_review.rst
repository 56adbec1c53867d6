Design review
=============

The architecture plan was reviewed before any RTL was written, by readers who
had only the requirements and the plan. Each finding below came with a
failing case, and every fix is part of the plan and of the interface
specification. A second reading of the fixed plan found six more cases,
which are settled the same way.

The last column names the tests and runs that cover each case. A name
``dir_x`` is a case file of the top-level testbench, run by ``make test`` as
``top_case_dir_x``. The other names are lines of the test list, except the
pipeline model and the L1 protocol model, which run under ``make model``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 34 8 33 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A store in S2 and a younger load to the same address in stage 2 of the
       other pipe in the same cycle. The SQ took the PA at the end of S3, so
       the load's stage 3 missed the store, and the S4 CAM ran before the
       load's executed bit was set. The load kept stale data.
     - high
     - The SQ takes the PA at the end of S2, and the race rules are
       restated for that.
     - ``fwd_directed`` unit test, ``dir_sta_ld_race`` at offset 0,
       ``dir_sta_ld_race_offsets`` at offsets -3 to +3,
       ``dir_sta_ld_race_bytes`` for disjoint bytes and each half of a split
       store, pipeline model
   * - R2
     - A line search judged at search time. A younger load read 0, a
       sibling drain wrote 1 while the probe waited, the older load then read
       1, and the search found no unperformed older load. The same delay let
       a fence complete first, so the fenced store-buffering test gave 0/0.
     - high
     - The probe entry captures, in the event cycle, the loads that had read
       their data, those not yet performed and those ordered by a fence.
     - ``lq`` unit test with the snapshot cases at the LQ ports,
       ``dir_probe_commit_backward``, ``dir_probe_stage2``,
       ``dir_line_snapshot`` (both cases with the probe queue held busy),
       pipeline model
   * - R3
     - Split accesses lost their second half: a page-crossing load put only
       its first line in the filter, a page-crossing store could not name its
       second frame, and the first half's executed bit waited for the second
       half.
     - high
     - LQ and SQ entries keep the second half's line and mask, both lines go
       into the filter, and each half has its own executed bit.
     - ``fwd_directed``, ``sq`` and ``sb`` unit tests,
       ``dir_page_cross_fwd``, ``dir_page_cross_store``,
       ``dir_split_between_halves``
   * - R4
     - A fill evicted a line that had an UPGRADE pending. The L2 still
       counted a sharer and answered UPGRADEACK without data, so the drain
       wrote the wrong line or waited for ever.
     - high
     - Ways with a pending UPGRADE, an LR hold or a read-modify-write lock
       are never victims. The protocol model includes local evictions.
     - L1 protocol model, ``dc`` unit test, ``dir_fill_pinned_set``
   * - R5
     - The isolation budget counted two load slots per miss where the rules
       gave three, leaving thread 0 about 80 % of its solo rate, and fill
       waiters took the replay entries that thread 0 needed.
     - medium
     - Issue is held at the MSHR quota while the sibling is active, a thread
       holds at most 8 replay entries, and fill waiters park in the LQ. The
       margin stays thin (87 % predicted against 85 %).
     - ``top_isolation`` under ``make perf``, which fails below 85 %
   * - R6
     - Twelve younger loads waiting for a store's data filled the thread's
       replay entries, the issue ready dropped, and the load producing that
       data could never issue.
     - high
     - Waits on store data, partial overlap and atomics hold at most 4 of a
       thread's replay entries. Further ones park in the LQ.
     - ``rpl`` unit test and ``dir_replay_credit``, each at LQ 32 and at
       the default size
   * - R7
     - A fence committed at once, so a younger load could commit and escape a
       later snoop. Alloc carried no aq bit, so loads after an acquire AMO
       were never watched.
     - high
     - A fence completes on the ordered completion port once older stores
       have drained, and the core retires it only then. Alloc carries aq and
       rl, and an acquire orders younger loads until it completes.
     - ``dir_fence_litmus`` with a sibling writer and an outside writer,
       ``dir_acquire_amo``
   * - R8
     - A walk that read an old PTE returned after SFENCE.VMA and installed
       the revoked translation. A held fault outlived the fence, and a late
       walk after an ASID switch installed the old process's mapping.
     - high
     - A translation generation per thread, advanced by SFENCE.VMA and by
       any change of satp or privilege. Stale walks install and raise
       nothing, and their waiters walk again.
     - ``tlb_directed`` and ``tlb_ref`` unit tests, ``dir_sfence_walk``
   * - R9
     - A load forwarded from a store in SQ entry 3, that store committed and
       entry 3 went to a younger store, then an older store resolved onto the
       load. The CAM took the load as forwarded from a younger store and
       raised no violation.
     - high
     - Forwarded-from names the store by ROB id, never by SQ index.
     - ``lq`` unit test, ``dir_fwd_reuse`` at the default size and at
       SQ 24
   * - R10
     - Three allocation lanes of at most 2 loads and 1 store pack two
       random streams at 1.80 loads and 0.88 stores per cycle, below the
       targets.
     - high
     - Four alloc and commit lanes of at most 3 loads and 1 store-kind op,
       and an SSIT that serves four lookups per cycle.
     - ``top_perf`` under ``make perf``, ``dir_alloc_lanes``
   * - R11
     - The filter update after the TLB in stage 2 needs about 3.5 ns against
       the 3.125 ns cycle.
     - high
     - Hash and update from the registered PA in stage 3. The race rules
       still hold, because a store resolving at the end of cycle t probes in
       t+1.
     - timing of the whole block under ``make synth`` (the filter path
       meets the clock, and the end points that miss are in the L1 service
       state and the replay queue, see the known issues), pipeline model

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 34 8 33 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A store drained into a line while an eviction or a dirty snoop was
       copying it out. The copy takes several cycles, so the store landed
       after the words it changed had been read, and was lost.
     - high
     - The L1 marks the line leaving before the first copy read, and drains
       and atomics treat a leaving line as not owned.
     - L1 protocol model, ``sb`` and ``dc`` unit tests (the ``dc`` test
       places the drain at 16 offsets around each copy, for both snoop
       kinds), ``dir_drain_leaving``, ``dir_drain_leaving_snoop``
   * - S2
     - A load in stage 2 while an older store was in S2 did not see the
       store, whose PA arrived at the end of that cycle, and its own filter
       insert came too late for the store's probe.
     - high
     - The SQ takes the page offset and mask at the end of S1 and the PA at
       the end of S2. Stage 2 selects by offset, stage 3 compares the PA and
       ignores a pending one.
     - ``fwd_directed`` unit test, ``dir_sta_ld_race`` at offset 0,
       pipeline model
   * - S3
     - A load that forwarded from the store buffer recorded the store's ROB
       id, which had left the 128-op window and could be reused, so a later
       age compare was wrong.
     - high
     - Such a load records a store-buffer flag and counts as having
       forwarded from a store older than every store in the SQ.
     - ``lq`` unit test with flagged loads in the store CAM, ``sq`` and
       ``fwd_ref`` with committed stores whose ROB id was reused,
       ``dir_fwd_sb_age``, pipeline model
   * - S4
     - A line search queued behind others reported its violation after the
       core had committed the stale load.
     - high
     - A load to a line with a pending search of its thread replays with
       reason PROBE until the search has ended, and fence and acquire
       completions wait for the thread's pending searches. Only an older
       load on the same line makes a load stale, so a load held back on
       another line cannot let the stale one commit.
     - ``lq`` unit test with both cases at the LQ ports,
       ``dir_probe_commit``, ``dir_probe_other_line``, pipeline model
   * - S5
     - A core spinning on LR restarted the LR hold on every pass, and a
       snoop to the line waited for ever.
     - high
     - A repeated LR never restarts a running hold, and a snoop waiting at
       its expiry is answered before any new LR to the line.
     - L1 protocol model, ``sb`` and ``dc`` unit tests,
       ``dir_lr_spin_snoop``
   * - S6
     - The asynchronous reset was released straight into the flops, so its
       release could violate recovery time.
     - medium
     - A two-flop synchronizer at the top with asynchronous assertion and
       release two edges after ``rst_n`` rises. Every flop uses its output.
     - ``reset_sync`` unit test, ``top_reset``, ``dir_reset``, recovery and
       removal in every unit layout (``make pnr``)
