Test plan
=========

We test the LSU at three levels. Unit testbenches cover the units whose
rules are hardest to reach from the ports. The top-level testbench drives
``lk_lsu`` through its ports only, with a core model, an L2 model and a walker
model, and checks every load value against a transaction-level RVWMO model
written from the interface specification. Formal proofs and two protocol
models cover what simulation reaches least easily. Expected values always
come from a reference model or an independent instruction-set simulator,
never from the design.

Every test, proof and cover point below is in the repository and runs under
the make target given for it. Runs are listed in ``dv/unit/tests.list`` with
their seeds and size variants, and ``make test`` runs them all with
assertions on. A run passes only if the simulator exits with 0, the log
ends its checks with ``TEST PASSED`` and holds no error line, and it ends
within the flow's time limit. A failing test is listed in the known issues.

Unit tests
----------

============== ============================================================
Test           Checks
============== ============================================================
alloc          indices, readies, counts, caps and reservations against a
               reference model, at the default sizes, LQ 32 and 96, SQ 24
               and 64, and LQ 8 with SQ 6
ram_sp         single-port RAM wrapper and macro model at every shape the
               design uses
ram_1r1w       1R1W RAM wrapper and macro model at every shape the design
               uses
reset_sync     assertion, release two edges after ``rst_n`` rises
h3_hash        hash table at 256, 512 and 2048 counters
regs           register block fields, reset values, counters
lq             rings, age matrix, store CAM, line CAM against snapshots,
               the forwarded-from reuse case (R9), flush of one thread,
               removal walk, and all eight snapshot slots held at once
               for both threads, each searched and compared with the
               load it must name
sq             S1 and S2 writes, misses and faults, re-issue after a walk,
               store data, commit, release order, flush, at 56, 24, 64 and
               6 entries
fwd_ref        the forwarding reference model itself
fwd_directed   forwarding select, extraction and sign extension, partial
               cover, missing data, atomics, store buffer fallback, a
               page-crossing load forwarded on one half, store S2 from
               three cycles before to three after the load's stage 2
sb             write combining, drain order by fence epoch, sub-word
               read-modify-write, leaving lines, ordered completions, LR/SC
               reservation and hold, AMO results
tlb_ref        random lookups, walks, SFENCE.VMA and generations against a
               TLB reference model
tlb_directed   every page size and permission rule, access faults, stale
               walks after SFENCE.VMA, ASID and privilege changes (R8),
               held faults, the 40-entry limit
rpl            each replay reason and its wake, caps and the wait limit
               (R6), oldest-first re-issue, core flush and violation in one
               cycle, reset in mid-traffic
agu            splits and page crossings, sign extension, writeback cycle,
               arbitration, readies under credit and MSHR-quota pressure,
               kills, exceptions and tval per half, against models of the
               TLB, L1 load port, forwarding and replay queue
dis            filter counts, saturation and drain, probe queue, snapshot
               capture, needless-search count
dis_hold       a store buffer write's probe queue entry held until the write
               is reported complete, loads of the line replaying PROBE until
               then, and no end on a report of another line or thread
dc             independent class-based bench: both load ports, the drain
               port and the L2 channels against an L2 directory model with
               snoops and outside writes, every byte checked against a
               memory model, pinned ways (R4), leaving lines (S1), LR spin
               (S5), GRANTACK channel, reset in mid-traffic, and every
               victim of 160 random rounds on one set against its own PLRU
               model (hits on one or both pipes, fills by loads and stores,
               invalid ways after SNPINV, the PLRU way held by an LR hold or
               a drain lock)
dc_smoke       directed miss, hit, dirty eviction and snoop
mdp            predictions checked every cycle against a reference model,
               training, flush of one thread, same-cycle same-set lanes,
               the SSIT sweep after reset
lsu_smoke      bring-up of the wired top with a simple L2 responder: misses,
               hits, forwarding, drains, splits, flushes, counters
============== ============================================================

The MDP has its own test (``mdp``) against a reference model, and its
training is exercised at the top by every violation. ``top_mdp_train`` runs
a store-load pair that must violate once and then be predicted in every
later iteration, and never be predicted with the predictor off. With
``+SIBLING=1`` thread 1 then runs the same pair from the same PCs, and its
first iteration must not be predicted from thread 0's training, because the
SSIT and LFST are tagged by thread.

Top-level testbench
-------------------

The testbench (dv/top) contains:

- a core model that allocates in program order over the four lanes, issues
  out of order with random delays, honours or ignores the dependence
  prediction by a knob, commits in order, and flushes,
- an L2 model (20 cycles, 40 for the isolation run) acting as the directory
  for other cores, with snoops and outside writes, and a walker model over
  page tables in its memory image,
- a scoreboard holding the RVWMO model, fed with each thread's program
  order, the L1 writes seen by a monitor bound to the L1 write port, and the
  L2 model's outside writes,
- the port checker (``lk_lsu_chk``) with every check of the interface
  specification, and the units' bound checkers.

Transactions use the language of the interface specification and can be
read from files in ``dv/tests/cases/``, so a directed test is a case file
plus the generic testbench. A case file holds one transaction per line, led
by the cycle in which the testbench drives it. An ``expect`` line with a cycle
is checked in that cycle, and one led by ``any`` or ``none`` over the whole
run. An ``expect`` line without either is a note for the reader and is not
checked. Every case is also judged by the reference model and the checkers,
and runs once as written. A case file can also reset the block (``reset
cycles=N``, with ``rst_n`` low from its own cycle) and check ``alloc_ready``
of a thread in one cycle (``expect C ready t0 low``). With
``+VIOL_TRANSFERS=1`` the core model keeps driving a thread in the cycle of
its own violation, and in a random run it also flushes the thread in that
cycle in ``+VIOL_FLUSH`` percent of them (50 by default), from an op older
than the violating load, from the load itself or from a younger op. The
testbench counts these cycles and fails a run with the knob that has none.
With ``+FIRST_PORTS=7`` the core model offers an SFENCE.VMA, a register read
and a snoop in the first cycle after every reset.

A case line ``l2 race pa=PA data=D`` makes the L2 model hold the first
UPGRADE of that line. It first sends a SNPINV of the line, which writes D at
PA for another core (without ``data=`` it only invalidates), and answers the
UPGRADE with DATA granting M once the snoop is answered. The case fails
unless the L2 model recorded that the L1 took the snoop while the UPGRADE was
open, answered it with ACK, and got the DATA after that.

The L2 model serves one round per line, and a round of another core holds
its line until that core's GRANTACK. With ``+L2_BUSY=P``, P percent of the
snoops and outside writes of the model are such rounds, whose GRANTACK comes
4 to ``L2_LAT`` cycles after the snoop answer. Half of these rounds also wait
for the same core's request of a line that the L1 has just been granted, as
a fill of that core would wait for a way pinned by its own open UPGRADE. A
request of the L1 for a line in such a round is taken at once and answered
after the round has ended, except a PUTM that a snoop overtook, which is
answered at once. A run with the knob fails if no request was taken
in a round. Because the core can go on completing other ops while a line
waits, the L2 model also fails and ends a run in which a grant waits longer
than the core model's watchdog (5,000 cycles, ``+WATCHDOG``) for its
GRANTACK.

