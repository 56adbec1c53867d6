Layout
======

The block is placed and routed in ASAP7 by the stock OpenROAD flow, one unit
at a time. The whole block synthesizes to about 688,000 cells, far past the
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
clock and separate minimum and maximum delays on every port. Its reset and
asynchronous pins are false paths, because the reset is only buffered when
the clock tree is built, so only data pins are timed.

Internal units have far more pins for their size than a block with real
ports would, and the pin placer stops where the edge has fewer places than
pins. Pins therefore take every track of the edge. The units with the most
pins per cell also take a second pin layer at each edge and a larger core,
``lk_sb_drain`` and ``lk_sb_atomic`` at 10 % utilization, ``lk_fwd`` at
20 %, and ``lk_sq``, ``lk_tlb_port``, ``lk_sb_entry``, ``lk_sb_release``,
``lk_dc_arb``, ``lk_dc_drain``, ``lk_dc_lookup``, ``lk_dc_snoop`` and
``lk_dc_wb`` at 30 %.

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
     - 5,905 to 13,011
     - full size
   * - ``lk_fwd``
     - 40,574
     - ``SQ_ENTRIES`` = 24 (variant ``sq24``), 26,158 cells
   * - ``lk_sq``
     - 76,081
     - ``SQ_ENTRIES`` = 24 (variant ``sq24``), 27,570 cells
   * - ``lk_dc``
     - 92,524
     - by parts, each part top at full size
   * - ``lk_tlb``
     - 40,486
     - by parts, each part top at full size
   * - ``lk_sb``
     - 78,722
     - by parts, each part top at full size
   * - ``lk_dis``
     - 104,627
     - by parts, the filter at ``FLT_COUNTERS`` = 256 (variant ``flt256``) and
       the others at full size
   * - ``lk_lq``
     - 196,500
     - by parts, the entry-sized parts at ``LQ_ENTRIES`` = 32 (variant
       ``lq32``) and the entry array at ``LQ_ENTRIES`` = 8 (``lq8``)

Cell counts are those of the netlist from synthesis, to which the limit
applies. The routed netlist has more, mostly the buffers that the flow puts on
every port and on long wires. A size variant is one of the sizes that
``make lint`` and ``make elab`` already check, and the smallest that brings a
unit under the limit is used. The LQ's entry array is the exception: it has
44,087 cells at 32 entries, so it is laid out at 8 entries, the size of the
LQ unit test and of the formal proofs, which ``make lint`` does not build.

Where no size variant brings a unit under the limit, we lay out its sub-module
tops: the twelve parts of ``lk_dc`` (``lk_dc_banks`` to ``lk_dc_l2``), the four
of ``lk_tlb`` (one of its 48 entries, one lookup port, the walk control and
the replacement) and the four of ``lk_dis`` (the filter of one thread, the
probe queue, the store probe and the violation choice), and the six of
``lk_sb`` (one of its 16 entries, the release, the drain, the atomic unit,
the hold and the order), and the seven of ``lk_lq`` (the age matrix, one
thread's ring, the re-issue pick, the retire and removal walk, the store and
line CAMs, and the entry array). ``lk_dis`` at its
smallest variant still has 57,163 cells, and one filter at full size about
47,000, so the filter is laid out at 256 counters. Each part's ports are timed
with the block's port budget from the SDC, which is not their real budget, and
the logic of the unit top itself and the wires between its parts are not laid
out.

Results
-------

