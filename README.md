# Lyskamm-LSQ

Lyskamm-LSQ is the load-store unit of a two-thread RV64 out-of-order core, written in Verilog-2005 for one 320 MHz clock in ASAP7.
It carries two loads and one store per cycle with a 4-cycle load-to-use latency, keeps both threads correct under RVWMO, and keeps one thread's misses and violations from costing the other thread its throughput.
This is release 1.0 with the fixes made since.

```
   core: alloc  ld x2  sta  std  commit  flush          violation  writeback  completions
           |      |     |    |     |       |                ^          ^          ^
      +----v----+ |     |    |     |       |                |          |          |
      | lk_alloc| +-----v----v-----v-------v----------------+----------+--------+ |
      +----+----+ |            lk_agu  pipe control, 2 load + sta + std pipes   | |
           |      +--+---------+---------+----------+-----------+---------------+ |
      +----v----+    |         |         |          |           |                 |
      |  lk_lq  |<---+    +----v---+ +---v----+ +---v----+ +----v----+            |
      | 72 ent. |         | lk_tlb | | lk_sq  | | lk_fwd | | lk_rpl  |            |
      +----+----+         | 48 FA  | | 56 ent.| | SQ+SB  | | replay, |            |
           |              +---+----+ +---+----+ +--------+ | flush   |            |
      +----v----+             |          |                 +---------+            |
      | lk_dis  |             |      +---v----+    +--------+                     |
      | filters |             |      | lk_sb  +----+ lk_mdp |                     |
      +----+----+             |      |16 lines|    +--------+                     |
           |          +-------v------+---v----+-------------+                     |
           +----------+     lk_dc  64 KiB 4-way MESI L1      +--> L2 req/rsp/snoop|
                      +--------------------------------------+                    |
      walker <-- lk_tlb                       lk_regs <-- register port ----------+
```

## Features

- Two hardware threads, RV64, RVWMO, one clock domain and one active-low asynchronous reset.
- Allocation of LQ and SQ entries at rename with 16 LQ and 12 SQ entries reserved per thread, a shared pool, and a per-thread cap that shrinks while a thread holds more than three pending misses.
- Two load pipes, one store-address pipe and one store-data pipe. The load pipe runs address generation, TLB and tag lookup, data read and forwarding select, and align and write-back. Misaligned accesses split into two micro-accesses, also across a page.
- A 72-entry load queue with an age matrix and per-thread head and tail, and a 56-entry store queue with 8-byte data and byte masks that releases to the store buffer at commit.
- Store-to-load forwarding from the youngest older same-thread store that covers the load's bytes, from the SQ or the store buffer, with sub-word extraction and sign extension. A partial overlap replays, and no byte crosses threads.
- Per-thread counting Bloom filters (512 counters of 3 bits, two H3 hashes over line addresses), probed by the thread's store-address resolution, snoop invalidations and L1 evictions, and the sibling's store buffer writes. A hit starts the LQ search, and a saturated counter holds a sticky full-search mode until it drains.
- A store-set predictor with a 1,024-entry SSIT and a 64-entry LFST, both tagged by thread.
- A 16-entry replay queue woken by TLB miss, bank conflict, full MSHRs, store data and partial overlap, and a partial flush of the offending thread alone from its oldest stale load, with tail rollback and in-flight fills dropped by epoch.
- A 16-line committed store buffer with write combining per 64-byte line, round-robin drain capped at 12 entries per thread, fences, LR/SC reservations and AMOs executed at the L1.
- A 48-entry fully associative DTLB with ASID tags, Sv39 and Sv48 with every page size, misses to an external walker, and precise exceptions with cause and tval.
- A 64 KiB, 4-way, write-back L1 with MESI, 8 banks by address bits 5:3, 12 MSHRs and a 256-bit refill over request, response and snoop channels to the L2. The L2 must take every request without waiting for a busy line, because a held request can stop the PUTM that a fill's GRANTACK waits for (doc/interface.rst, section L2 channels).
- A register port with a control register, configuration and status, and 16 event counters per thread, with a C header (sw/lk_lsu_regs.h).
- Size variants checked in CI: LQ 32 and 96, SQ 24 and 64, filter 256 and 2,048 counters.

## Units and tests

Every unit is built and wired into `lk_lsu`, and the block carries loads, stores, fences and atomics from allocation to commit through the L1 and the store buffer.
Ordering violations are found by the per-thread filters and the LQ searches and recovered by a partial flush of the offending thread, and the store-set predictor trains on them.
The top-level testbench drives `lk_lsu` through its ports only and checks every committed load value against a transaction-level RVWMO model written from doc/interface.rst.