The L2 model never holds ``l2_req_ready`` low for a line. Its random stalls
(``+L2_STALL``) end after at most 32 cycles in a row, and the model fails a
run in which it sees the ready low for longer.

A case line ``l2 busy pa=B data=D until=A until_data=E`` opens such a round
on line B at its cycle, which writes D at B for another core (without
``data=`` it only invalidates). The round ends only after the L1's GRANTACK
of A, because its GRANTACK waits until that core has written E at A, which
it asks for once the L1 has been granted A. The case fails unless the L2
model recorded that the L1's request for B was taken in the round before the
GRANTACK of A, and answered after that GRANTACK and the end of the round.
With ``putms=N`` it also fails unless at least N PUTMs were taken while the
request for B waited.

In ``dv/unit/tests.list`` a directed test ``dir_x`` is the line
``top 1 +TEST=case +CASE=dir_x`` (``top_case_dir_x`` in reports and in the
known issues). The random, trace and reset runs are ``top_random``,
``top_trace`` and ``top_reset``, and the measurements ``top_perf``,
``top_isolation`` and ``top_filter``. Besides the cases in the tables below,
the case files ``dir_sta_ld_race_offsets`` (R1 at every offset) and
``dir_alloc_lanes`` (R10, three loads and a store over both threads in each
of ten cycles) are run the same way.

Directed tests
--------------

The corner cases of the requirements:

===================== ============================================================
Test                  Case
===================== ============================================================
dir_sta_ld_race       a store resolves while a younger load to the same bytes is
                      in stage 2 of the other pipe, and the load forwards
                      (offset 0, R1, S2). ``dir_sta_ld_race_offsets`` runs load
                      offsets -3 to +3 from the store's S2 on one doubleword,
                      with a violation exactly three cycles after S2 for offsets
                      -1 and below and forwarding for 0 and above
dir_sta_ld_race_bytes a load on bytes of the line that the store does not write,
                      at offsets -3, -1, 0 and +2, hits with the L1 value and is
                      not named. A load on one half of a split store alone, at
                      offsets -2 to +1 from the upper half's S2 and -1 and 0 from
                      the lower half's, is named three cycles after that half's
                      S2 for -1 and below and forwards that half's bytes for 0
                      and above (R1)
dir_flt_saturate      a counter passes 7, every probe then searches, results are
                      unchanged, and the mode ends when the thread's
                      filter-resident loads have left
dir_page_cross_fwd    a page-crossing load with one half forwarded from the SQ or
                      store buffer and the other from the L1, both ways round (R3)
dir_lr_sibling        the sibling's store to a reserved line makes the SC fail. A
                      sibling store to another line and the thread's own store to
                      the line leave it
dir_flush_on_fill     a flush lands on a missing load at fill return offsets -2 to
                      +2, and its LQ entry is reused at once
===================== ============================================================

The design review findings and the second reading:

======================== ============================================================
Test                     Case
======================== ============================================================
dir_line_snapshot        both R2 cases with the probe queue held busy by snoops of
                         three other lines, and a sibling drain that writes every
                         word of a line while loads hold bank 7, so that a younger
                         load issued after the search replays PROBE until the
                         whole write is reported
dir_page_cross_store     a page-crossing store drains to two frames (R3)
dir_split_between_halves a store resolves between the halves of a split load (R3)
dir_fill_pinned_set      a fill into a set whose four ways all wait for an UPGRADE,
                         with the L2 at 40 cycles, and an outside write of the
                         filled line queued behind its GRANTACK. Loads read the four
                         stores, also from the L2 after SNPINV, and the outside
                         write after a miss. Then a fill into a set whose PLRU
                         victim is held by an LR takes another way, and the SC
                         succeeds (R4)
dir_fill_pinned_rmw      a fill into a set whose ways are held by an LR, two open
                         UPGRADEs and the lock of an AMO, with the L2 at 40 cycles.
                         Over six attempts the fill's DATA comes three cycles earlier
                         each time, from after the AMO's lock, over it, to before it,
                         where the fill evicts the AMO's dirty line and the AMO finds
                         it leaving (R4, S1). Loads read the AMO sums and the stored
                         values, also from the L2 after SNPINV
dir_fill_pinned_locks    as ``dir_fill_pinned_rmw``, with the AMO replaced by a store
                         buffer drain into a dirty line. Over nine attempts the
                         drain commits a cycle later each time, from before the
                         victim choice, over it, to after it, where the fill evicts
                         the line and the drain finds it leaving. Then fills into
                         sets whose four ways are all locked, by drains of both
                         threads or by drains of thread 0 and an AMO of thread 1,
                         while loads of the same row hold back the writes (R4, S1).
                         Loads read the stored values and AMO sums, also from the L2
                         after SNPINV
dir_replay_credit        the R6 sequence at LQ 32 and the default
dir_fence_litmus         fenced store buffering with a sibling writer, first with one
                         side's store written long before the other's and then with
                         both in two cycles, and with an outside writer before and after
                         the FENCE performs (R7)
dir_acquire_amo          loads after ``amoswap.w.aq`` that ran ahead, named by a sibling
                         or an outside write before the AMO executes, and not named
                         without aq or once the AMO has completed (R7)
dir_sfence_walk          walker response delayed past SFENCE.VMA of each form and
                         past a change of SUM and of satp, with the page remapped
                         during the walk, so that only a second walk gives the
                         expected frame (R8)
dir_sfence_other         the sibling's SFENCE.VMA leaves the thread's open walk and
                         its entries alone
dir_sfence_global        the entries each SFENCE.VMA form removes, global pages kept
                         by an ASID fence with or without a VA
dir_fwd_reuse            the R9 sequence at SQ 24 and the default
dir_drain_leaving        the drain of a store into a dirty line that a fill evicts,
                         moved one cycle per round over 29 rounds, from a write
                         before the victim copy to a line already gone. The load
                         after it, and a load from the L2 after SNPINV, read the
                         store (S1)
dir_fwd_sb_age           a load forwarded from the store buffer, the window moves
                         past 128 ids, an older store resolves (S3). A committed
                         store in the SQ whose ROB id the core has reused is in the
                         ``sq`` and ``fwd_ref`` unit tests
dir_probe_commit         a delayed line search with an older same-line load replaying
                         PROBE (S4)
dir_lr_spin_snoop        the core spins on LR and the snoop is answered within 64
                         cycles of the first hold (S5)
