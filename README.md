# Lyskamm-LSQ

Lyskamm-LSQ is the load-store unit of a two-thread RV64 out-of-order core, written in Verilog-2005 for one 320 MHz clock in ASAP7.
It is designed to carry two loads and one store per cycle with a 4-cycle load-to-use latency, keep both threads correct under RVWMO, and keep one thread's misses and violations from costing the other thread its throughput.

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

## Status

The top level `lk_lsu` has its final parameters and ports, the reset synchronizer and the register block.
The units below are built and pass their own tests, but they are not yet wired into `lk_lsu`: until they are, its outputs are tied inactive and every ready is low, so the block does not yet carry loads and stores.

| Unit | Module | Unit tests |
|---|---|---|
| Allocation and sharing control | `lk_alloc` | `alloc` at every CI size and LQ 8 / SQ 6 |
| Address generation and pipe control | `lk_agu` | `agu`, against models of its neighbours |
| Load queue | `lk_lq` | `lq`, including the protocol-model line-search cases |
| Store queue | `lk_sq` | `sq` at SQ 56, 24, 64 and 6 |
| Forwarding network | `lk_fwd` | `fwd_directed`, and `fwd_ref` written independently from the unit note |
| Replay queue and flush controller | `lk_rpl` | `rpl` |
| Committed store buffer | `lk_sb` | `sb`, with an L1 ownership model |
| Data TLB | `lk_tlb` | `tlb_directed`, and `tlb_ref` written independently from the unit note |
| L1 data cache | `lk_dc` | `dc_smoke`, and `dc` written independently, with an L2 directory model |
| RAM wrappers, reset synchronizer, filter hash, registers | `lk_ram_sp`, `lk_ram_1r1w`, `lk_reset_sync`, `lk_h3_hash`, `lk_regs` | `ram_sp`, `ram_1r1w`, `reset_sync`, `h3_hash`, `regs` |

The disambiguation unit and the memory dependence predictor are not built.
They, the wiring of the top, the top-level testbench, the measured targets, formal proofs, coverage and layout are listed in doc/known_issues.rst with the units' known weaknesses.
No performance target has been measured yet.

## Documents

- doc/interface.rst: the specification of `lk_lsu` at its ports, with the rules wherever requests meet.
- doc/registers.rst and sw/lk_lsu_regs.h: the register map and its C header.
- doc/l1_protocol.rst and doc/ordering_model.rst: the two Murphi models and what they settled.
- doc/design_review.rst: the review findings, their fixes and the tests that cover them.
- doc/test_plan.rst: every planned and existing test.
- One note per unit (doc/alloc.rst, doc/lq.rst and so on) and doc/memories.rst for the RAM wrappers.

The independent instruction traces that the requirements ask of Spike will come from QEMU user mode (`qemu-riscv64`), because no package registry reachable here serves Spike.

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
| `make ci` | `lint`, `test`, `elab` and `mutants` |
| `make model` | The Murphi models in `model/` through Rumur, at most five minutes each (not in CI) |

A run passes only if the simulator exits 0 and its log holds the line `TEST PASSED` and no error line.
A test listed in doc/known_issues.rst still runs and is reported, but its failure does not fail `make test`.
`make test ONLY=<test>` runs the first line of one test.

The mutant table holds deliberate one-line test bugs, drawn once per unit with `dv/mutants/draw.sh UNIT COUNT` when the unit's own tests first pass.
A mutant counts as killed only when its test fails; a build error or a time-out fails the target.
A survivor needs a new test, an equivalence proof (rows in `dv/mutants/equivalent.tsv`, proved by EQY in the run) or one of at most two waivers with a reason.