| Unit | Module | Unit tests |
|---|---|---|
| Allocation and sharing control | `lk_alloc` | `alloc` at every CI size and LQ 8 / SQ 6 |
| Address generation and pipe control | `lk_agu` | `agu`, against models of its neighbours |
| Load queue | `lk_lq` | `lq`, including the protocol-model line-search cases |
| Store queue | `lk_sq` | `sq` at SQ 56, 24, 64 and 6 |
| Forwarding network | `lk_fwd` | `fwd_directed`, and `fwd_ref` written independently from the unit note |
| Disambiguation | `lk_dis` | `dis` at 512, 256 and 2,048 counters, against a reference model and a second one written independently from the unit note, and `dis_hold` for the probe queue's hold of a store buffer write |
| Memory dependence predictor | `lk_mdp` | `mdp`, against a reference model |
| Replay queue and flush controller | `lk_rpl` | `rpl`, against a reference model and a second one written independently from the unit note |
| Committed store buffer | `lk_sb` | `sb`, with an L1 ownership model |
| Data TLB | `lk_tlb` | `tlb_directed`, and `tlb_ref` written independently from the unit note |
| L1 data cache | `lk_dc` | `dc_smoke`, and `dc` written independently, with an L2 directory model |
| RAM wrappers, reset synchronizer, filter hash, oldest select, registers | `lk_ram_sp`, `lk_ram_1r1w`, `lk_reset_sync`, `lk_h3_hash`, `lk_age_oldest`, `lk_regs` | `ram_sp`, `ram_1r1w`, `reset_sync`, `h3_hash`, `regs` |

The top-level tests (`top` in dv/unit/tests.list, bench in dv/top/) are:

| Test | What it runs |
|---|---|
| `top_smoke`, `top_random` | both threads with random delays, L2 back-pressure, snoops and outside writes, hot lines and repeated load addresses, flushes, resets, Sv39 and Sv48 translation with every fault cause and level changes with accesses in flight, fences and atomics with a bound on their completion, register reads, at the default sizes and at LQ 32 / SQ 24 and LQ 96 / SQ 64 |
| `top_reset` | resets in mid-traffic, with an alloc, an SFENCE.VMA, a register read and a snoop in the first cycle after each |
| `top_case_*` | the case files of dv/tests/cases: the protocol models' counterexamples, the design review cases, the exception matrix of the TLB paths (`dir_xcpt_*`, `dir_page_cross_*`), loads replaying in a line event's cycle (`dir_snap_*`), ordered completions under a stream of line events and fenced litmus tests (`dir_fence_*`), the rules where requests meet, atomics and resets (`dir_bank`, `dir_fwd_rules`, `dir_flush_rules`, `dir_alloc_limits`, `dir_atomics`, `dir_acquire_amo`, `dir_reset`), the sharing rules of the MSHRs, the store buffer and the TLB (`dir_rpl_mshr`, `dir_sb_thread_cap`, `dir_sb_turns`, `dir_sb_combine`, `dir_tlb_asid`), split loads whose wake-up event meets their own passes (`dir_split_wake_*`, `dir_split_wait_*`), an SC inside its own LR hold against a waiting snoop (`dir_lr_hold_sc`), and a flush with ROB ids reused past a committed store (`dir_flush_rob_reuse`) |
| `top_trace` | memory streams of RV64 programs run in QEMU user mode, reissued out of order on both threads |
| `top_mdp_train` | a store-load pair that violates until the predictor has trained, keeps violating with the predictor disabled, and is not predicted on the sibling thread from the other thread's training |
| `top_perf`, `top_isolation`, `top_filter` | the measured targets below |

## Measured results