dir_reset                reset alone, and in mid-traffic with the LQ, SQ, store buffer,
                         replay and probe queues, MSHRs, a writeback buffer, an open walk
                         and an LR hold busy. The first cycle after each reset carries all
                         four alloc lanes, a snoop, an SFENCE.VMA and a register read, and
                         the next one the issue ports. The L1 and TLB miss again, a lost
                         committed store reads the old value, an SC finds no reservation
                         and a snoop of the held line is answered at once (S6)
======================== ============================================================

Line searches against loads that replay in the event cycle, and ordered
completions under a stream of line events:

================= ============================================================
Test              Case
================= ============================================================
dir_snap_bank     an older load in stage 4 of a bank conflict replay when a
                  sibling write lands, after a younger same-address load has
                  read the old value. The search must name the younger load
dir_snap_partial  the same with the older load replaying PARTIAL behind an
                  older byte store of its thread
dir_snap_miss     the same with the older load split across two lines, its
                  upper half on the written line and its lower half missing
dir_fence_stream  a FENCE completes within the bound while the sibling writes
                  into one of 16 lines every cycle
dir_fence_acquire the same for an AMO with aq
================= ============================================================

The bound on ordered completions (``+FENCE_BOUND=1``) is checked by the
reference model from the cycle a FENCE has its older stores written, or an
LR, SC or AMO with aq has executed. It is derived in ``lk_rvwmo.svh`` from
the probe queue depth and three cycles per search, which gives 27 cycles at
``LK_PROBE_QUEUE`` 8.

The remaining cases of the interface specification:

===================== ============================================================
Test                  Case
===================== ============================================================
dir_bank              two loads in one bank on the same row (also two lines of one set)
                      and on different rows, a split load's upper half against the
                      other pipe with the split in either pipe, and a store buffer write
                      that takes its bank after waiting 8 cycles, replaying both loads
dir_fwd_rules         partial and data-less older stores, the youngest store deciding
                      over an older one, sub-word extraction, an AMO in the SQ, a fence
                      in the SQ, the sibling's store and a younger store ignored, store
                      buffer forwarding, partial overlap and an AMO in the store buffer,
                      store data in the load's stage 2, 3 or 4
dir_flush_rules       commit and flush of different threads in one cycle, a core
                      flush in the cycle of a violation with an older, equal and
                      younger ROB id, a flush of the other thread in that cycle,
                      transfers in the violation cycle, a flush before the store's
                      check, responses in the cycle of their flush, and violations of
                      both threads from one snoop
dir_alloc_limits      cap, full SQ, miss cap, the reservation held against a sibling
                      that has used the shared pool, and the ready after a flush
dir_snoop             a snoop meets an UPGRADE in flight, a writeback buffer, a
                      read-modify-write and an LR hold. Both snoop kinds on every
                      line state. A second snoop taken behind the one held by the
                      LR hold is answered after it
dir_atomics           LR, SC and every AMO operation at both sizes, aq and rl, SC without
                      a reservation and to another line
dir_sc_no_reservation an SC without an LR, a second SC after a successful one and an SC
                      to another line fail, the last clearing the reservation. An SC of
                      thread 1 fails on the line thread 0 has reserved and leaves that
                      reservation
dir_lr_snoop_inv      a SNPINV of a reserved line makes the next SC fail, and a
                      SNPSHARED leaves the reservation
dir_flush_rob_reuse   a flush of two hit loads 131 and 132 ids past a committed store
                      that still waits for its line (``+L2_LAT=100``). Only the younger
                      load is discarded, the older reads its value and the store is
                      written
dir_lr_hold_sc        an SC committed in the cycle after its LR's ordered completion,
                      with a SNPINV of the line 0 to 10 cycles after that completion
                      and right after the GRANTACK of the LR's GETM. The SC succeeds
                      inside the hold, and a load after the snoop misses and reads
                      the SC's data from the L2
dir_lr_outside_write  an outside write of a reserved line makes the next SC fail, and one
                      to another line leaves the reservation
dir_rpl_mshr          the MSHR quota of a thread, 12 with its sibling idle and 6 once
                      the sibling allocates. The first pass of every miss, MISS
                      within the quota and MSHR past it, and the woken load's data
dir_rpl_idle_sibling  a thread that commits its last load and allocates again 1 to 4
                      cycles later, while its sibling holds 14 replay entries of TLB
                      misses, and then two loads of each thread that miss the TLB.
                      The readies hold back the loads that the replay queue has no
                      room for, and every load ends with its data. Each thread takes
                      both pipes in its cycle, and ``dir_rpl_idle_sibling_mixed``
                      shares the pipes between them. Both run at the default sizes
                      and at LQ 32 / SQ 24 with ``+WATCHDOG=200``
dir_sb_thread_cap     a thread at its 12 store buffer entries with 16 stores waiting
                      for ownership (``+L2_LAT=100``), while a later store of its
                      sibling is written at once, which a load reads in a given cycle
dir_sb_turns          a thread's 12 store buffer writes ready to go and a later
                      store of its sibling, which the drain writes in its turn before
                      them, as a load in a given cycle reads
dir_sb_combine        eight stores to the doublewords of one line that is not owned,
                      combined in one store buffer entry, as the sibling's filter
                      probe count and the thread's store count read from the
                      registers show
dir_tlb_asid          one page mapped to two frames under two ASIDs of a thread. After
                      each satp change the first pass hits only the entry of the
                      current ASID, and the entry of the other ASID is kept
===================== ============================================================

Split loads whose wake-up event falls in one of their own passes. Each case
sweeps the load's issue cycle, and a split load is run beside an unsplit one at
the same spacings. The fill and walk cases run on pipe 1 and then pipe 0, at
the default sizes and at LQ 32 / SQ 24, with ``+WATCHDOG=200`` so that a load
left waiting stops the run. In the other cases a row whose load has not
committed within its bound is flushed, so that it fails on its missing final
writeback. ``scripts/gen_split_wait_cases.py`` writes those five files, and
``scripts/gen_sweep_cases.py`` writes the four ``dir_split_wake_*`` files,
``dir_lr_hold_sc`` and the two ``dir_rpl_idle_sibling`` files.

============================ ===================================================
Test                         Case
============================ ===================================================
dir_split_wake_fill          a split load across lines X and X+1, both missing,
                             with its lower half in stage 3 from 8 cycles before
                             to 4 cycles after the cycle in which the fill of X
                             completes, while the sibling's hits hold the
                             fill's last bank. It must be woken and end with
                             its data
dir_split_wake_fill_unsplit  the same with an unsplit load of the lower half's
                             doubleword
dir_split_wake_walk          a split load in a page that an older load is
                             walking, issued from 8 cycles before to 4 cycles
                             after the walk's answer. It must run again and end
                             with its data
dir_split_wake_walk_unsplit  the same with an unsplit load
dir_split_wait_stdata        a split load whose lower half, upper half or both
                             halves wait for an older store's data, with the
                             std from six cycles before the issue to six after,
                             so that it lands in stage 3 and 4 of the waiting
                             half. The first pass is checked in its cycle, and
                             the final forward and value
