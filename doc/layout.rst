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
  and the netlist as ``SYNTH_NETLIST_FILES``, in ``build/pnr/<unit>/flow``,
  with a hook before the clock tree that starts the timing of the
  asynchronous pins (see Reset timing);
- the equivalence check of ``6_final.v`` against the RTL of the unit, with
  the synthesis stages as hints, in ``build/pnr/<unit>/equiv``;
- ``syn/layout_check.py``, which prints one line per unit.

The config sets the slow and fast corners (``WC`` and ``BC``), the RAM
macros that the L1 data banks, the L1 tag copies and the SSIT use, a halo of
2 um around each macro and a core at 45 % utilization.

The SDC has a 3,125 ps clock with 50 ps of setup and 10 ps of hold
uncertainty. The ports are timed against a virtual clock of the same period.
Every input other than ``clk`` arrives at most 1,250 ps and at least 156 ps
after the edge, and every output is due 1,875 ps after it. The minimum input
delay is the hold requirement that doc/interface.rst places on the core. It
is about 100 ps more than the clock-to-output delay of one ASAP7 flop at the
fast corner (33.8 to 51.6 ps for a DFFHQNx1 at 5 to 40 fF), so the core must
add delay behind a flop that drives one of our inputs.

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

Reset timing
------------

In the whole block ``rst_n`` feeds only the reset synchronizer, which
releases every other flop two edges after ``rst_n`` rises. All flops leave
reset in the same cycle only if that release meets recovery and removal at
each of the block's asynchronous pins, about 26,600 of them. In a unit layout
the unit's ``rst_n`` is this synchronized reset.

- The SDC makes ``rst_n`` a false path only into the synchronizer, which it
  finds by its instance name ``u_reset_sync``. No unit has that instance, so
  a unit's ``rst_n`` takes the port budget of every other input (at most
  1,250 ps and at least 156 ps after the edge).
- The SDC also makes every asynchronous pin a false path, because synthesis
  times no recovery or removal check and the reset net is unbuffered until
  placement repairs it. On ``lk_regs`` (2,386 asynchronous pins), recovery
  after the floorplan is -1,793 ps at the slow corner and +1,419 ps after
  placement.
- A hook before the clock tree (``PRE_CTS_TCL``, ``syn/layout_async_pins.tcl``)
  takes the second exception back. Each later step reads the constraints that
  the step before it wrote, so the clock tree's repair, global route and
  sign-off all time recovery and removal. ``3_place.sdc`` still holds the
  exception, and ``4_cts.sdc`` and every later SDC have none.
- Sign-off reports recovery and removal at both corners as sections of their
  own, beside the count of asynchronous pins.

What is timed is therefore the path from each unit's ``rst_n`` port, through
the buffers that the layout puts on it, to every asynchronous pin of the unit.
The whole block is never laid out, so the distribution of the synchronized
reset from the synchronizer to the units is timed by no step. The unit
layouts cover it only as a budget: the reset tree of the block must bring the
release to every unit port between 156 ps and 1,250 ps after the clock edge,
at both corners, and nothing checks that it does. Nor is the reset timed
between the parts of a unit that is laid out by parts. The path from
``rst_n`` into the synchronizer is asynchronous by design and stays untimed.

Pass rule
---------