Each figure comes from the make target named beside it, on the default build. The targets apply to that build, and the size variants are not held to them. Where two figures are given they are those of seeds 1 and 2.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Both threads, random L1 hits free of bank conflicts, 20,000 cycles | at least 1.85 loads and 0.9 stores per cycle | 1.957 loads and 0.978 stores per cycle | `make perf` (`top_perf`) |
| Load-to-use latency on an idle pipe | 4 cycles | 4 cycles | `make perf` (`top_perf`) |
| Thread 0 while thread 1 misses on every load at 40-cycle L2 latency | at least 85 % of its solo throughput | 92.5 % and 92.4 % | `make perf` (`top_isolation`) |
| Thread 0 while thread 1 runs L1 hits of which 75 % are stores | no figure stated, held to the 85 % of the miss-heavy run | 51.8 % (missed, see doc/known_issues.rst) | `make perf` (`top_isolation`, `+STORE_SHARE=75`) |
| Filter probes that start a needless LQ search, 36 loads per thread resident | at most 4 % | 1.30 % and 1.24 % | `make perf` (`top_filter`) |
| Store address resolution to violation port | at most 3 cycles | 3 cycles | `make perf` (`top_filter`) |
| Worst setup slack at 320 MHz, slow corner, whole block, with 50 ps setup uncertainty | 0 ps or more | +20.7 ps (706,125 cells), and its estimate of the layout meets the clock with 2 ps to spare. Earlier runs of nearly the same RTL missed by up to 162 ps (see doc/known_issues.rst) | `make synth` |
| Layout, slow corner (WC) | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack | all 41 units and parts pass, with worst setup +12.4 ps (`lk_dis_filter.flt256`), hold +15.5 ps (`lk_dc_banks`), recovery +1,502.6 ps (`lk_dis_filter.flt256`) and removal +49.2 ps (`lk_agu`) | `make pnr`, `make pnr-unit` |
| Layout, fast corner (BC) | as above | all 41 pass, with worst setup +292.2 ps and recovery +1,685.5 ps (both `lk_dis_filter.flt256`), hold +9.8 ps and removal +80.5 ps (both `lk_agu`) | `make pnr`, `make pnr-unit` |
| Routed netlists equal to their RTL | every unit | 41 of 41 units and parts | `make pnr`, `make pnr-unit` (equivalence step) |
| Synthesized netlist of the whole block in the simulator | one top-level test, and every control output known after reset from X | `top_smoke` (hot lines, 40 ops per thread) passes with 42 loads checked and 29 L1 writes seen, and 132 cycles after resets show no unknown control output (netlist with `lk_sb` and `lk_dc` kept, see doc/layout.rst) | `make gls`, `make gls-reset` |
| Line and branch coverage of rtl/ | 90 % each | 99.7 % of lines (4,513 of 4,526) and 98.6 % of branches (1,385 of 1,404), with no exclusion, and 110 of the 111 cover points hit (the other is listed in doc/known_issues.rst) | `make coverage` |
| Mutants | 30 one-line faults, each caught, proved equivalent or one of at most two waivers | 30 rows: 23 caught, 5 proved equivalent, 2 waived with a reason, none survived | `make mutants` |
| Formal proofs at LQ 8 and SQ 6 | every listed property | 15 proofs pass, 9 of them unbounded and 6 bounded (depths in doc/test_plan.rst, the shortfalls in doc/known_issues.rst) | `make formal` |
| RV64 programs run in QEMU, their memory streams reissued out of order | every load value equal to the program's | three programs (pointer chase, command ring, mixed) with 5,006, 5,990 and 4,323 loads checked against QEMU, each alone on thread 0 and two pairs on both threads, one with flushes and L2 stalls | `make test` (`top_trace`) |
| Murphi models of the L1 protocol and the load pipe | no error, no deadlock, liveness | `l1_mesi.m` 3,494,648 states and `lsu_pipe.m` 1,058,084 states, no error | `make model` |

A throughput figure counts the loads and stores completed per cycle over the measured window, a load at a final writeback with data and a store at a store complete without exception. An isolation figure divides thread 0's rate with the sibling running by its rate alone, counting its loads and stores together. The requirements state no isolation figure for a sibling that violates, and none is measured.

The filter test holds exactly 36 resident lines per thread at every counted probe, where the filter theory gives about 1.7 % for random lines.

The whole-block slack comes from one synthesis run, which times wide nets as synthesis leaves them and not as layout buffers them, and runs of nearly the same RTL have differed by up to 200 ps.
The block is far past the 40,000 cells that one layout may take, so `make pnr` lays out each unit top, at a smaller size variant where one brings it under the limit and by its sub-module tops where none does, from one flow config and the SDC of `make synth`.
Each part's ports are timed with the whole block's port budget, and a unit's reset input with the budget of every other input, so recovery and removal are timed from there. The block's own reset tree from the synchronizer to the units is never laid out and is timed by no step. doc/layout.rst gives each unit's figures and says what the reset timing covers.
Every failing test, missed target and known weakness is listed in doc/known_issues.rst.