dir_split_wait_partial       the same for a byte store over part of a
                             line-crossing load, with its write into the L1
                             placed on the measured drain latency. A write due
                             in the waiting half's stage 3 lands in its stage 4
dir_split_wait_atomic        the same for an amoadd.w over the lower or upper
                             half, with the AMO's old value checked too
dir_split_wait_probe         the same for a PROBE replay behind the search of a
                             sibling store buffer write, with an older load of
                             the line keeping it in the filter, and no violation
dir_split_wait_mshr          the same for a half that misses while its thread
                             holds its six MSHRs, with the fill that frees one
                             from nineteen to seven cycles before the issue, and
                             at four after it for the first pass
============================ ===================================================

The exception paths of the TLB, each cause and tval worked out by hand from the
exception table and its priority rules:

==================== =========================================================
Test                 Case
==================== =========================================================
dir_xcpt_perm        causes 13 and 15 from A clear, W clear and D clear, on a
                     walk and on a TLB hit in the first pass
dir_xcpt_access      causes 5 and 7 from a walker access fault and a PPN
                     above the PA, 13 and 15 from a walker page fault, under
                     Sv48
dir_xcpt_atomic      every cause of LR, SC and AMO on the store complete, and
                     a misaligned op over a page fault and over W clear
dir_xcpt_priv        U page from S with and without SUM, S page from U, MXR
                     with execute-only S and U pages
dir_xcpt_leaf        2 MiB and 1 GiB leaves with a misaligned PPN, reserved
                     PTE bits and W without R, checked by the LSU. A PPN
                     above the PA against a failed permission check
dir_xcpt_canonical   non-canonical VAs under Sv39 and Sv48 that alias mapped
                     pages, and VA[40] set without translation
dir_xcpt_split       plain splits without a fault, tval of a faulting lower
                     or upper half, both halves faulting with either cause
                     first, split stores on TLB hits
dir_page_cross_fault a page-crossing load whose other page faults, with the
                     lower or upper half forwarded from an older store
dir_page_cross_walk  a page-crossing load whose other page walks while the
                     first half hits or forwards
dir_fault_held       a walker fault held for two loads and a store that shared
                     the walk and for later ops of the page, not for the
                     sibling, and dropped by an SFENCE.VMA and by a level
                     change, after which a new walk decides
dir_walk_flushed     walks answered after their loads were flushed, one with a
                     leaf and one with a fault, while a load of another page
                     waits behind them
==================== =========================================================

Each counterexample of the protocol models is a case file in
``dv/tests/cases/``, replayed by the directed test of the same name:
``dir_drain_leaving``, ``dir_drain_leaving_snoop``, ``dir_fill_pinned_set``,
``dir_fwd_sb_age``, ``dir_lr_spin_snoop``,
``dir_probe_commit``, ``dir_probe_commit_backward``,
``dir_probe_forward_event``, ``dir_probe_other_line``, ``dir_probe_stage2`` and
``dir_sta_ld_race``. The multi-word write case is the first part of
``dir_line_snapshot`` and the snoop overlap case the LR hold part of
``dir_snoop``. The GRANTACK case is ``dir_grantack_channel``, where the L1
requests a line whose other core waits for the L1's GRANTACK of another
line.

Those of these tests not listed above:

========================= ====================================================
Test                      Case
========================= ====================================================
dir_drain_leaving_snoop   the drain of a store into an M line that the L2
                          snoops, moved one cycle per round over 25 rounds of
                          each snoop kind, from a write before the snoop to one
                          after the copy. The load after it, and a load from
                          the L2 after SNPINV, read the store (S1)
dir_grantack_channel      two GETS open at once, the first one's GRANTACK due
                          while the second is open, and each load reads its
                          own line. Then the GETS of B is taken while another
                          core keeps B until it has been served A
                          (``l2 busy``), and only the L1's GRANTACK of A can
                          end the wait. Loads read the other core's write of
                          B and, after its SNPINV, its write of A
dir_grantack_wb_full      the same wait, with every way of A's set dirty, so
                          that the fills of two stores and of A need dirty
                          victims while the GETS of B waits. At least three
                          PUTMs are taken meanwhile, and loads read every
                          line back
dir_probe_commit_backward a sibling drain between two same-line loads, the
                          older one replaying PROBE (R2, S4)
dir_probe_forward_event   a load that forwards from the SQ in stage 3 in the
                          cycle of a sibling write to its line has read, so
                          the search names no load
dir_probe_other_line      an older load on another line does not make a
                          younger one stale (S4)
dir_probe_stage2          a load in stage 2 at a sibling write counts as not
                          yet read (R2)
========================= ====================================================

Other top-level runs
--------------------

============= ============================================================
Test          Stimulus
============= ============================================================
top_smoke     16 ops per thread, no sharing, short delays
top_random    constrained-random transactions of both threads with every
              kind of op, on fixed seeds at the default sizes, at LQ 32
              with SQ 24 and at LQ 96 with SQ 64. Its lines add the knobs
              below, among them translation under Sv39 and Sv48 with
              superpages, every fault cause, walker faults and
              back-pressure, remaps, SFENCE.VMA and level changes
              (``+XLAT=2``), and requests for lines busy with another
              core (``+L2_BUSY``)
top_reset     the stimulus of ``top_random`` with three resets at random
              points, and an SFENCE.VMA, a register read and a snoop
              offered in the first cycle after each
top_trace     per-thread programs over disjoint data (``trace_chase``,
              ``trace_ring``, ``trace_mix``), compiled with the RISC-V GCC,
              run in user-mode emulation to record their memory streams,
              and replayed out of order with random delays, checked against
              the recorded values
top_mdp_train a store and a younger load to its address, repeated, where
              only the first pass may violate and every later one must be
              predicted, and with the predictor off (``+MDP=0``) every pass
              violates
============= ============================================================

The filter at 256 and 2048 counters is run in the ``dis``, ``regs`` and
``h3_hash`` unit tests. At the top level only one filter measurement runs at
256 counters, and it misses its target (see the known issues).

The knobs of the random runs are plusargs. The defaults of ``top_random``
are given in parentheses.

==================== ============================================================
Knob                 Meaning
==================== ============================================================
``THREADS``          1 for thread 0 alone, 2 for both (2)
``OPS``              ops per thread (2000)
``ATOMICS``          percent of ops that are an AMO or an LR and SC pair (0)
``FENCES``           percent of ops that are FENCEs (0)
``MISALIGN``         percent of accesses crossing 8 bytes (10)
``PAGE_CROSS``       percent of those that cross a page (30)
``SHARED``           percent of accesses to the pool shared with the other
                     thread and the outside cores (20)
``HOT``              percent of accesses to two lines of the shared pool, on
                     their first two doublewords (0)
