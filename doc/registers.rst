Lyskamm-LSQ registers
=====================

The register block (``lk_regs``) sits in the top level and holds one control
register, two read-only registers (configuration and status) and sixteen
32-bit event counters per thread. Software reaches it through the register
port, and the C header ``sw/lk_lsu_regs.h`` carries the same map as
``rtl/include/lk_regmap.vh``.

Access
------

The port has no ready, so every access is taken in the cycle it is offered.
There is one access per cycle, a read or a write.

- A write takes effect at the end of its cycle.
- A read in cycle c returns its data on ``reg_rdata`` in c+1. The value is the
  one the register held during c, so it includes every write and increment of
  earlier cycles and none of c.
- ``reg_rdata`` holds the last read data until the next read. It is zero after
  reset.
- Addresses are byte addresses and only the word-aligned addresses below are
  mapped. A read of any other address, misaligned ones included, returns zero.
- A write to the configuration or status register or to an unmapped address
  is ignored.
- Accesses offered while the block is in reset are ignored. The first cycle
  after reset takes an access like any later cycle.

The read data is picked by the address alone and registered in every cycle,
and a separate flop marks the read. ``reg_rdata`` shows the registered value
in the cycle after a read and its value of the cycle before otherwise,
so ``reg_valid`` and ``reg_write`` reach the read data only through that
flop.

Register map
------------

========================= ============ ====== ============= ==============================
Address                   Name         Access Reset         Fields
========================= ============ ====== ============= ==============================
0x000                     CONFIG       RO     build         see `CONFIG`_
0x004                     CONTROL      RW     0x0014_0001   see `CONTROL`_
0x008                     STATUS       RO     0             see `STATUS`_
0x100 + 0x40 t + 4 k      CNT t, k     RW     0             counter k of thread t, 31:0
========================= ============ ====== ============= ==============================

Thread 0's counters are at 0x100 to 0x13C and thread 1's at 0x140 to 0x17C.

CONFIG
~~~~~~

The fields give the size parameters of the build. The default build reads
0x0029_3848.

====== ========= ===================================
Bits   Field     Value
====== ========= ===================================
7:0    LQ        load queue entries (72)
15:8   SQ        store queue entries (56)
19:16  FLT_LOG2  log2 of filter counters per thread (9)
23:20  THREADS   hardware threads (2)
31:24  none      zero
====== ========= ===================================

CONTROL
~~~~~~~

Bits not listed read as zero and ignore writes.

====== ============= ====== ===============================================
Bits   Field         Reset  Effect
====== ============= ====== ===============================================
0      MDP_EN        1      store-set predictor on. With it clear no
                            allocation gets a dependence prediction
8+t    FULL_SEARCH   0      thread t runs in full-search mode, where every
                            probe of its filter searches the LQ, whatever
                            the counters say
20:16  SSIT_CLEAR    20     the SSIT is cleared every 2^N cycles, and never
                            when N is 0
====== ============= ====== ===============================================

The reset value of SSIT_CLEAR gives a clear about every 3.3 ms at 320 MHz.
The block drives the fields to the units as ``reg_mdp_enable``,
``reg_full_search[t]`` and ``reg_ssit_clear_log2``, straight from the
register, so a write in cycle c is seen by the units from c+1.

STATUS
~~~~~~

The status register shows state that the units keep, read straight from the
unit's register, so a read in cycle c returns the value the unit held during
c. Bits not listed read as zero.

====== ============= ===============================================
Bits   Field         Meaning
====== ============= ===============================================
t      FLT_MODE      thread t's filter is in full-search mode
                     because a counter saturated (``dis_flt_mode[t]``).
                     It clears when the thread has no load left in the
                     filter. CONTROL.FULL_SEARCH does not set it
====== ============= ===============================================

Counters
--------

Each counter is 32 bits, counts up and wraps to zero after 0xFFFF_FFFF
without any flag. A write loads the written value, so software clears a
counter by writing zero. The index k is the same for both threads.