## Documents

- doc/interface.rst: the specification of `lk_lsu` at its ports, with the rules wherever requests meet.
- doc/registers.rst and sw/lk_lsu_regs.h: the register map and its C header.
- doc/l1_protocol.rst and doc/ordering_model.rst: the two Murphi models and what they settled.
- doc/design_review.rst: the review findings, their fixes and the tests that cover them.
- doc/layout.rst: the layout flow, what is laid out and each unit's figures.
- doc/test_plan.rst: every test, cover point and proof, and what each checks.
- One note per unit (doc/alloc.rst, doc/lq.rst and so on) and doc/memories.rst for the RAM wrappers.

The independent instruction traces that the requirements ask of Spike come from QEMU user mode (`qemu-riscv64`), because no package registry reachable here serves Spike.
The programs are compiled with `gcc-riscv64-unknown-elf` and picolibc, and `scripts/qemu_stream.py` turns QEMU's instruction and register log into the memory stream of each program.

## Build and test

Everything runs from the repository root through make, and all output goes to `build/`, which is never committed.
The tools behind each step, and their versions, are listed in tools/README.rst.
The test command, which CI runs through `.ci/run`, is:

```
make ci
```

| Command | What it runs |
|---|---|
| `make lint` | Verilator (`--lint-only -Wall`) and slang on `lk_lsu` at the default build and at LQ 32 and 96, SQ 24 and 64, and 256 and 2,048 filter counters, each varied alone, and on every unit top in `rtl/units.list` |
| `make elab` | The synthesis tool's lint on the same builds, which refuses latches, combinational loops, and undriven or multiply driven nets |
| `make test` | Every line of `dv/unit/tests.list` in the simulator, in parallel, each in its own folder under `build/test/`, ending with the line `N passed, N failed` |
| `make mutants` | The rows of `dv/mutants/mutants.tsv` whose unit is listed in `dv/mutants/units.list`, each applied to a copy of the repository and run against its catching test |
| `make ci` | `lint`, `test`, `elab`, `mutants`, `formal` and `coverage` |
| `make perf` | The `top_perf`, `top_isolation` and `top_filter` runs of the test list, and their measured figures |
| `make synth` | Synthesis of the whole block (or of one unit with `SYNTH_TOP=<module>`) at the slow corner with `syn/lk_lsu.sdc`, reporting the worst slack, the total negative slack and the ten worst paths (not in CI) |
| `make traces` | The trace programs of `dv/tests/cases` compiled and run in QEMU, and their memory streams under `build/traces/` (the `top_trace` runs make them first) |
| `make formal` | Every proof folder of `dv/formal` through SymbiYosys, one line per proof with its result, mode and depth, passing only when every proof reports PASS |
| `make coverage` | A subset of the test list in Verilator with line, branch and cover-point coverage, printing the figures of rtl/ and of each unit folder, and failing under `COVERAGE_MIN` (90 %) or where a cover point that is not hit is missing from doc/known_issues.rst |
| `make pnr` | Synthesis and layout of each unit or part of `PNR_UNITS` at the slow and fast corners, the equivalence check of each routed netlist, and one result line per unit (not in CI) |
| `make gls`, `make gls-reset` | A netlist of the whole block, synthesized as by `make synth` but with `lk_sb` and `lk_dc` kept as modules, in the simulator, running `top_smoke`, and the same with resets and a check that every control output is known after each (not in CI) |
| `make model` | The Murphi models in `model/` through Rumur, at most five minutes each (not in CI) |

A run passes only if the simulator exits 0 and its log holds the line `TEST PASSED` and no error line.
A test listed in doc/known_issues.rst still runs and is reported, but its failure does not fail `make test`.
`make test ONLY=<test>` runs the first line of one test, where a top-level test is named by its `+TEST` and `+CASE` values (`top_random`, `top_case_dir_sta_ld_race`), and `make build/test/<id>/status` runs one line by its id from `make test-ids`.

The mutant table holds deliberate one-line test bugs, each applied to a copy of the RTL and drawn once per unit with `dv/mutants/draw.sh UNIT COUNT` when the unit's own tests first pass.
A mutant counts as killed only when its test fails, and a build error or a time-out fails the target.
A survivor needs a new test, an equivalence proof (rows in `dv/mutants/equivalent.tsv`, proved by EQY in the run) or one of at most two waivers with a reason.
`make build/mutants/<id>/status` runs one row on its own, and of the test list only the clean run of its catching test.