``REPEAT``           percent of loads that repeat the thread's previous load
                     address (0)
``DELAY``            largest random delay between alloc and issue (8)
``PRED``             0 makes the core model ignore the dependence prediction (1)
``DIS``              0 makes the core model hold each load until older ops of
                     its thread on the line and older acquires have completed,
                     so that no load runs ahead (1)
``FLUSH``            core flushes per thousand cycles (3)
``RESETS``           resets at random points (0)
``L2_LAT``           cycles from request to first DATA beat (20)
``L2_STALL``         percent of cycles with ``l2_req_ready`` low (20)
``SNP_STALL``        percent of cycles with ``snp_rsp_ready`` low (20)
``L2_BUSY``          percent of snoops and outside writes that open a round
                     of another core, in which requests of the L1 for the
                     line wait until its GRANTACK (0)
``SNOOP``            SNPINV and SNPSHARED per thousand cycles (5)
``OUTSIDE``          outside writes per thousand cycles (5)
``REGS``             register block accesses per thousand cycles, among them
                     the predictor enable, forced full search and SSIT clear
                     (0)
``XLAT``             1 translates through fixed page tables, 2 through random
                     Sv39 and Sv48 tables with superpages that change during
                     the run (0)
``XLAT_CHANGES``     per thousand cycles, level changes and remaps made while
                     the thread has no access in flight, with ``XLAT_SATP``
                     and ``XLAT_SFENCE`` for switches between two satp values
                     of the same mappings and for SFENCE.VMA at any time
``XLAT_LIVE``        level changes per thousand cycles made with accesses in
                     flight. Half of them flush the thread's uncommitted ops in
                     the cycle of the change, while its committed stores drain
                     and its walks are open. The others keep translation on,
                     and each half of an access in flight may then take its
                     outcome under the old or the new levels
``EXTRA_PAGES``      percent of accesses to pages outside the pools, to press
                     the TLB (25 under ``+XLAT=2``)
``PTW_STALL``        percent of cycles with the walker request ready low (10)
``PTW_ERR``          percent of walks that end in a walker fault (0)
``PTW_FLUSH``        percent of walks held until their loads have been flushed
                     (0)
``WALK_DELAY``       largest random delay added to each walk (30)
``FENCE_BOUND``      1 checks every FENCE and acquire completion against the
                     bound (0)
==================== ============================================================

The alloc port carries no predecessor or successor set for a FENCE, and
none is needed, because the specification treats every FENCE as rw,rw and a
FENCE shows at the ports only through its ordered completion and the loads
it orders. The random runs with ``+FENCES`` issue FENCEs on both threads.

Measured targets
----------------

Each measurement is a test that fails when its target is missed. ``make
perf`` runs them and prints the measured values.

==================== ======================================================== ============
Test                 Target                                                   Make target
==================== ======================================================== ============
``top_perf``         both threads run random L1 hits without bank conflicts   ``make perf``
                     for 20,000 cycles at 1.85 loads and 0.9 stores per
                     cycle or more. A load accepted in c writes back in c+3,
                     and a dependant issued in c+4 receives the value
``top_isolation``    thread 1 misses on every load at 40-cycle L2 latency,    ``make perf``
                     and thread 0 keeps at least 85 % of its solo
                     throughput, on seeds 1 and 2
``top_isolation``    with ``+STORE_SHARE=75`` on seed 3, thread 1 runs L1      ``make perf``
                     hits of which 75 % are stores, and thread 0 is held to
                     the same 85 % (missed, see the known issues)
``top_filter``       with 36 random-line loads per thread resident, at most   ``make perf``
                     4 % of filter probes trigger a needless search, read
                     from the register block counters. A violation reaches
                     ``viol_valid`` within 3 cycles of the store's address
                     resolving
==================== ======================================================== ============

Formal properties
-----------------

``make formal`` proves these at LQ 8 and SQ 6 with SymbiYosys. Nine of the
15 proofs are unbounded (mode prove) and six are bounded (mode bmc), and the
target prints each proof's mode and depth with its result. Each property is
also written as concurrent SVA in the bound checkers and runs in every
simulation.

===================== ============================================================
Property              Statement
===================== ============================================================
f_alloc_entries       ``lk_alloc`` alone, with free lanes (also past the lane limits),
                      any MSHR counts, resets at any time and frees of held entries
                      only. The free vectors, owner bits and per-thread counts match
                      the entries held as seen at the ports, no entry is handed out
                      while held or twice in a cycle, shared use stays within the
                      pool (reservation 1 LQ and 1 SQ entry per thread at this
                      size), every count stays within its cap, and every group
                      within the cap that its ready was set under. Mode prove
                      (k-induction, depth 2), with the registered picks and the
                      readies as invariants
f_filter_complete     the filter never gives a false negative. Every load that has
                      inserted a line and not left the filter has both of its
                      counters above zero, or its thread is in full-search mode.
                      ``lk_dis_filter`` at 2 counters, one watched half among up to
                      16, through saturation, the sticky mode and its drain. Mode
                      prove, depth 1. The decrement count per counter is assumed
                      equal to the valid removal slots that name it, which the
                      next three proofs give together at 2 counters
f_filter_slots        ``lk_dis_rm_count`` at 2 and at 512 counters, every removal
                      input. Each registered slot count (``rm_slot_count_q``)
                      equals the number of valid slots of the cycle before that
                      name the slot's counter, itself included, counted plainly in
                      the harness, and is zero on an invalid slot. Mode prove
                      (k-induction, depth 1)
f_filter_count        ``lk_dis_filter`` at 2 counters, every removal lane, with slot
                      counts formed plainly in the harness from the same lanes. The
                      decrement of each counter (``dec_sum``) equals the number of
                      valid slots that name it. Mode prove, PDR after the miter is
                      collapsed into BDDs. Not proved at 512 counters (see the
                      known issues)
f_filter_wiring       ``lk_dis`` at 2 and at 512 counters, every input free. Each
                      thread's slot count takes exactly the valid removal lanes of
                      its thread, and its filter sees one cycle later the same
                      lanes (``rm_valid_q`` with ``rm_thread_q``, and ``rm_idx_q``)
                      together with the counts formed from them
                      (``rm_slot_count_q``). Mode prove (k-induction, depth 3)
f_probe_progress      every probe queue entry probes the filter within 8 cycles of
                      its event cycle and searches in the next. An arrival is
                      younger than every entry and the oldest waiting entry probes
                      in every cycle, so at most 7 go first. ``lk_dis_queue`` with
                      no rule on its inputs. Mode prove, depth 2
f_sb_order            two writes of one thread to one line are never outstanding at
                      the L1 together, and a write completes only when no older
                      entry of its thread from another epoch remains. ``lk_sb``,
                      with stores allowed past a pending fence but not a fence or
                      an atomic. Mode bmc, depth 15, which fills the buffer and
                      then reuses an entry (see below)