A unit passes when all of these hold, as read from the flow's own reports
(``6_signoff.rpt``, written by the hook ``syn/layout_signoff.tcl``, and the
router's ``5_route_drc.rpt`` and ``6_drc.rpt``):

- every signal net with two or more pins has routed wire;
- the router's DRC and the final DRC find no violation;
- the worst setup, hold, recovery and removal slacks are 0 ps or more at
  both the ``WC`` and the ``BC`` corner, from parasitics extracted from the
  routed layout;
- the equivalence checker exits with 0.

A missing report, section or figure fails the unit. The recovery and removal
sections must hold paths of the path group ``asynchronous`` that end in a
check of their own kind, and the setup and hold sections none of that group.
A unit with no asynchronous pin passes these checks only if its report counts
0 pins and each of the four sections says so.

The check can fail. With a scratch copy of the SDC that puts ``rst_n``
3,300 ps after the edge, ``lk_dis_store`` failed with a recovery slack of
-155.6 ps at ``WC`` and -189.7 ps at ``BC``. Copies of a passing report
without its ``BC`` removal section, or counting 0 asynchronous pins beside
recovery paths, failed too.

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

These figures come from ``make pnr`` over every unit of ``PNR_UNITS`` once
recovery and removal were part of sign-off, with two layouts side by side on
three cores each. ``lk_tlb_port`` stopped in the hook before the clock tree,
which did not yet skip a unit without asynchronous pins, and was laid out
again with ``make pnr-unit``. ``lk_lq_entries.lq8``, ``lk_dc_svc``,
``lk_dc_drain`` and ``lk_sb_drain`` were laid out again by ``make pnr`` once
their RTL changes were in, and ``lk_rpl`` by ``make pnr-unit`` on three cores
after its last change. No other unit's logic has changed since its layout, so
every figure below is of the logic and config now in the repository.

The predictor's SSIT macros have their M4 pins flush with the macro edge,
0.024 um from the macro's own supply rails. With the common settings the
router dropped vias from M5 onto these pins, and its M4 patches came within
spacing of the rails or shorted to them (12 faults on this RTL, 317 on the
RTL before). For ``lk_mdp`` alone, ``syn/macro_pin_keepout.tcl`` therefore
blocks M5 along the pin edges of the macros before global route, leaving
the supply straps that cross them clear, and the route then closes. A 4 um
macro halo instead left 589 faults.
Every layout routes with no unrouted net and no DRC violation, meets setup,
hold, recovery and removal at both corners, and every routed netlist was
proved equal to its RTL. The worst slacks are those of
``lk_dis_filter.flt256`` for setup (+12.4 ps at ``WC``) and of ``lk_agu`` for
hold (+9.8 ps at ``BC``) and removal (+49.2 ps at ``WC``).

Cells are those of the netlist from synthesis and of the routed netlist,
slacks are the worst of each corner in ps, and the time is that of the flow
alone, on three cores of a machine shared with other runs. The 41 flows took
48 min 24 s together.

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
     - 6,859
     - 0
     - 0
     - 205.7
     - 69.7
     - 397.5
     - 27.2
     - pass
     - 58 s
     - pass
   * - ``lk_regs``
     - 6,137
     - 6,709
     - 0
     - 0
     - 1170.9
     - 67.6
     - 1514.6
     - 29.5
     - pass
     - 42 s
     - pass
   * - ``lk_agu``
     - 9,262
     - 12,931
     - 0
     - 0
     - 22.3
     - 38.1
     - 302.7
     - 9.8
     - pass
     - 1 min 07 s
     - pass
   * - ``lk_rpl``
     - 11,798
     - 13,268
     - 0
     - 0
     - 183.4
     - 51.6
     - 387.4
     - 18.1
     - pass
     - 1 min 04 s
     - pass
   * - ``lk_mdp``
     - 13,794
     - 15,392
     - 0
     - 0
     - 227.4
     - 51.1
     - 492.6
     - 15.8
     - pass
     - 1 min 34 s
     - pass
   * - ``lk_fwd.sq24``
     - 24,946
     - 42,929
     - 0
     - 0
     - 378.3
     - 58.3
     - 1119.3
     - 21.5
     - pass
     - 2 min 36 s
     - pass
   * - ``lk_sq.sq24``
     - 29,264
     - 37,196
     - 0
     - 0
     - 155.2
     - 21.3
     - 359.8
     - 32.0
     - pass
     - 1 min 52 s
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
     - 56 s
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
     - 1 min 43 s
     - pass
   * - ``lk_tlb_walk``
     - 3,697
     - 4,413
     - 0
     - 0
     - 357.6
     - 65.4
     - 469.2
     - 28.2
     - pass
     - 1 min 19 s
     - pass
   * - ``lk_tlb_repl``
     - 1,992
     - 2,326
     - 0
     - 0
     - 32.7
     - 166.4
     - 304.7
     - 85.6
     - pass
     - 48 s
     - pass
   * - ``lk_dis_filter.flt256``
     - 24,758
     - 28,657
     - 0
     - 0
     - 12.4
     - 92.4
     - 292.2
     - 38.2
     - pass
     - 2 min 50 s
     - pass
   * - ``lk_dis_rm_count``
     - 3,220
     - 3,722
     - 0
     - 0
     - 838.2
     - 154.2
     - 1360.7
     - 74.8
     - pass
     - 42 s
     - pass
   * - ``lk_dis_queue``
     - 3,569
     - 4,126
     - 0
     - 0
     - 76.6
     - 61.2
     - 338.3
     - 22.9
     - pass
     - 53 s
     - pass
   * - ``lk_dis_store``
     - 487
     - 702
     - 0
     - 0
     - 152.6
     - 52.4
     - 371.6
     - 17.8
     - pass
     - 31 s
     - pass
   * - ``lk_dis_viol``
     - 695
     - 932
     - 0
     - 0
     - 30.0
     - 78.1
     - 312.2
     - 30.6
     - pass
     - 56 s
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
     - 29 s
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
     - 28 s
     - pass
   * - ``lk_sb_release``
     - 6,065
     - 8,307
     - 0
     - 0
     - 99.3
     - 79.4
     - 345.2
     - 31.6
     - pass
     - 1 min 49 s
     - pass
   * - ``lk_sb_entry``
     - 2,924
     - 5,479
     - 0
     - 0
     - 1429.4
     - 71.4
     - 1637.9
     - 28.1
     - pass
     - 1 min 00 s
     - pass
   * - ``lk_sb_drain``
     - 16,526
     - 29,753
     - 0
     - 0
     - 164.1
     - 69.6
     - 372.8
     - 26.8
     - pass
     - 1 min 08 s
     - pass
   * - ``lk_sb_atomic``
     - 3,350
     - 6,630
     - 0
     - 0
     - 230.8
     - 71.8
     - 403.5
     - 27.4
     - pass
     - 56 s
     - pass
   * - ``lk_lq_age``
     - 21,037
     - 29,439
     - 0
     - 0
     - 1365.7
     - 69.1
     - 1613.3
     - 34.1
     - pass
     - 1 min 36 s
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
     - 47 s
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
     - 1 min 03 s
     - pass
   * - ``lk_lq_retire.lq32``
     - 12,468
     - 15,144
     - 0
     - 0
     - 23.3
     - 103.5
     - 302.3
     - 48.1
     - pass
     - 1 min 26 s
     - pass
   * - ``lk_lq_scam.lq32``
     - 12,066
     - 19,305
     - 0
     - 0
     - 590.9
     - 158.3
     - 1253.1
     - 81.3
     - pass
     - 1 min 24 s
     - pass
   * - ``lk_lq_lcam.lq32``
     - 12,873
     - 19,610
     - 0
     - 0
     - 486.0
     - 93.8
     - 1187.2
     - 39.0
     - pass
     - 1 min 21 s
     - pass
   * - ``lk_lq_entries.lq8``
     - 17,554
     - 21,233
     - 0
     - 0
     - 213.9
     - 56.4
     - 398.5
     - 24.8
     - pass
     - 1 min 13 s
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
     - 55 s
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
     - 46 s
     - pass
   * - ``lk_dc_state``
     - 22,948
     - 25,190
     - 0
     - 0
     - 83.0
     - 49.4
     - 330.8
     - 11.7
     - pass
     - 2 min 37 s
     - pass
   * - ``lk_dc_svc``
     - 7,102
     - 9,983
     - 0
     - 0
     - 200.5
     - 51.6
     - 396.1
     - 17.7
     - pass
     - 33 s
     - pass
   * - ``lk_dc_mshr``
     - 29,864
     - 34,028
     - 0
     - 0
     - 46.9
     - 47.4
     - 312.6
     - 28.5
     - pass
     - 2 min 13 s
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
     - 56 s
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
     - 52 s
     - pass
   * - ``lk_dc_fill``
     - 1,115
     - 1,707
     - 0
     - 0
     - 77.5
     - 60.1
     - 337.5
     - 22.1
     - pass
     - 45 s
     - pass
   * - ``lk_dc_wb``
     - 5,164
     - 9,195
     - 0
     - 0
     - 1245.8
     - 83.4
     - 1529.8
     - 33.9
     - pass
     - 1 min 03 s
     - pass
   * - ``lk_dc_snoop``
     - 6,728
     - 10,868
     - 0
     - 0
     - 244.3
     - 59.4
     - 420.4
     - 22.2
     - pass
     - 1 min 02 s
     - pass
   * - ``lk_dc_drain``
     - 15,589
     - 20,415
     - 0
     - 0
     - 51.6
     - 26.6
     - 314.9
     - 25.1
     - pass
     - 43 s
     - pass
   * - ``lk_dc_l2``
     - 1,829
     - 2,863
     - 0
     - 0
     - 398.3
     - 77.7
     - 489.5
     - 30.9
     - pass
     - 46 s
     - pass

The reset figures of the same runs are below, timed from each unit's
``rst_n`` port. Recovery has at least 1.5 ns to spare, because the reset
arrives 1,250 ps after the edge at the latest. Removal is the closer check,
at 49.2 ps or more. ``lk_tlb_port`` is combinational logic alone, and
``lk_dc_banks`` and ``lk_dc_tags`` hold only the RAM macros and their
wrappers, so these three have no asynchronous pin.

.. list-table::
   :header-rows: 1

   * - Unit
     - Asynchronous pins
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
   * - ``lk_alloc``
     - 1,166
     - 1543.5
     - 84.0
     - 1695.9
     - 108.8
   * - ``lk_regs``
     - 2,386
     - 1618.9
     - 90.0
     - 1736.0
     - 104.4
   * - ``lk_agu``
     - 52
     - 1788.7
     - 49.2
     - 1826.7
     - 80.5
   * - ``lk_rpl``
     - 1,806
     - 1547.1
     - 86.6
     - 1700.4
     - 106.2
   * - ``lk_mdp``
     - 266
     - 1710.0
     - 86.0
     - 1776.4
     - 106.8
   * - ``lk_fwd.sq24``
     - 188
     - 1538.6
     - 115.4
     - 1697.3
     - 118.3
   * - ``lk_sq.sq24``
     - 2,646
     - 1555.6
     - 53.7
     - 1714.5
     - 80.5
   * - ``lk_tlb_entry``
     - 2
     - 1858.8
     - 93.0
     - 1843.0
     - 113.9
   * - ``lk_tlb_port``
     - 0
     - none
     - none
     - none
     - none
   * - ``lk_tlb_walk``
     - 196
     - 1660.3
     - 83.6
     - 1753.7
     - 110.2
   * - ``lk_tlb_repl``
     - 100
     - 1726.2
     - 124.3
     - 1778.2
     - 129.8
   * - ``lk_dis_filter.flt256``
     - 1,558
     - 1502.6
     - 98.2
     - 1685.5
     - 104.5
   * - ``lk_dis_rm_count``
     - 200
     - 1722.2
     - 122.4
     - 1782.8
     - 126.8
   * - ``lk_dis_queue``
     - 240
     - 1753.3
     - 86.7
     - 1796.4
     - 112.8
   * - ``lk_dis_store``
     - 6
     - 1869.0
     - 83.0
     - 1848.0
     - 110.0
   * - ``lk_dis_viol``
     - 10
     - 1858.6
     - 92.2
     - 1843.6
     - 114.5
   * - ``lk_sb_hold``
     - 444
     - 1689.9
     - 137.2
     - 1764.9
     - 138.2
   * - ``lk_sb_order``
     - 94
     - 1735.8
     - 88.5
     - 1787.6
     - 115.5
   * - ``lk_sb_release``
     - 1,066
     - 1650.4
     - 91.1
     - 1751.2
     - 109.8
   * - ``lk_sb_entry``
     - 18
     - 1843.9
     - 97.4
     - 1842.5
     - 113.0
   * - ``lk_sb_drain``
     - 106
     - 1742.6
     - 151.8
     - 1809.0
     - 120.9
   * - ``lk_sb_atomic``
     - 28
     - 1818.0
     - 89.6
     - 1831.0
     - 109.1
   * - ``lk_lq_age``
     - 10,224
     - 1552.1
     - 124.5
     - 1712.1
     - 113.7
   * - ``lk_lq_ring``
     - 36
     - 1858.9
     - 75.6
     - 1852.0
     - 103.7
   * - ``lk_lq_reissue.lq32``
     - 2
     - 1844.6
     - 109.9
     - 1837.8
     - 120.0
   * - ``lk_lq_retire.lq32``
     - 116
     - 1746.8
     - 94.5
     - 1803.6
     - 108.9
   * - ``lk_lq_scam.lq32``
     - 2
     - 1858.5
     - 92.1
     - 1852.5
     - 101.7
   * - ``lk_lq_lcam.lq32``
     - 2,578
     - 1573.0
     - 121.4
     - 1724.0
     - 112.6
   * - ``lk_lq_entries.lq8``
     - 372
     - 1644.0
     - 96.0
     - 1741.5
     - 107.4
   * - ``lk_dc_banks``
     - 0
     - none
     - none
     - none
     - none
   * - ``lk_dc_tags``
     - 0
     - none
     - none
     - none
     - none
   * - ``lk_dc_state``
     - 5,926
     - 1564.0
     - 105.4
     - 1712.0
     - 103.1
   * - ``lk_dc_svc``
     - 682
     - 1719.3
     - 84.1
     - 1781.9
     - 105.9
   * - ``lk_dc_mshr``
     - 284
     - 1634.1
     - 87.1
     - 1751.0
     - 96.0
   * - ``lk_dc_lookup``
     - 18
     - 1860.1
     - 88.2
     - 1847.7
     - 112.1
   * - ``lk_dc_arb``
     - 48
     - 1797.5
     - 139.4
     - 1816.7
     - 137.7
   * - ``lk_dc_fill``
     - 234
     - 1719.4
     - 116.2
     - 1782.6
     - 126.5
   * - ``lk_dc_wb``
     - 48
     - 1849.7
     - 83.9
     - 1846.9
     - 107.0
   * - ``lk_dc_snoop``
     - 782
     - 1539.2
     - 105.3
     - 1704.5
     - 111.6
   * - ``lk_dc_drain``
     - 502
     - 1631.4
     - 87.4
     - 1750.1
     - 99.9
   * - ``lk_dc_l2``
     - 598
     - 1649.8
     - 95.0
     - 1749.8
     - 117.2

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
differently from the flat one. On the current RTL its ``summary.txt`` gives
a worst setup slack of +57.5 ps (712,897 cells), and the estimate of the
layout meets the clock with 1 ps to spare. The timing figures of the block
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
     - 24 s
   * - ``make gls-reset``
     - the same test with two resets, seed 1, 407 cycles, 27 loads checked,
       3 L1 writes seen, 132 cycles checked after the releases
     - pass, no unknown control output
     - 25 s

The reset check can fail. With one bit of ``pred_valid`` driven to X in a
copy of the wrapper, it flagged all 132 cycles.
