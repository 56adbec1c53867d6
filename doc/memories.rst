Memories
========

Every RAM in the design is an instance of one of two wrappers in
``rtl/common``. A wrapper of 4,096 bits or less holds its array in flops. A
larger one tiles ASAP7 macros across its width and depth. Both forms have the
same ports and the same cycle behaviour, and a unit cannot tell which form
it got.

Wrappers
--------

Both wrappers take ``WIDTH`` and ``DEPTH`` and have no reset. The array
contents and the read data are unknown until written and read.

``lk_ram_sp`` has one port that does a read or a write per cycle. It is
backed by ``fakeram_256x64``, which has no write mask.

======= ============= === ==========================================
Signal  Width         Dir Meaning
======= ============= === ==========================================
clk     1             in  clock
en      1             in  access this cycle
write   1             in  write when ``en`` is high, else read
addr    log2(DEPTH)   in  word address
wdata   WIDTH         in  write data, all bits written
rdata   WIDTH         out read data in the cycle after a read
======= ============= === ==========================================

``lk_ram_1r1w`` has a read port and a write port that both work every cycle.
It is backed by ``fakeregfile_64x64`` or ``fakeregfile_128x64``.

======= ============= === ==========================================
Signal  Width         Dir Meaning
======= ============= === ==========================================
clk     1             in  clock, to both ports of the macros
rd_en   1             in  read this cycle
rd_addr log2(DEPTH)   in  read address
rd_data WIDTH         out read data in the cycle after a read
wr_en   1             in  write this cycle
wr_addr log2(DEPTH)   in  write address
wr_data WIDTH         in  write data, all bits written
======= ============= === ==========================================

Read data changes only in the cycle after a read. It holds through idle
cycles and, on the single-port wrapper, through write cycles. Where the depth
is tiled, the row select is registered with the read, so the hold also holds
across rows.

Read during write
-----------------

On ``lk_ram_1r1w``, a read of the address that is written in the same cycle
returns the old word, and the new word is seen by reads from the next cycle
on. Reads and writes to different addresses do not interact. The Liberty views
of the register files do not say what a same-address read returns, so the
old word is our assumption. The macro models and the flop form both follow
it, and a unit that needs the new word must bypass the array itself.

Mapping
-------

An array above 4,096 bits maps as follows, and any other size stops
elaboration with an error naming a missing module
(``lk_ram_sp_size_has_no_macro`` or ``lk_ram_1r1w_size_has_no_macro``). We
chose that over a silent fallback to flops because a large flop array would
only show up later as area and timing.

- ``lk_ram_sp``: ``WIDTH`` a multiple of 64 and ``DEPTH`` a multiple of 256,
  tiled with ``fakeram_256x64``.
- ``lk_ram_1r1w``: ``WIDTH`` a multiple of 64, tiled with
  ``fakeregfile_128x64`` when ``DEPTH`` is a multiple of 128, else with
  ``fakeregfile_64x64`` when it is a multiple of 64.

The arrays of the design map to these macros:

========================= ================= ========== ==================== =====
Array                     Wrapper           Size       Macro                Count
========================= ================= ========== ==================== =====
L1 data, one per bank/way ``lk_ram_sp``     256 x 64   fakeram_256x64       32
L1 tags, three copies     ``lk_ram_1r1w``   64 x 448   fakeregfile_64x64    21
SSIT, one per alloc lane  ``lk_ram_1r1w``   128 x 64   fakeregfile_128x64   4
========================= ================= ========== ==================== =====

A tag copy is seven macros wide. The SSIT keeps eight entries per 64-bit
word, so its 1,024 entries fit one 128 x 64 macro per copy.

All three macros have a clock-to-output delay of 218 ps and a setup time of
50 ps in their Liberty views. The register files' ``wmask_in`` is tied high.

Macro models
------------

``dv/macros`` holds our behavioural models of the three macros, with the
module and pin names of the Liberty and LEF views of the PDK. Simulation
file lists take them from ``dv/macros/macros.f``. They are not part of the
shipped file lists, because synthesis and layout use the Liberty and LEF
views. The models set the output to unknown on an unknown enable and set
the whole array to unknown on a write with an unknown address or enable,
which makes such faults show in simulation.

Verification
------------

The unit tests ``dv/unit/ram_sp`` and ``dv/unit/ram_1r1w`` run 20,000 cycles
of random traffic against an array model after writing every word once. They
compare the read data in every cycle after the first read, which also covers
the hold between reads. The 1R1W test makes about a quarter of its reads hit
the address written in the same cycle. Each test also refers to the expected
flop array or last macro tile by hierarchical name, so a size that takes the
wrong path fails to elaborate. The test list runs both wrappers in flops, on
one macro, tiled in width, tiled in depth and tiled in both, and runs
``lk_ram_1r1w`` at the tag copy size of 64 x 448.

That an unmapped size stops elaboration is not in the test list, because a
run that must fail to build does not fit it. It was checked with the
simulator, Verilator, slang and the elaboration check on a single-port array
of 100 x 64 and a 1R1W array of 64 x 100.