f_fence_progress      a fence whose thread holds no store buffer entry is reported
                      on ``ord_performed_*`` within 3 cycles, and its ordered
                      completion follows within 3 cycles of the first cycle in
                      which every probe queue slot busy at its report has reported
                      done. Both bounds are the smallest that the proof accepts.
                      ``lk_sb_order``, with the atomic unit's rules (busy from pick
                      to send, result held until sent). Mode prove, depth 8
f_replay_progress     a woken replay entry is re-issued within 2 cycles plus one per
                      older entry of its thread (17 at most), while the pipes take
                      every register and no flush, epoch change or older insert of
                      its thread comes. ``lk_rpl``, watching a load inserted woken,
                      with the loads of a thread within one ROB window and room for
                      every insert. Mode bmc, depth 7, short of a full queue (see
                      below)
f_flush_isolation_agu ``lk_agu_ld_pipe``, two copies that see the same inputs except
                      one kill. Every stage holding a load of the other thread, and
                      that thread's stage counts, match in the next cycle. Mode
                      bmc, depth 10, past the four stages of the pipe
f_flush_isolation_lq  ``lk_lq``, two copies as above, which share the violation
                      kill. The other thread's entries (every field once written),
                      ring, age order, ordering list, re-issue register, removal
                      lanes and frees match in the next cycle. Mode bmc, depth 4
                      (see the known issues)
f_flush_isolation_rpl ``lk_rpl``, two copies of which only one takes the core flush.
                      The other thread's kill and violation report match in the flush
                      cycle, and its replay entries and re-issue registers in the
                      next. The credits are left out, because they count the
                      sibling's entries against the shared cap. Mode bmc, depth 5
                      (see the known issues)
f_flush_isolation_sq  ``lk_sq``, two copies as above, which share the violation
                      kill. The other thread's entries, ring, re-issue register,
                      release offer, data wake and readies match in the next cycle.
                      The store buffer has no flush input, and the release offer is
                      its only path from a flush. Mode prove (k-induction, depth 2)
f_lq_conserved        ``lk_lq`` with the allocation unit's port rules as assumptions,
                      and core flushes and violations that kill the young end of a
                      thread. Every entry is exactly once free, live in exactly one
                      slot of its own thread's ring window, removing, or on
                      ``lq_free``. Mode bmc, depth 4 (see the known issues)
f_sq_conserved        ``lk_sq`` with the allocation unit's port rules as assumptions.
                      Every entry is exactly once free, valid in exactly one slot of
                      its own thread's ring window, or on ``sq_free`` after a release
                      or a kill. Mode prove (k-induction, depth 2)
===================== ============================================================

We chose the depths of two bounded proofs from the shortest traces that fill their queue
and then reuse an entry of it, found with cover runs of the two harnesses (reset in step 0,
so depth d checks steps 0 to d - 1):

- The store buffer holds 16 entries at every queue size and takes at most two a cycle, for
  a release across two lines. A release passes its register before it takes entries, and
  one thread holds at most 12, so both threads release. The cover run fills the buffer at
  step 11. The first entry that frees after that (its write taken, reported done and the
  entry released) is taken again at step 14 at the earliest, so fill and reuse need depth
  15, which ``f_sb_order`` runs. The solver skips its check that the assumptions can still
  be met at each step (``--nopresat``), which brings the run from about 450 s to under
  four minutes. Runs with that check passed at depth 15 with the same harness, so the
  assumptions hold through step 14, but a later change that made them contradict each
  other would pass unnoticed.
- The replay queue holds 16 entries and takes two inserts a cycle. Inserts in steps 1 to 8
  fill it at step 9, a load leaves at step 9 and an insert takes its entry at step 10, so
  fill and reuse need depth 11. Depth 7 reaches at most 12 inserts. Depth 11 did not finish
  in the time we had (see the known issues).

The twins of our proofs in the bound checkers are ``a_no_false_negative``,
``a_exact_counts`` and ``a_dec_count`` (``lk_dis_filter_chk``), ``a_probed_in_bound``
(``lk_dis_queue_chk``), ``writes_apart``, ``epoch_order``, ``fence_reported`` and
``fence_sent`` (``lk_sb_chk``), ``a_port_free_vectors``, ``a_port_owners``,
``a_port_counts``, ``a_handed_once``, ``a_lq_reserved``, ``a_sq_reserved``, the cap and
group cap assertions, the pick assertions and ``a_ready_fits`` (``lk_alloc_chk``), and
``a_reissued_in_bound`` (``lk_rpl_chk``) for the replay bound, counting only the cycles in
which both pipes take their registers. The same checkers also hold every thread to 40 TLB
entries (``a_thread_max``) and bound the clear of a store buffer write entry of the probe
queue by its own write-complete report to 128 cycles (``a_write_reported``). That bound
allows seven more banks of at most nine cycles each once the write is urgent, doubled for
the other write queue entry, and two cycles to the report.

The conservation proofs replace the allocation unit by its port rules. Picks are distinct
free entries taken in ordinal order, and no thread holds more than its cap.
``f_alloc_entries`` proves those rules on the unit itself. The LQ proof holds the stage
writes, parks, wakes and searches idle, because none of them writes an entry's live,
removing, thread or slot state. It gives each thread's loads consecutive ROB ids from a
count that starts anywhere at reset, since the ids of other ops between them do not change
which loads a kill takes. Program order and the 128-op window are stated as their
consequence at the queue, that a kill takes the youngest entries of its thread's ring and
the thread's later alloc lanes. The harnesses
also assert the invariants for induction (ring pointers, each live entry and the window slot
that names it, and the age matrix against ring order in the LQ, the committed prefix, the
pending rollback and the registered head in the SQ). We first ran the LQ with ``lk_alloc``
as a cluster, but bounded runs of that cluster did not get past four cycles in several
minutes, so the allocation unit is proved alone.

The isolation proofs run two copies of the unit from reset. The replay queue's inserts
keep each thread's ROB ids within 128 of a base fixed at reset, and no load is inserted
while it is in the queue, because the age matrix orders a thread's entries by ROB id. A
field that no write has reached since allocation is left out of the compare. Every register, with or without reset,
starts with the same content in both copies, because they are one piece of hardware. With
only the memories alike, the LQ proof failed at depth 5 on a load parked before its address
write, whose stale sign bit differed between the copies when it was re-issued. Data fields
(addresses, data, PCs, masks) stay free inputs, because the compare reads them.