===== =================== ======================================================
k     Name                Event
===== =================== ======================================================
0     LOADS               load written back with its data (a split load once)
1     STORES              store committed to the store buffer
2     REPLAY_BANK         load writeback with outcome replay, reason bank
3     REPLAY_TLB          replay, reason TLB miss
4     REPLAY_MSHR         replay, reason MSHRs full
5     REPLAY_STDATA       replay, reason store data missing
6     REPLAY_PARTIAL      replay, reason partial overlap
7     REPLAY_ATOMIC       replay, reason atomic
8     REPLAY_MISS         replay, reason parked on a line fill
9     REPLAY_PROBE        replay, reason line search pending
10    VIOLATIONS          ordering violation reported for the thread
11    FLUSHES             flush applied to the thread, core or violation
12    MISSES              load that missed the L1 and took or joined an MSHR
13    FLT_PROBES          probe of the thread's filter, from any source
14    LQ_SEARCHES         LQ search started for the thread (filter hit or
                          full-search mode)
15    NEEDLESS            LQ search that found no matching load
===== =================== ======================================================

The replay counters follow the order of the replay reason codes
(``LK_RPL_BANK`` to ``LK_RPL_PROBE``), so the counter of a reason r is
``LK_CNT_REPLAY_BANK + r``.

The top level takes the events from these signals:

- LOADS and the replay counters count the writebacks of the load pipes by
  their outcome and reason, up to two per cycle.
- STORES counts the SQ releases of kind STORE that the store buffer takes.
  SC and AMO are not counted.
- MISSES counts the load accesses with a translation whose L1 result in
  stage 4 is a miss with an MSHR, whatever the pipe decides for the load.
  A split load whose halves both miss counts twice, and a load that forwards
  all its bytes still counts when its L1 access took an MSHR.
- FLUSHES counts the kills of the flush controller, one per thread and
  cycle, so a core flush and a violation of one thread in one cycle count
  once.
- VIOLATIONS counts ``viol_valid``.
- FLT_PROBES, LQ_SEARCHES and NEEDLESS come from the disambiguation unit.

Event port
----------

The units report events on one flattened vector. Each counter has a 2-bit
field that gives its number of events in the cycle, from 0 to 3.

===================== ============================= === ==========================================
Signal                Width                         Dir Meaning
===================== ============================= === ==========================================
reg_event_inc         2 x 16 x 2 (64)               in  field of thread t, counter k at bits
                                                        2 (16 t + k) + 1 : 2 (16 t + k)
reg_mdp_enable        1                             out CONTROL.MDP_EN
reg_full_search       2                             out CONTROL.FULL_SEARCH, bit t for thread t
reg_ssit_clear_log2   5                             out CONTROL.SSIT_CLEAR
dis_flt_mode          2                             in  STATUS.FLT_MODE, bit t for thread t
===================== ============================= === ==========================================

The event vector is registered on entry, because it gathers signals from
every unit. Each counter is held as a low byte and a high part, and the
carry out of the low byte is registered and added to the high part in the
next cycle, so the address decode of a write steers only a byte adder. A
read adds the pending carry, so it returns the same value as a plain 32-bit
counter would. Events presented in cycle c are added at the end of c+1, and a
read in c+2 or later sees them. Events presented while the block is in reset
are dropped.

A write and an increment that meet on one counter both take effect, and no
event is lost. A counter written in cycle c ends the cycle at the written
value plus the events presented in c-1. Events presented in c and later are
added on top of the written value as usual.

Verification
------------

The unit test (``dv/unit/regs``) drives random register traffic and random
events on every counter field against a model written from this note. It
checks every read in the cycle after it and the hold of ``reg_rdata``
between reads, the control outputs in every cycle, reset values, every
increment value from 0 to 3 on every counter of both threads, writes that
meet an increment, wraps after writes near 0xFFFF_FFFF, reads of unmapped and
misaligned addresses, ignored writes, status reads with every value of
``dis_flt_mode``, and reset asserted in the middle of traffic with an access
in the first cycle after it. It runs at the default sizes and at the LQ, SQ
and filter sizes of the CI variants. The connection of the events of each
unit to the port is left to the top-level tests.