These figures come from ``make pnr-unit`` on each unit of ``PNR_UNITS``.
The LQ parts, ``lk_sb_atomic``, and the units whose RTL changed in the last
timing round (``lk_regs``, ``lk_agu``, ``lk_sq``, ``lk_dis_queue``,
``lk_dc_state`` and ``lk_dc_svc``) were laid out on the current RTL. The
other units were laid out on the RTL before that round, whose sources for
them are unchanged except for a shared include that gained a function. A
complete ``make pnr`` on the current RTL has not been run. Every layout is
routed with no unrouted net and no DRC violation, and every routed netlist
was proved equal to its RTL. 36 of the 40 units and parts pass. The four
timing misses (``lk_dc_svc``, ``lk_sb_drain``, ``lk_sb_atomic`` and
``lk_lq_retire``) are paths from a part's inputs to its outputs, which the
block's port budget leaves a fifth of the period. The known issues list
gives them.
Cells are those of the netlist from synthesis and of the routed netlist,
slacks are the worst of each corner in ps, and the time is that of the flow
alone, on four cores of a machine shared with other runs.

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
     - 5,905
     - 6,630
     - 0
     - 0
     - 183.8
     - 84.9
     - 425.4
     - 37.8
     - pass
     - 1 min 59 s
     - pass
   * - ``lk_regs``
     - 5,957
     - 6,565
     - 0
     - 0
     - 1206.4
     - 74.6
     - 1566.4
     - 40.3
     - pass
     - 1 min 26 s
     - pass
   * - ``lk_agu``
     - 9,042
     - 12,786
     - 0
     - 0
     - 44.4
     - 47.8
     - 340.9
     - 17.9
     - pass
     - 1 min 30 s
     - pass
   * - ``lk_rpl``
     - 11,668
     - 13,093
     - 0
     - 0
     - 58.4
     - 59.7
     - 349.5
     - 25.5
     - pass
     - 4 min 30 s
     - pass
   * - ``lk_mdp``
     - 13,011
     - 14,615
     - 0
     - 0
     - 121.3
     - 72.4
     - 509.3
     - 16.5
     - pass
     - 8 min 12 s
     - pass
   * - ``lk_fwd.sq24``
     - 26,158
     - 44,040
     - 0
     - 0
     - 454.4
     - 62.3
     - 1178.8
     - 28.0
     - pass
     - 8 min 30 s
     - pass
   * - ``lk_sq.sq24``
     - 28,013
     - 35,943
     - 0
     - 0
     - 43.0
     - 38.8
     - 333.8
     - 39.7
     - pass
     - 2 min 48 s
     - pass
   * - ``lk_lq_age``
     - 20,967
     - 28,883
     - 0
     - 0
     - 1323.5
     - 96.9
     - 1620.7
     - 45.7
     - pass
     - 2 min 44 s
     - pass
   * - ``lk_lq_ring``
     - 2,887
     - 3,108
     - 0
     - 0
     - 195.7
     - 104.8
     - 419.3
     - 51.0
     - pass
     - 1 min 31 s
     - pass
   * - ``lk_lq_reissue.lq32``
     - 1,742
     - 5,023
     - 0
     - 0
     - 209.2
     - 77.4
     - 425.0
     - 36.0
     - pass
     - 1 min 30 s
     - pass
   * - ``lk_lq_retire.lq32``
     - 7,394
     - 11,083
     - 0
     - 0
     - -105.7
     - 146.6
     - 260.9
     - 103.7
     - fail
     - 3 min 13 s
     - setup miss
   * - ``lk_lq_scam.lq32``
     - 12,088
     - 19,345
     - 0
     - 0
     - 549.5
     - 167.9
     - 1244.6
     - 87.5
     - pass
     - 3 min 4 s
     - pass
   * - ``lk_lq_lcam.lq32``
     - 13,176
     - 19,862
     - 0
     - 0
     - 474.3
     - 82.9
     - 1204.8
     - 38.4
     - pass
     - 2 min 24 s
     - pass
   * - ``lk_lq_entries.lq8``
     - 17,509
     - 21,225
     - 0
     - 0
     - 238.0
     - 74.6
     - 442.7
     - 39.7
     - pass
     - 2 min 25 s
     - pass
   * - ``lk_tlb_entry``
     - 672
     - 1,022
     - 0
     - 0
     - 174.2
     - 88.5
     - 415.4
     - 41.1
     - pass
     - 1 min 08 s
     - pass
   * - ``lk_tlb_port``
     - 1,019
     - 3,120
     - 0
     - 0
     - 70.0
     - 168.8
     - 357.1
     - 162.3
     - pass
     - 1 min 45 s
     - pass
   * - ``lk_tlb_walk``
     - 3,696
     - 4,434
     - 0
     - 0
     - 450.4
     - 67.0
     - 540.8
     - 38.0
     - pass
     - 1 min 35 s
     - pass
   * - ``lk_tlb_repl``
     - 1,919
     - 2,261
     - 0
     - 0
     - 49.3
     - 173.2
     - 339.5
     - 93.0
     - pass
     - 1 min 34 s
     - pass
   * - ``lk_dis_filter.flt256``
     - 27,634
     - 31,717
     - 0
     - 0
     - 53.9
     - 93.9
     - 347.8
     - 48.4
     - pass
     - 6 min 18 s
     - pass
   * - ``lk_dis_queue``
     - 3,583
     - 4,112
     - 0
     - 0
     - 132.2
     - 73.0
     - 387.0
     - 33.7
     - pass
     - 1 min 23 s
     - pass
   * - ``lk_dis_store``
     - 474
     - 698
     - 0
     - 0
     - 202.0
     - 58.5
     - 420.7
     - 26.6
     - pass
     - 2 min 49 s
     - pass
   * - ``lk_dis_viol``
     - 762
     - 1,002
     - 0
     - 0
     - 34.9
     - 70.6
     - 335.1
     - 32.2
     - pass
     - 3 min 49 s
     - pass
   * - ``lk_sb_hold``
     - 1,199
     - 1,577
     - 0
     - 0
     - 1317.6
     - 99.6
     - 1611.6
     - 45.0
     - pass
     - 3 min 30 s
     - pass
   * - ``lk_sb_order``
     - 555
     - 849
     - 0
     - 0
     - 168.3
     - 88.7
     - 409.0
     - 41.2
     - pass
     - 3 min 16 s
     - pass
   * - ``lk_sb_release``
     - 5,972
     - 8,219
     - 0
     - 0
     - 67.1
     - 89.0
     - 355.6
     - 41.3
     - pass
     - 2 min 32 s
     - pass
   * - ``lk_sb_entry``
     - 2,789
     - 5,812
     - 0
     - 0
     - 1466.7
     - 89.5
     - 1687.8
     - 41.4
     - pass
     - 1 min 18 s
     - pass
   * - ``lk_sb_drain``
     - 14,351
     - 27,102
     - 0
     - 0
     - -117.4
     - 96.3
     - 255.7
     - 44.8
     - exit 0;
     - 4 min 13 s
     - setup miss
   * - ``lk_sb_atomic``
     - 8,377
     - 20,040
     - 0
     - 0
     - -429.5
     - 100.1
     - 97.0
     - 46.6
     - fail
     - 2 min 10 s
     - setup miss
   * - ``lk_dc_banks``
     - 32
     - 6,502
     - 0
     - 0
     - 1348.0
     - 45.2
     - 1477.2
     - 52.3
     - pass
     - 5 min 32 s
     - pass
   * - ``lk_dc_tags``
     - 22
     - 4,086
     - 0
     - 0
     - 1378.6
     - 40.3
     - 1510.1
     - 67.3
     - pass
     - 2 min 14 s
     - pass
   * - ``lk_dc_state``
     - 21,125
     - 23,275
     - 0
     - 0
     - 90.1
     - 78.0
     - 359.8
     - 36.6
     - pass
     - 2 min 11 s
     - pass
   * - ``lk_dc_svc``
     - 7,327
     - 10,152
     - 0
     - 0
     - -277.6
     - 78.1
     - 183.6
     - 35.9
     - fail
     - 1 min 32 s
     - setup miss
   * - ``lk_dc_mshr``
     - 29,121
     - 32,897
     - 0
     - 0
     - 10.8
     - 47.0
     - 321.8
     - 36.0
     - pass
     - 5 min 28 s
     - pass
   * - ``lk_dc_lookup``
     - 1,666
     - 4,483
     - 0
     - 0
     - 538.2
     - 88.7
     - 583.9
     - 41.2
     - pass
     - 1 min 49 s
     - pass
   * - ``lk_dc_arb``
     - 1,259
     - 3,126
     - 0
     - 0
     - 76.2
     - 89.5
     - 359.9
     - 42.6
     - pass
     - 1 min 30 s
     - pass
   * - ``lk_dc_fill``
     - 1,106
     - 1,707
     - 0
     - 0
     - 82.7
     - 88.6
     - 366.6
     - 41.2
     - pass
     - 1 min 29 s
     - pass
   * - ``lk_dc_wb``
     - 5,160
     - 9,194
     - 0
     - 0
     - 1284.2
     - 93.6
     - 1577.9
     - 43.4
     - pass
     - 2 min 20 s
     - pass
   * - ``lk_dc_snoop``
     - 6,820
     - 10,913
     - 0
     - 0
     - 262.9
     - 84.1
     - 453.9
     - 37.5
     - pass
     - 3 min 04 s
     - pass
   * - ``lk_dc_drain``
     - 15,444
     - 20,336
     - 0
     - 0
     - 79.4
     - 40.8
     - 355.5
     - 36.8
     - pass
     - 3 min 01 s
     - pass
   * - ``lk_dc_l2``
     - 1,823
     - 2,840
     - 0
     - 0
     - 445.6
     - 88.9
     - 537.6
     - 41.0
     - pass
     - 1 min 32 s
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
differently from the flat one. Its ``summary.txt`` gives a worst setup slack
of -155.0 ps (703,630 cells, from ``u_sb/u_atomic`` to the store buffer's
entry data), and the estimate of the layout meets the clock with 27 ps to
spare. With only ``lk_dc`` kept the figures were -73.0 ps and 32 ps. The
timing figures of the block remain those of the flat ``make synth``.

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
     - smoke test, seed 1, 474 cycles, 42 loads checked by the reference
       model, 29 L1 writes seen by the monitor
     - pass
     - 78 s
   * - ``make gls-reset``
     - the same test with two resets, seed 1, 407 cycles, 27 loads checked,
       4 L1 writes seen, 132 cycles checked after the releases
     - pass, no unknown control output
     - 91 s

The reset check can fail. With one bit of ``pred_valid`` driven to X in a
copy of the wrapper, it flagged all 132 cycles.