The SQ proof runs by induction, and the replay harness is written for it too. Both harnesses
assert that the two copies hold the same state in every cycle up to the flush, so the check
is one step from any such cycle. They also hold the first copy to the invariants that keep
it consistent. The SQ harness takes those of its conservation proof, with the same rule
that a kill takes the young end of a thread. The replay harness asserts that a thread's
entries have distinct ROB ids in its window, ordered by the age matrix, and that each
re-issue register names a valid, issuing entry of its own thread that the other register
does not name, the rules that ``lk_rpl_chk`` checks in simulation as ``a_age_by_rob``,
``a_rei_live``, ``a_rei_issuing`` and ``a_rei_apart``. A slot read past the end of a ring is free in each copy,
so without these invariants the copies part before the flush. Each proof runs from the
repository root through ``make formal``.

Depth of the bounded proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cycle 0 of a proof is reset, and a proof of depth D checks cycles 1 to D-1. At LQ 8 the
queue takes three loads a cycle, each thread's ring has ``LK_LQ_CAP`` = 7 slots, and a
committed entry is on ``lq_free`` in the next cycle and free in the one after. The shortest
way to fill the queue and wrap a ring is:

- In cycle 1, three loads of thread 0 take ring slots 0 to 2.
- In cycle 2, three more take slots 3 to 5, and the loads of cycle 1 commit.
- In cycle 3, a load of thread 0 takes slot 6 and a load of thread 1 the last unused entry,
  while the committed entries sit on ``lq_free`` and still count against thread 0's cap.
- In cycle 4, the committed entries are free again, and three loads of thread 0 take them
  into slots 0 to 2, which wraps the ring.

In cycle 5 all eight entries are live and ring 0 has wrapped. ``f_lq_conserved`` would check
that cycle at depth 6, and ``f_flush_isolation_lq``, which flushes in it and checks cycle 6,
at depth 7. Both run at depth 4, which ends before a committed entry is allocated again,
because the check of cycle 4 alone took about 15 CPU minutes in the conservation proof and
ran for more than 12 in the isolation proof.

The replay queue has 16 entries and takes two inserts a cycle. An entry inserted woken in
cycle 1 is valid in cycle 2, sits in a re-issue register in cycle 3, where its pipe takes
it, and is free again in cycle 4. Filling all 16 entries with one of them used twice takes
17 inserts, so inserts run in cycles 1 to 9 and the queue is full in cycle 10. A flush there
is checked in cycle 11, which needs depth 12. ``f_flush_isolation_rpl`` runs at depth 5.

Protocol models
---------------

``make model`` runs the two Murphi models in Rumur, outside CI. The L1
message model (``model/l1_mesi.m``) checks single writer, data values, drain
ownership, SC atomicity, the LR hold bound, the answer order of two
overlapping snoops and that every transaction completes. The pipeline model
(``model/lsu_pipe.m``) checks the store and load pipes, SQ, LQ, filter and
line events cycle by cycle against the values RVWMO allows, and that no
violation names a committed load. The notes *L1 protocol model* and
*Pipeline ordering model* give what each model leaves out and the choices it
settled. What they leave out is covered here by directed tests: fences and
acquires against pending searches (``dir_line_snapshot``,
``dir_fence_litmus``, ``dir_fence_stream``, ``dir_fence_acquire``,
``dir_acquire_amo``), the sibling's write to a reserved line
(``dir_lr_sibling``) and reset (``dir_reset``).

Coverage and mutants
--------------------

``make coverage`` (part of ``make ci``) builds the benches of the
runs listed in ``dv/coverage/tests.list`` in Verilator with line, branch and
cover-point coverage, runs them, merges their data with
``verilator_coverage`` and prints the line and branch figures of rtl/ as a
whole and of each unit folder. Every line of the coverage list is a line of
``dv/unit/tests.list``, chosen for reach within about ten minutes on eight
cores. It holds six short top-level runs at the default size (smoke, random,
reset, random with resets, random with snoops and outside writes, and random
with fences), the case files but one that fails (see the known issues)
and the later ones named below,
and the RAM wrapper benches at every shape,
because the default build elaborates none of the wrappers' procedural code.
The longer random runs, the size variants, the trace runs and the
measurements are left out for time (see the known issues). Six case files
were written for cover points that the short runs miss. They are
``dir_rpl_fill`` (the replay queue at 16 loads of one thread, and at 8 while
the sibling is active), ``dir_probe_full`` (the probe queue full with its
source held),
``dir_wbuf_pair``, ``dir_viol_eviction``, ``dir_split_both_fault`` and
``dir_tlb_many`` (40 TLB entries of one thread, and hits on 1 GiB and 512 GiB
leaves).
Three later cases reach the cover points of the split-load wake and of the SC
inside its LR hold, and the list runs them: ``dir_split_wake_fill`` and
``dir_split_wake_walk`` at the default size, and ``dir_lr_hold_sc``. The
short random runs reach the two split-load points too, but only a few times
and by chance. The ``dir_split_wait_*`` cases hit none of the three points in
their coverage runs and are left out for time, as are the unsplit controls
and ``dir_flush_rob_reuse``.

Only points whose source file is under rtl/ are counted, a branch once over
every instance of its module. The testbench, the checkers and the macro
models are not instrumented. The lines of ``dv/coverage/exclusions`` are left
out, each with its reason on its line, and only code that cannot be reached
by design or is off in the default build may be listed there. A run counts
only if it passes as in the simulator (exit 0, ``TEST PASSED`` and no error
line) with every assertion on. The target fails on a run that does not pass,
on missing data, a missing figure or an RTL file with procedural code and no
points, on a cover point that is neither hit nor named in the known issues,
and when the line or branch figure of rtl/ is under ``COVERAGE_MIN`` (90 %).

The figures of ``make coverage`` on the current RTL, with no exclusions, are:

============ ================ ==================
Folder       Lines            Branches
============ ================ ==================
rtl/ (all)   99.7 % of 4,526  98.6 % of 1,404
agu          100.0 % of 396   100.0 % of 62
alloc        100.0 % of 173   100.0 % of 44
common       100.0 % of 20    100.0 % of 16
dc           99.5 % of 1,274  99.0 % of 406
dis          100.0 % of 345   98.9 % of 94
fwd          100.0 % of 111   100.0 % of 20
lq           100.0 % of 540   98.1 % of 158
mdp          99.5 % of 190    98.4 % of 64
rpl          99.5 % of 375    97.9 % of 96
rtl (top)    100.0 % of 76    96.4 % of 28
sb           99.8 % of 463    97.9 % of 236
sq           100.0 % of 295   100.0 % of 112
tlb          98.8 % of 255    97.1 % of 68
============ ================ ==================

110 of the 111 cover points are hit, and the one that is not is listed in
the known issues. The total also holds the 13 lines of the ROB age
function in ``rtl/include/lk_rob_age.vh``, all hit, which no folder row
shows. Verilator counts a line only inside procedural code, so
eleven RTL files of continuous assignments and instances alone carry no
point. The figures come from a ``make coverage`` run on this RTL, 89 runs at
``make -j8`` on the shared machine.

``make mutants`` runs the one-line mutants of
``dv/mutants/mutants.tsv`` against their catching tests.

