Layout
======

The block is placed and routed in ASAP7 by the stock OpenROAD flow, one unit
at a time. The whole block synthesizes to about 704,000 cells, far past the
40,000 cells that one layout may take, so we lay out each unit top on its own,
at a smaller size variant where that brings it under the limit, and by its
parts where no size variant does. Each layout starts from the unit's netlist
from synthesis and ends with the routed netlist, which the equivalence checker
then proves equal to the unit's RTL.

Flow
----

``make pnr`` runs every unit of ``PNR_UNITS``, two layouts side by side on
four cores each (``PNR_JOBS`` and ``PNR_CORES``), and ends with the report
check. ``make pnr-unit PNR_UNIT=lk_agu`` runs one unit, ``make pnr-check``
judges the reports that are already there, and ``make equiv`` repeats the
equivalence step.

Each unit goes through these steps:

- synthesis of the unit top at the slow corner with ``syn/lk_lsu.sdc``, the
  SDC of ``make synth``, into ``build/pnr/<unit>/synth``;
- the flow from floorplan to GDS with ``syn/layout.mk`` as its design config
  and the netlist as ``SYNTH_NETLIST_FILES``, in ``build/pnr/<unit>/flow``;
- the equivalence check of ``6_final.v`` against the RTL of the unit, with
  the synthesis stages as hints, in ``build/pnr/<unit>/equiv``;
- ``syn/layout_check.py``, which prints one line per unit.

The config sets the slow and fast corners (``WC`` and ``BC``), the RAM
macros that the L1 data banks, the L1 tag copies and the SSIT use, a halo of
2 um around each macro and a core at 45 % utilization. The SDC has a 3,125 ps
clock with 50 ps of setup and 10 ps of hold uncertainty, and separate
minimum and maximum delays on every port. Its reset and
asynchronous pins are false paths, because the reset is only buffered when
the clock tree is built, so only data pins are timed.

Internal units have far more pins for their size than a block with real
ports would, and the pin placer stops where the edge has fewer places than
pins. Pins therefore take every track of the edge. The units with the most
pins per cell also take a second pin layer at each edge and a larger core,
``lk_sb_drain`` and ``lk_sb_atomic`` at 10 % utilization, ``lk_fwd`` at
20 %, and ``lk_sq``, ``lk_tlb_port``, ``lk_sb_entry``, ``lk_sb_release``,
``lk_dc_arb``, ``lk_dc_drain``, ``lk_dc_lookup``, ``lk_dc_snoop``,
``lk_dc_wb``, ``lk_lq_reissue``, ``lk_lq_scam`` and ``lk_lq_lcam`` at 30 %.
For the predictor alone, a hook before global route blocks M5 along the
pin edges of its RAM macros (see Results).

Pass rule
---------