Cover points
~~~~~~~~~~~~

The cover points are cover properties in ``dv/sva/lk_cov.sv``, bound to
``lk_lsu``, ``lk_agu_wb``, ``lk_sb_resv``, ``lk_tlb_entry``, ``lk_dc_svc``,
``lk_lq_entries`` and ``lk_rpl_entries`` like the other checkers. They run in
every simulation, and ``make coverage`` reads their counts from the merged
data and reports each as hit or not hit. A cover point that is not hit must
be named in the known issues row of cover points not hit, or the target
fails. A coverage build fails on an implicit net, because a bind port that
names no signal of its target leaves the checker reading an undriven net,
which once kept the split-load covers disabled.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Cover properties
   * - every writeback outcome and replay reason on each pipe
     - ``c_wb_p0_hit`` to ``c_wb_p1_except`` for the five outcomes on pipes 0
       and 1, and ``c_replay_p0_bank`` to ``c_replay_p1_probe`` for the eight
       reasons
   * - each store-load race offset from -3 to +3, split and not split
     - ``c_race_m3`` to ``c_race_p3`` and ``c_race_upper_m3`` to
       ``c_race_upper_p3``, where the offset is the load's stage 2 cycle less
       the store's S2 cycle on the same line, and ``upper`` names the upper
       half of a split store
   * - bank conflict on the same row and on different rows, urgent background
       request
     - ``c_bank_same_row``, ``c_bank_other_row`` (both pipes in stage 2 on one
       bank), ``c_bank_urgent``
   * - filter saturation entered and left, needless search
     - ``c_saturation_enter_t0``, ``c_saturation_leave_t0`` and the same for
       thread 1, ``c_needless_search``
   * - violation from the store check, a snoop, an eviction and a sibling
       write, with a core flush in the same cycle (older, equal, younger)
     - ``c_viol_store_check``, ``c_viol_after_snoop``,
       ``c_viol_after_eviction``, ``c_viol_after_sibling_write`` (source of a
       line violation taken from the line event that entered the probe queue
       last), ``c_viol_flush_older``, ``c_viol_flush_equal``,
       ``c_viol_flush_younger`` (any source)
   * - alloc ready low for a full queue, the cap and the miss cap, both
       threads allocating in one cycle, a full group of three loads and one
       store
     - ``c_alloc_full_queue``, ``c_alloc_cap``, ``c_alloc_miss_cap``,
       ``c_alloc_two_threads``, ``c_alloc_full_group``
   * - replay queue at 8 entries with the sibling active and 16 alone, the
       wait limit of 4 reached, parked loads woken
     - ``c_rpl_shared_max``, ``c_rpl_alone_full``, ``c_rpl_wait_limit``,
       ``c_rpl_parked_woken``
   * - all 12 MSHRs in use, a thread at its quota of 6, a merge into an MSHR
     - ``c_mshr_all_busy``, ``c_mshr_quota``, ``c_mshr_merge``
   * - UPGRADE answered with DATA, a snoop served from a writeback buffer, a
       snoop held by a read-modify-write and by an LR hold until expiry, a
       PUTM overtaken by a snoop, both writeback buffers in use (copying,
       sending the PUTM or waiting for the PUTACK)
     - ``c_upgrade_data``, ``c_snoop_from_wbuf``, ``c_snoop_held_rmw``,
       ``lk_cov_resv.c_lr_hold_expired``, ``c_snoop_over_putm``,
       ``c_wbuf_both_busy``
   * - store buffer full, a thread at 12 entries, write combining, a drain
       held by an older fence epoch, sub-word read-modify-write
     - ``c_sb_full``, ``c_sb_thread_max``, ``c_sb_combine``,
       ``c_sb_fence_epoch``, ``c_sb_rmw``
   * - TLB hit on every page size, a thread at 40 entries, a stale walk, a
       held fault, each SFENCE.VMA form
     - ``lk_cov_tlb_entry.c_hit_4k``, ``c_hit_2m``, ``c_hit_1g``,
       ``c_hit_512g``, ``c_tlb_thread_max``, ``c_tlb_stale_walk``,
       ``c_tlb_held_fault``, ``c_sfence_all``, ``c_sfence_va``,
       ``c_sfence_asid``, ``c_sfence_va_asid``
   * - every exception cause, an upper-half fault, both halves faulting
     - ``c_cause_ld_misalign``, ``c_cause_ld_access``,
       ``c_cause_st_misalign``, ``c_cause_st_access``, ``c_cause_ld_page``,
       ``c_cause_st_page`` (on either pipe or the store complete),
       ``lk_cov_half.c_upper_fault``, ``lk_cov_half.c_both_fault``
   * - SC success, SC failure after a sibling write, a snoop and an eviction,
       SC without a reservation
     - ``lk_cov_resv.c_sc_success``, ``c_sc_fail_sibling_write``,
       ``c_sc_fail_line_event`` (a snoop invalidation or an eviction, which
       the reservation does not tell apart), ``c_sc_no_reservation``
   * - reset asserted with every queue non-empty
     - ``c_reset_busy`` (LQ, SQ, store buffer and replay queue)
   * - probe queue full with the event source held
     - ``c_probe_full_held`` (the store buffer's drain with a write ready, or
       the L1 in the cycle that its event fills the queue)
   * - a drain or atomic lock that finds its line leaving, a fill with every
       way of its set pinned, also with a lock among the pins or with locks
       alone, a fill that passes over an LR hold
     - ``lk_cov_svc.c_drain_leaving`` (the lock lookup hits a way under an
       eviction or snoop copy, not a LEAVING answer for a waiting snoop),
       ``lk_cov_svc.c_fill_pinned_set`` (no way of the set free of a pin),
       ``lk_cov_svc.c_fill_pinned_lock`` (as before, with a way locked for a
       drain or an atomic),
       ``lk_cov_svc.c_fill_locked_set`` (every way locked),
       ``lk_cov_svc.c_fill_lr_pinned`` (no invalid way to take, and the PLRU
       way held by an LR)
   * - the SC of the thread whose LR holds a line granted while a snoop of
       the line waits
     - ``lk_cov_svc.c_sc_over_snoop`` (a lock lookup that hits, with a snoop
       waiting on the line and the SC inside its own thread's hold, answered
       with a grant). It counted 8 in the coverage run, all in
       ``dir_lr_hold_sc``
   * - a split load woken at its park or insert by an event of its lower
       half's stage 3 alone
     - ``lk_cov_lq_park.c_split_park_late`` (an LQ park of a split entry that
       matches an event of the cycle before last and none of the park's own
       cycle or the one before) counted 3, 2 of them in
       ``dir_split_wake_fill``. ``lk_cov_rpl_insert.c_split_insert_late``
       (the same for a split load taken into the replay queue, for every
       reason) counted 9, 2 of them in ``dir_split_wake_walk`` and the rest
       in the short random and reset runs