A unit passes when all of these hold, as read from the flow's own reports
(``6_signoff.rpt``, written by the hook ``syn/layout_signoff.tcl``, and the
router's ``5_route_drc.rpt`` and ``6_drc.rpt``):

- every signal net with two or more pins has routed wire;
- the router's DRC and the final DRC find no violation;
- the worst setup and hold slacks are 0 ps or more at both the ``WC`` and the
  ``BC`` corner, from parasitics extracted from the routed layout;
- the equivalence checker exits with 0.

A missing report, section or figure fails the unit.

What is laid out
----------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at full size
     - Size laid out
   * - ``lk_alloc``, ``lk_regs``, ``lk_agu``, ``lk_rpl``, ``lk_mdp``
     - 6,099 to 13,794
     - full size
   * - ``lk_fwd``
     - 40,283
     - ``SQ_ENTRIES`` = 24 (variant ``sq24``), 24,946 cells
   * - ``lk_sq``
     - 79,456
     - ``SQ_ENTRIES`` = 24 (variant ``sq24``), 29,264 cells
   * - ``lk_dc``
     - 94,197
     - by parts, each part top at full size
   * - ``lk_tlb``
     - 40,836
     - by parts, each part top at full size
   * - ``lk_sb``
     - 77,465
     - by parts, each part top at full size
   * - ``lk_dis``
     - 103,343
     - by parts, the filter at ``FLT_COUNTERS`` = 256 (variant ``flt256``) and
       the others at full size
   * - ``lk_lq``
     - 197,575
     - by parts, the entry-sized parts at ``LQ_ENTRIES`` = 32 (variant
       ``lq32``) and the entry array at ``LQ_ENTRIES`` = 8 (``lq8``)

Cell counts are those of the netlist from synthesis, to which the limit
applies. The routed netlist has more, mostly the buffers that the flow puts on
every port and on long wires. A size variant is one of the sizes that
``make lint`` and ``make elab`` already check, and the smallest that brings a
unit under the limit is used. The LQ's entry array is the exception. It has
44,337 cells at 32 entries, so it is laid out at 8 entries, the size of the
LQ unit test and of the formal proofs, which ``make lint`` does not build.

Where no size variant brings a unit under the limit, we lay out its sub-module
tops: the twelve parts of ``lk_dc`` (``lk_dc_banks`` to ``lk_dc_l2``), the four
of ``lk_tlb`` (one of its 48 entries, one lookup port, the walk control and
the replacement) and the five of ``lk_dis`` (the filter of one thread, its
removal slot counts, the probe queue, the store probe and the violation
choice), and the six of
``lk_sb`` (one of its 16 entries, the release, the drain, the atomic unit,
the hold and the order), and the seven of ``lk_lq`` (the age matrix, one
thread's ring, the re-issue pick, the retire and removal walk, the store and
line CAMs, and the entry array). ``lk_dis`` at its
smallest variant still has 58,838 cells, and one filter at full size about
55,000, so the filter is laid out at 256 counters. Each part's ports are timed
with the block's port budget from the SDC, which is not their real budget, and
the logic of the unit top itself and the wires between its parts are not laid
out.

Results
-------

These figures come from one ``make pnr`` over every unit of ``PNR_UNITS``,
started on the RTL after the timing work with the SDC's clock uncertainty,
and from ``make pnr-unit`` runs of each unit and part whose RTL or settings
changed after it. Those are the store buffer's atomic unit and release part,
and for this release ``lk_regs``, ``lk_agu``, ``lk_mdp``, ``lk_fwd.sq24``,
``lk_sq.sq24``, ``lk_dis_store``, ``lk_dis_viol``, ``lk_sb_drain`` and the
LQ's retire, store CAM and line CAM parts. The other units changed only in comments and
formatting after their run, so their netlists were not made again. Every
figure below is of the logic and config now in the repository.

The predictor's SSIT macros have their M4 pins flush with the macro edge,
0.024 um from the macro's own supply rails. With the common settings the
router dropped vias from M5 onto these pins, and its M4 patches came within
spacing of the rails or shorted to them (12 faults on this RTL, 317 on the
RTL before). For ``lk_mdp`` alone, ``syn/macro_pin_keepout.tcl`` therefore
blocks M5 along the pin edges of the macros before global route, leaving
the supply straps that cross them clear, and the route then closes. A 4 um
macro halo instead left 589 faults. Every layout routes with no unrouted net
and no DRC violation, meets setup and hold at both corners, and every routed
netlist was proved equal to its RTL.
Cells are those of the netlist from synthesis and of the routed netlist,
slacks are the worst of each corner in ps, and the time is that of the flow
alone, on two or four cores of a machine shared with other runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, synthesis
     - Cells, routed
     - Unrouted nets
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Equivalence
     - Flow time
     - Result
   * - ``lk_alloc``
     - 6,099
     - 6,858
     - 0
     - 0
     - 205.7
     - 69.7
     - 397.5
     - 27.2
     - pass
     - 6 min 05 s
     - pass
   * - ``lk_regs``
     - 6,137
     - 6,711
     - 0
     - 0
     - 1171.5
     - 68.5
     - 1514.6
     - 29.1
     - pass
     - 1 min 12 s
     - pass
   * - ``lk_agu``
     - 9,216
     - 13,000
     - 0
     - 0
     - 16.2
     - 35.7
     - 296.2
     - 9.9
     - pass
     - 2 min 26 s
     - pass
   * - ``lk_rpl``
     - 11,672
     - 13,100
     - 0
     - 0
     - 30.0
     - 48.0
     - 308.3
     - 17.0
     - pass
     - 15 min 09 s
     - pass
   * - ``lk_mdp``
     - 13,794
     - 15,378
     - 0
     - 0
     - 226.9
     - 52.2
     - 492.6
     - 16.0
     - pass
     - 1 min 47 s
     - pass
   * - ``lk_fwd.sq24``
     - 24,946
     - 43,053
     - 0
     - 0
     - 451.2
     - 58.3
     - 1132.3
     - 21.5
     - pass
     - 3 min 39 s
     - pass
   * - ``lk_sq.sq24``
     - 29,264
     - 37,199
     - 0
     - 0
     - 158.0
     - 19.2
     - 362.1
     - 33.1
     - pass
     - 2 min 15 s
     - pass
   * - ``lk_tlb_entry``
     - 664
     - 1,014
     - 0
     - 0
     - 149.4
     - 78.4
     - 377.5
     - 31.1
     - pass
     - 7 min 53 s
     - pass
   * - ``lk_tlb_port``
     - 1,037
     - 3,115
     - 0
     - 0
     - 64.0
     - 158.9
     - 327.3
     - 152.3
     - pass
     - 9 min 36 s
     - pass
   * - ``lk_tlb_walk``
     - 3,697
     - 4,413
     - 0
     - 0
     - 357.6
     - 65.3
     - 469.2
     - 28.2
     - pass
     - 5 min 12 s
     - pass
   * - ``lk_tlb_repl``
     - 1,992
     - 2,326
     - 0
     - 0
     - 32.0
     - 166.5
     - 304.5
     - 85.7
     - pass
     - 3 min 46 s
     - pass
   * - ``lk_dis_filter.flt256``
     - 24,758
     - 28,963
     - 0
     - 0
     - 30.1
     - 88.2
     - 308.7
     - 38.3
     - pass
     - 6 min 25 s
     - pass
   * - ``lk_dis_rm_count``
     - 3,220
     - 3,722
     - 0
     - 0
     - 839.4
     - 155.1
     - 1359.2
     - 75.4
     - pass
     - 1 min 37 s
     - pass
   * - ``lk_dis_queue``
     - 3,569
     - 4,125
     - 0
     - 0
     - 75.4
     - 61.2
     - 337.7
     - 22.9
     - pass
     - 2 min 06 s
     - pass
   * - ``lk_dis_store``
     - 487
     - 701
     - 0
     - 0
     - 153.0
     - 52.4
     - 371.9
     - 17.8
     - pass
     - 1 min 25 s
     - pass
   * - ``lk_dis_viol``
     - 695
     - 931
     - 0
     - 0
     - 30.2
     - 78.1
     - 312.1
     - 30.6
     - pass
     - 1 min 50 s
     - pass
   * - ``lk_sb_hold``
     - 1,207
     - 1,589
     - 0
     - 0
     - 141.4
     - 78.8
     - 362.2
     - 31.4
     - pass
     - 1 min 06 s
     - pass
   * - ``lk_sb_order``
     - 561
     - 845
     - 0
     - 0
     - 118.8
     - 78.3
     - 355.1
     - 31.1
     - pass
     - 1 min 08 s
     - pass
   * - ``lk_sb_release``
     - 6,065
     - 8,306
     - 0
     - 0
     - 99.5
     - 79.4
     - 345.0
     - 31.6
     - pass
     - 4 min 26 s
     - pass
   * - ``lk_sb_entry``
     - 2,924
     - 5,478
     - 0
     - 0
     - 1429.8
     - 71.5
     - 1638.0
     - 28.1
     - pass
     - 2 min 02 s
     - pass
   * - ``lk_sb_drain``
     - 16,496
     - 29,767
     - 0
     - 0
     - 104.3
     - 70.0
     - 340.7
     - 27.0
     - pass
     - 2 min 27 s
     - pass
   * - ``lk_sb_atomic``
     - 3,350
     - 6,627
     - 0
     - 0
     - 230.5
     - 71.4
     - 403.3
     - 27.3
     - pass
     - 4 min 29 s
     - pass
   * - ``lk_lq_age``
     - 21,037
     - 29,419
     - 0
     - 0
     - 1424.2
     - 55.1
     - 1622.6
     - 34.1
     - pass
     - 3 min 38 s
     - pass
   * - ``lk_lq_ring``
     - 2,872
     - 3,097
     - 0
     - 0
     - 169.2
     - 92.7
     - 378.0
     - 41.0
     - pass
     - 1 min 36 s
     - pass
   * - ``lk_lq_reissue.lq32``
     - 1,717
     - 5,015
     - 0
     - 0
     - 153.4
     - 69.4
     - 374.9
     - 26.6
     - pass
     - 2 min 02 s
     - pass
   * - ``lk_lq_retire.lq32``
     - 12,184
     - 14,936
     - 0
     - 0
     - 12.7
     - 101.9
     - 296.4
     - 47.1
     - pass
     - 3 min 09 s
     - pass
   * - ``lk_lq_scam.lq32``
     - 12,066
     - 19,301
     - 0
     - 0
     - 576.4
     - 155.8
     - 1247.3
     - 79.4
     - pass
     - 3 min 25 s
     - pass
   * - ``lk_lq_lcam.lq32``
     - 12,873
     - 19,593
     - 0
     - 0
     - 475.0
     - 93.9
     - 1182.2
     - 39.1
     - pass
     - 1 min 46 s
     - pass
   * - ``lk_lq_entries.lq8``
     - 17,482
     - 21,248
     - 0
     - 0
     - 212.3
     - 51.7
     - 396.5
     - 29.1
     - pass
     - 2 min 12 s
     - pass
   * - ``lk_dc_banks``
     - 32
     - 6,899
     - 0
     - 0
     - 1284.0
     - 15.5
     - 1422.9
     - 38.7
     - pass
     - 1 min 30 s
     - pass
   * - ``lk_dc_tags``
     - 22
     - 4,363
     - 0
     - 0
     - 1329.4
     - 51.6
     - 1460.5
     - 67.1
     - pass
     - 1 min 27 s
     - pass
   * - ``lk_dc_state``
     - 22,948
     - 25,060
     - 0
     - 0
     - 62.0
     - 49.8
     - 329.7
     - 15.3
     - pass
     - 7 min 13 s
     - pass
   * - ``lk_dc_svc``
     - 7,068
     - 9,949
     - 0
     - 0
     - 203.1
     - 49.3
     - 401.2
     - 17.6
     - pass
     - 1 min 58 s
     - pass
   * - ``lk_dc_mshr``
     - 29,808
     - 33,936
     - 0
     - 0
     - 46.7
     - 51.9
     - 312.8
     - 27.9
     - pass
     - 11 min 17 s
     - pass
   * - ``lk_dc_lookup``
     - 1,666
     - 4,494
     - 0
     - 0
     - 489.1
     - 79.6
     - 531.8
     - 31.5
     - pass
     - 1 min 46 s
     - pass
   * - ``lk_dc_arb``
     - 1,239
     - 3,118
     - 0
     - 0
     - 50.6
     - 91.5
     - 321.3
     - 35.6
     - pass
     - 6 min 10 s
     - pass
   * - ``lk_dc_fill``
     - 1,115
     - 1,707
     - 0
     - 0
     - 77.5
     - 61.5
     - 337.5
     - 22.7
     - pass
     - 6 min 02 s
     - pass
   * - ``lk_dc_wb``
     - 5,164
     - 9,205
     - 0
     - 0
     - 1208.4
     - 83.2
     - 1520.1
     - 33.5
     - pass
     - 9 min 27 s
     - pass
   * - ``lk_dc_snoop``
     - 6,728
     - 10,867
     - 0
     - 0
     - 245.2
     - 59.8
     - 419.9
     - 22.3
     - pass
     - 11 min 20 s
     - pass
   * - ``lk_dc_drain``
     - 15,497
     - 20,428
     - 0
     - 0
     - 37.2
     - 33.7
     - 309.2
     - 25.6
     - pass
     - 13 min 10 s
     - pass
   * - ``lk_dc_l2``
     - 1,829
     - 2,857
     - 0
     - 0
     - 398.3
     - 76.6
     - 489.6
     - 30.9
     - pass
     - 6 min 21 s
     - pass

Gate-level simulation
---------------------

``make gls`` runs the top-level smoke test on a netlist of the whole block
in four states, so every flop starts at X. The simulator reads the macro
models of ``dv/macros`` and the ASAP7 cell models from the platform's own
``verilog/stdcell`` folder, without their delays. ``dv/gls/gate_top.py``
renames the netlist's top and wraps it in a top of the RTL's name and
parameters, so the top-level testbench runs unchanged.

The netlist is not the flat one of ``make synth``. It is synthesized from the
same RTL, SDC and libraries into ``build/gls/synth``, but ``lk_sb`` and
``lk_dc`` keep their hierarchy and the ports of their text
(``GLS_KEEP``), each built in place with the timing of the whole block. The
L1 write monitor of the testbench binds to those ports as it does in RTL, so
the reference model sees every store buffer write into the L1 with its ROB
id, and the run fails if stores were committed while the monitor saw no
write. The smoke test runs with hot lines and repeated addresses
(``+HOT=50 +REPEAT=50 +OPS=40``), so that loads read stored data back from
the L1. With the monitor's reports dropped in a scratch copy of the
testbench, the same run flagged 6 of its loads and the missing writes, in RTL
and on this netlist alike. The unit checkers are still left out.

Because nothing is optimized across the two kept borders, this netlist times
differently from the flat one. On the release RTL its ``summary.txt`` gives
a worst setup slack of +57.3 ps (710,617 cells), and the estimate of the
layout meets the clock with 5 ps to spare. The timing figures of the block
remain those of the flat ``make synth``.

``make gls-reset`` runs the same test with two more resets in mid-run. The
checker ``dv/gls/lk_reset_x_chk.sv`` is bound to the top in both runs and
flags any unknown bit of the control outputs (every ``*_valid`` and
``*_ready`` output) in the 64 cycles after each release of reset. The run
passes only where the test passes, it checked at least one cycle and it
found no unknown bit.

.. list-table::
   :header-rows: 1

   * - Target
     - Run
     - Result
     - Time
   * - ``make gls``
     - smoke test, seed 1, 472 cycles, 42 loads checked by the reference
       model, 29 L1 writes seen by the monitor
     - pass
     - 20 s
   * - ``make gls-reset``
     - the same test with two resets, seed 1, 407 cycles, 27 loads checked,
       3 L1 writes seen, 132 cycles checked after the releases
     - pass, no unknown control output
     - 17 s

The reset check can fail. With one bit of ``pred_valid`` driven to X in a
copy of the wrapper, it flagged all 132 cycles.
