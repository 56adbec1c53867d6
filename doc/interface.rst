Lyskamm-LSQ interface
=====================

``lk_lsu`` is the load-store unit of a two-thread RV64 core. The core
allocates queue entries at rename, issues loads, store addresses and store
data out of order, commits in order per thread and flushes per thread. The
LSU answers with load writebacks, store completions, ordered completions
(fences and atomics) and violations. Behind it sit a page-table walker and an
L2 that owns coherence. Everything runs on one clock (``clk``, 320 MHz) with
one active-low asynchronous reset (``rst_n``).

This note specifies the block as seen at its ports. The reference model and
the top-level tests are written from it. Where this note and the RTL
disagree, this note decides which is fixed. Encodings are the localparams of
``rtl/include/lk_defs.vh`` and sizes those of ``rtl/include/lk_sizes.vh``.

Parameters
----------

============== ======= ============ ================================
Parameter      Default CI variants  Note
============== ======= ============ ================================
LQ_ENTRIES     72      32, 96, 8    8 is the formal size
SQ_ENTRIES     56      24, 64, 6    6 is the formal size
FLT_COUNTERS   512     256, 2048    counters per thread filter
============== ======= ============ ================================

Reservations, shared pools and caps follow from the queue sizes
(``LK_LQ_RSV``, ``LK_LQ_CAP``, ``LK_LQ_MISS_CAP`` and the SQ equivalents).
At the default sizes a thread has 16 reserved LQ and 12 reserved SQ entries,
a cap of 56 and 44, and a cap of 26 and 20 while it holds more than three
MSHRs. The values at every size are tabled in the allocation note
(*Allocation and sharing control*, section Reservations, shared pool and
caps).

Conventions
-----------

- A cycle ends at a rising edge of ``clk``. "In cycle c" means the value is
  driven during c and sampled at the edge that ends c.
- Lane vectors are flattened with lane ``i`` in bits ``[i*W +: W]``. Thread
  vectors have thread 0 in bit 0. ``ld_ready`` is pipe-major, so bit
  ``p*2 + t`` is pipe ``p``, thread ``t``.
- A payload field is don't care while its valid is low and where the tables
  say it does not apply. Checkers ignore it.
- ROB ids are 8 bits per thread. Id ``a`` is older than id ``b`` when
  ``(b - a) mod 256`` lies in 1 to 127. The core keeps at most 128 ops per
  thread in flight (``LK_ROB_WINDOW``), so the compare is exact. Every
  committed op counts as older than every uncommitted op of its thread,
  whatever its ROB id, because the core may reuse an id once the op holding
  it commits. While a committed FENCE, LR, SC or AMO has not completed,
  every ROB id presented for its thread lies within the 128 ids that follow
  its own, because no younger op commits before then.
- An op of kind ``LK_KIND_STORE``, ``LK_KIND_FENCE``, ``LK_KIND_LR``,
  ``LK_KIND_SC`` or ``LK_KIND_AMO`` is a store-kind op. It takes an SQ entry.
  Only ``LK_KIND_LOAD`` takes an LQ entry.
- The VA of an access is ``base + sign_extend(offset)`` modulo 2^64.

Handshake
---------

Ports with a ready use valid/ready. A transfer happens when valid and the
matching ready are both high at a rising edge. The rules are:

- Every ready of the LSU is a register output. It never depends on a valid
  or payload of the same cycle.
- A core-side valid (alloc, issue) may be dropped or changed before it
  transfers. A valid offered while the ready is low is simply not taken.
- The requests of the LSU (``ptw_req``, ``l2_req``, ``snp_rsp``) and the
  snoop of the L2 (``snp``) hold valid and payload stable from the first
  cycle of valid until the transfer.
- Ports without a ready (writeback, store complete, ordered completion,
  commit, flush, violation, SFENCE.VMA, walker and L2 responses, registers)
  transfer in every cycle in which their valid is high. The receiver must
  take them.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

=========== ===== === =========================================
Signal      Width Dir Meaning
=========== ===== === =========================================
clk         1     in  core clock
rst_n       1     in  active-low reset, asserted asynchronously
=========== ===== === =========================================

The core must keep every input other than ``clk`` and ``rst_n`` stable in
the window below, and the LSU keeps every output stable in its window. Times
are from a rising edge of ``clk``.

======= ======================= ==========================
Ports   Stable from             Stable until
======= ======================= ==========================
inputs  1,250 ps after the edge 156 ps after the next edge
outputs 1,875 ps after the edge the next edge
======= ======================= ==========================

An ASAP7 flop's clock-to-output delay at the fast corner is only about 34 to
52 ps, so a core that drives an input straight from a flop must add delay on
that path to meet the input hold time.

Allocation
~~~~~~~~~~

Four lanes per cycle. Either thread may use any lane.

================= ================ === ======================================
Signal            Width            Dir Meaning
================= ================ === ======================================
alloc_valid       4                in  lane carries an op
alloc_thread      4 x 1            in  thread
alloc_kind        4 x 3            in  ``LK_KIND_*``
alloc_amo_op      4 x 4            in  ``LK_AMO_*``, AMO lanes only
alloc_aq          4                in  acquire bit, LR, SC and AMO only
alloc_rl          4                in  release bit, LR, SC and AMO only
alloc_rob         4 x 8            in  ROB id
alloc_pc          4 x 48           in  PC, returned with a violation
alloc_ready       2                out thread may allocate, per thread
alloc_lq          4 x LQ index     out LQ entry of a load lane, same cycle
alloc_sq          4 x SQ index     out SQ entry of a store-kind lane, same
                                       cycle
pred_valid        4                out lane's load has a predicted producer
                                       store, one cycle after the alloc
pred_sq           4 x SQ index     out SQ entry of that store
================= ================ === ======================================

Lane ``i`` transfers when ``alloc_valid[i]`` and
``alloc_ready[alloc_thread[i]]`` are high. A high ``alloc_ready[t]``
guarantees room for three loads and one store-kind op of thread ``t``, within
its cap and the free shared entries, so any legal group is taken whole.
``alloc_lq`` and ``alloc_sq`` may depend on the same cycle's valids and kinds,
and are meaningful only for lanes that transfer.

``alloc_ready[t]`` is low while thread ``t`` has fewer than three LQ or one SQ
entry available, counting entries whose filter removal after a flush is still
running as held. It is high within two cycles once that no longer holds. A
thread that holds at most ``LK_LQ_RSV - 3`` LQ entries and ``LK_SQ_RSV - 1``
SQ entries is never held low by its sibling.

``pred_valid[i]`` in cycle c+1 is high only if lane ``i`` transferred a load
in c and the store-set predictor names a producer. ``pred_sq[i]`` is then an
older store-kind op of the same thread that was in the SQ at the alloc. The
core should not issue the load before that store's ``sta`` transfer. The
prediction is advice. A load issued earlier executes correctly and can cause
a violation. With the predictor disabled in the register block,
``pred_valid`` stays low. A prediction reported in the cycle of a flush that
discards its load is ignored by the core.

Load issue
~~~~~~~~~~

One port per load pipe.

============ ============ === ===================================================
Signal       Width        Dir Meaning
============ ============ === ===================================================
ld_valid     2            in  pipe carries a load
ld_thread    2 x 1        in  thread
ld_lq        2 x LQ index in  LQ entry from the alloc
ld_base      2 x 64       in  base register
ld_offset    2 x 12       in  signed offset
ld_size      2 x 2        in  ``LK_SIZE_*`` (log2 bytes)
ld_signed    2            in  sign-extend the result
ld_ready     2 x 2        out pipe ``p`` takes thread ``t`` (bit ``p*2+t``)
============ ============ === ===================================================

An access is split when it crosses an 8-byte boundary
(``VA[2:0] + bytes > 8``). Every page-crossing and line-crossing access is
split. A split takes two consecutive slots of its pipe, and that pipe's
readies are low in the cycle after it is accepted. Readies also drop when a
replayed load takes the slot, and when the thread's replay credits or MSHR
quota hold it.

Store address and store data issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ============ === =============================================
Signal       Width        Dir Meaning
============ ============ === =============================================
sta_valid    1            in  store-address issue
sta_thread   1            in  thread
sta_sq       SQ index     in  SQ entry from the alloc
sta_base     64           in  base register
sta_offset   12           in  signed offset
sta_size     2            in  ``LK_SIZE_*``
sta_ready    2            out per thread
std_valid    1            in  store-data issue
std_thread   1            in  thread
std_sq       SQ index     in  SQ entry from the alloc
std_data     64           in  store data, low ``2^size`` bytes used
std_ready    2            out per thread
============ ============ === =============================================

STORE, LR, SC and AMO issue ``sta`` once. STORE, SC and AMO issue ``std``
once (for SC and AMO it carries the rs2 operand). FENCE issues neither. LR,
SC and AMO use ``LK_SIZE_WORD`` or ``LK_SIZE_DOUBLE``. A split store takes
two consecutive slots of the store-address pipe, so ``sta_ready`` is low in
the cycle after it. ``sta_ready`` also drops when a store re-enters after a
TLB walk. Data written by ``std`` in cycle c is seen by loads whose stage 3
is in c+1 or later.

Load writeback
~~~~~~~~~~~~~~

One port per load pipe, no ready.

============ ============ === ===================================================
Signal       Width        Dir Meaning
============ ============ === ===================================================
wb_valid     2            out a pass of a load ends
wb_thread    2 x 1        out thread
wb_lq        2 x LQ index out LQ entry
wb_rob       2 x 8        out ROB id
wb_data      2 x 64       out extended load value (HIT, FWD_SQ, FWD_SB)
wb_outcome   2 x 3        out ``LK_OUT_*``
wb_fwd_sq    2 x SQ index out forwarding store (FWD_SQ)
wb_reason    2 x 3        out ``LK_RPL_*`` (REPLAY)
wb_cause     2 x 5        out exception cause (EXCEPT)
wb_tval      2 x 64       out faulting VA (EXCEPT)
============ ============ === ===================================================

Every pass of a load through a pipe ends in exactly one writeback in its
stage 4. A REPLAY writeback means the LSU keeps the load and will run it
again by itself. The core never reissues it. The pass after the last REPLAY
ends with the final writeback (HIT, FWD_SQ, FWD_SB or EXCEPT), and there is
exactly one of those per allocated load that is not discarded first.

For a split load the halves may take their bytes from different sources.
The outcome is FWD_SQ if either half forwarded from the SQ (``wb_fwd_sq``
names the lower half's store if it had one), else FWD_SB if either half
forwarded from the store buffer, else HIT.

``wb_fwd_sq`` names the entry that the load's stage 2 selected. That store
may have moved to the store buffer since (see `Forwarding`_), and its entry
may have been allocated again, to either thread.

Store complete
~~~~~~~~~~~~~~

============ ========= === ===================================
Signal       Width     Dir Meaning
============ ========= === ===================================
stc_valid    1         out address of a store-kind op resolved
stc_thread   1         out thread
stc_sq       SQ index  out SQ entry
stc_rob      8         out ROB id
stc_except   1         out the op raised an exception
stc_cause    5         out cause (``stc_except``)
stc_tval     64        out faulting VA (``stc_except``)
============ ========= === ===================================

Each ``sta`` transfer gets exactly one store complete unless the op is
discarded first. It is reported in S5 of the pass that translated the
address or found its exception (for a split store, the second half's S5), so
it never precedes the violation check of that store.

Ordered completion
~~~~~~~~~~~~~~~~~~

============ ===== === =======================================================
Signal       Width Dir Meaning
============ ===== === =======================================================
ord_valid    1     out a committed FENCE, LR, SC or AMO has completed
ord_thread   1     out thread
ord_rob      8     out ROB id
ord_data     64    out LR and AMO: old memory value, sign-extended for WORD.
                       SC: 0 on success, 1 on failure. FENCE: 0
============ ===== === =======================================================

Commit
~~~~~~

============ ===== === ======================================
Signal       Width Dir Meaning
============ ===== === ======================================
cmt_valid    4     in  lane commits an op, no ready
cmt_thread   4 x 1 in  thread
cmt_rob      4 x 8 in  ROB id
cmt_kind     4 x 3 in  ``LK_KIND_*`` of the op
============ ===== === ======================================

A committed load frees its LQ entry. A committed store-kind op moves to the
store buffer, one per cycle, and keeps its SQ entry until it has moved. A
committed FENCE advances the thread's fence epoch.

Flush and violation
~~~~~~~~~~~~~~~~~~~

============ ===== === ==================================================
Signal       Width Dir Meaning
============ ===== === ==================================================
flush_valid  1     in  discard ops of a thread, no ready
flush_thread 1     in  thread
flush_rob    8     in  every op of the thread at or after this id goes
viol_valid   1     out ordering violation, the LSU has flushed itself
viol_thread  1     out thread
viol_rob     8     out ROB id of the oldest stale load
viol_pc      48    out PC of that load
============ ===== === ==================================================

A violation discards every op of ``viol_thread`` at or after ``viol_rob``,
like a core flush, at the end of the cycle in which it is reported. The core
needs no flush of its own for it. A core flush of either thread can land in
the same cycle (see `Requests that meet`_).

Translation control and SFENCE.VMA
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================= ====== === ===============================================
Signal            Width  Dir Meaning
================= ====== === ===============================================
xlat_satp         2 x 64 in  satp per thread (MODE 63:60, ASID 59:44,
                             PPN 43:0), level
xlat_priv         2 x 2  in  effective privilege per thread, ``LK_PRIV_*``
xlat_sum          2      in  SUM per thread
xlat_mxr          2      in  MXR per thread
sfence_valid      1      in  SFENCE.VMA, no ready
sfence_thread     1      in  thread
sfence_va_valid   1      in  rs1 given
sfence_va         48     in  VA
sfence_asid_valid 1      in  rs2 given
sfence_asid       16     in  ASID
================= ====== === ===============================================

An access translates with the levels presented in the cycle before its TLB
lookup (load stage 2, store S2, per half). Translation is on when the
privilege is S or U and the satp mode is ``LK_SATP_SV39`` or
``LK_SATP_SV48``. Any other mode is bare, and the PA is then VA[39:0]. A
change of any of a thread's four levels, and every SFENCE.VMA of the thread,
advances its translation generation. A walk of an older generation installs
nothing and raises nothing, and its waiters walk again.

An SFENCE.VMA removes, at the end of its cycle, the thread's entries that
match: all of them with neither operand, those mapping the VA with
``sfence_va_valid``, the non-global entries of the ASID with
``sfence_asid_valid``, and both conditions together when both are given.
Lookups from the next cycle miss the removed entries.

Page-table walker
~~~~~~~~~~~~~~~~~

=============== ===== === =========================================================
Signal          Width Dir Meaning
=============== ===== === =========================================================
ptw_req_valid   1     out walk request
ptw_req_ready   1     in  walker takes it
ptw_req_thread  1     out thread
ptw_req_vpn     36    out VA[47:12]
ptw_req_satp    64    out thread's satp at the start of the walk
ptw_rsp_valid   1     in  walk done, no ready
ptw_rsp_thread  1     in  thread
ptw_rsp_pte     64    in  leaf PTE (``LK_PTW_OK``)
ptw_rsp_level   2     in  leaf level, same code as ``LK_PG_*`` (0 is 4 KiB)
ptw_rsp_fault   2     in  ``LK_PTW_*``
=============== ===== === =========================================================

The LSU has at most one walk per thread outstanding, so a response is named
by its thread. The walker answers each accepted request exactly once, one or
more cycles later, in any order between threads. It reports
``LK_PTW_PAGE_FAULT`` for an invalid or reserved PTE met on the way down,
and ``LK_PTW_ACCESS_FAULT`` when a PTE read is refused. It sets G in the
returned leaf when any PTE of the walk had G set. The LSU checks the
returned leaf again (V, R or X set, W without R, PTE[63:54], level 3 under
Sv39, superpage alignment) and raises a page fault for a bad one, then checks
the permissions at each lookup (see `Exceptions`_).

L2 request, response and snoop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The signals and their rules are given in `L2 channels`_ below.

Registers
~~~~~~~~~

============ ====== === ==========================================
Signal       Width  Dir Meaning
============ ====== === ==========================================
reg_valid    1      in  register access, no ready
reg_write    1      in  write (else read)
reg_addr     12     in  byte address (``LK_REG_ADDR_W``)
reg_wdata    32     in  write data (``LK_REG_DATA_W``)
reg_rdata    32     out read data in the cycle after a read
============ ====== === ==========================================

A write takes effect at the end of its cycle. A read in cycle c returns its
data in c+1 and sees every write of earlier cycles. The addresses, fields,
reset values and counter behaviour are in the register note (*Lyskamm-LSQ
registers*) and the C header ``sw/lk_lsu_regs.h``.

Encodings
---------

All encodings are localparams of ``lk_defs.vh``. A value not listed is
reserved and a protocol breach on an input.

==================== ===== ============================================
Localparam           Value Meaning
==================== ===== ============================================
LK_KIND_LOAD         0     load
LK_KIND_STORE        1     store
LK_KIND_FENCE        2     FENCE, every kind treated as rw,rw
LK_KIND_LR           3     LR.W or LR.D
LK_KIND_SC           4     SC.W or SC.D
LK_KIND_AMO          5     AMO, operation in ``alloc_amo_op``
LK_AMO_SWAP .. MAXU  0-8   SWAP, ADD, XOR, AND, OR, MIN, MAX, MINU, MAXU,
                           in that order
LK_SIZE_BYTE         0     1 byte
LK_SIZE_HALF         1     2 bytes
LK_SIZE_WORD         2     4 bytes
LK_SIZE_DOUBLE       3     8 bytes
LK_OUT_HIT           0     data from the L1
LK_OUT_FWD_SQ        1     data forwarded from SQ entry ``wb_fwd_sq``
LK_OUT_FWD_SB        2     data forwarded from the store buffer
LK_OUT_REPLAY        3     no data, the LSU runs the load again
LK_OUT_EXCEPT        4     exception, ``wb_cause`` and ``wb_tval``
LK_RPL_BANK          0     bank conflict, runs again next cycle or later
LK_RPL_TLB           1     TLB miss, runs after the thread's walk
LK_RPL_MSHR          2     no MSHR within the thread's quota
LK_RPL_STDATA        3     covering older store has no data yet
LK_RPL_PARTIAL       4     older store covers only part of the bytes
LK_RPL_ATOMIC        5     older LR, SC or AMO overlaps
LK_RPL_MISS          6     line miss, the load waits for the fill
LK_RPL_PROBE         7     line search of the thread pending on the line
LK_PRIV_U, S, M      0,1,3 privilege, 2 reserved
LK_SATP_BARE         0     no translation
LK_SATP_SV39, SV48   8, 9  satp MODE field
LK_PTW_OK            0     ``ptw_rsp_pte`` holds the leaf
LK_PTW_PAGE_FAULT    1     walk found no valid leaf
LK_PTW_ACCESS_FAULT  2     a PTE read was refused
LK_PG_4K .. 512G     0-3   leaf level on ``ptw_rsp_level``
LK_L2_GETS           0     request: read, S or E wanted
LK_L2_GETM           1     request: write, M wanted
LK_L2_UPGRADE        2     request: S to M
LK_L2_PUTM           3     request: dirty line written back
LK_L2_DATA           0     response: line data with a grant
LK_L2_UPGRADEACK     1     response: UPGRADE granted without data
LK_L2_PUTACK         2     response: writeback taken
LK_MESI_S, E, M      1-3   grant on ``l2_rsp_grant`` (I, 0, is never
                           granted)
LK_SNP_INV           0     snoop: invalidate
LK_SNP_SHARED        1     snoop: downgrade to S
LK_SNPRSP_ACK        0     snoop response without data
LK_SNPRSP_ACKDATA    1     snoop response with the dirty line
LK_SNPRSP_GRANTACK   2     snoop response ending a DATA or UPGRADEACK
==================== ===== ============================================

Response timing
---------------

The cycle in which a load or ``sta`` is accepted is its stage 1 (S1), and
the stages follow one per cycle. Replays and walks add passes, never stall a
stage.

=========================================== ================================
Event                                       Response
=========================================== ================================
alloc lane transfers in c                   ``alloc_lq`` or ``alloc_sq`` in c
load lane allocated in c                    ``pred_*`` of the lane in c+1
load accepted in c, not split               writeback on its pipe in c+3
load accepted in c, split                   writeback on its pipe in c+4
replayed load re-enters stage 1 in r        writeback in r+3 (r+4 split),
                                            either pipe
``sta`` accepted in c, translated at once   store complete in c+4 (c+5
                                            split)
store re-enters S1 in r after its walk      store complete in r+4 (r+5)
store half in S2 in cycle s                 its violation, if any, in s+3
``std`` accepted in c                       data visible to stage 3 in c+1
ordered op committed in c                   ordered completion in c+1 or
                                            later
register read in c                          ``reg_rdata`` in c+1
flush or violation in f                     no response for a discarded op
                                            from f+1
SFENCE.VMA in c                             removed entries miss from c+1
=========================================== ================================

A load accepted in c can feed a dependant issued in c+4, which is the
4-cycle load-to-use latency. A split load and a replay arrive later. There is
no bound on replays, only progress: every load gets its final writeback and
every ordered op its completion while the core keeps committing and the
partners keep answering.

Transactions
------------

The tests and the random generator speak in transactions. Each maps onto
port cycles as below. Op kinds are written ``ld``, ``st``, ``fence``,
``lr``, ``sc`` and ``amo``, and sizes are in bytes (``sz=4`` is
``LK_SIZE_WORD``).

================================== ============================================
Transaction                        Port activity
================================== ============================================
``alloc t0 ld rob=0x31``           one alloc lane (thread 0, ``LK_KIND_LOAD``,
                                   ROB id, PC) transfers in c. ``lq=12`` is
                                   ``alloc_lq`` of that lane in c. The
                                   prediction follows on the lane in c+1
``issue t0 ld lq=12 va= sz= sext`` ``ld_*`` on either pipe, transfer in c. The
                                   writeback in c+3 (c+4 split) carries the
                                   data with ``hit``, ``fwd=sq9`` (FWD_SQ, entry
                                   9) or ``fwd=sb``, or ``replay=bank`` (REPLAY
                                   with the reason), or the exception.
                                   ``pipe=1`` names the pipe
``issue t1 sta sq=40 va= sz=``     ``sta_*`` transfer in c, store complete in
                                   c+4 or later
``issue t1 std sq=40 data=``       ``std_*`` transfer
``commit t0 rob=0x31``             one commit lane with the op's kind
``flush t1 rob=0x5c``              ``flush_*`` for one cycle
``snoop inv pa=0x8_0440_0000``     ``snp_*`` with ``LK_SNP_INV`` and PA[39:6],
                                   answered on ``snp_rsp_*``
``violation t0 rob=0x2e pc=``      ``viol_*`` for one cycle
``except t0 rob= cause=13 tval=``  the op's own completion: a load writeback
                                   with ``LK_OUT_EXCEPT``, or a store complete
                                   with ``stc_except``
``ordered t0 rob= data=``          ordered completion of a fence, LR, SC or AMO
``wb t0 lq=3 hit data=``           a load writeback as seen on ``wb_*``, with
                                   ``hit``, ``fwd=sq9``, ``fwd=sb``,
                                   ``replay=probe`` and so on, or ``except``
                                   with ``cause=`` and ``tval=``
``l2 getm id=0 pa=``               a request as seen on ``l2_req_*``
``l2 data id=0 pa= grant=e data=`` a response driven on ``l2_rsp_*``, two beats
                                   for DATA
``drain t1 rob= pa= data=``        a store buffer write into the L1, seen by
                                   the bound monitor (not a port)
``stc t0 sq=40 except cause=15``   a store complete as seen on ``stc_*``, with
                                   ``tval=``, or ``ok`` without an exception
``level t0 priv=u sum=1 mxr=0``    ``xlat_*`` of the thread from c on. Levels
                                   not named keep their value, and ``satp=bare``
                                   or ``satp=table`` switches translation
``sfence t0 va= asid=``            ``sfence_*`` for one cycle in c, with
                                   ``sfence_va_valid`` and ``sfence_asid_valid``
                                   set for the operands given
================================== ============================================

A case file may also set up translation before the run, with lines that have
no cycle. The walker model then serves these tables:

- ``table t0 sv39 asid=1`` gives the thread its root table and satp, and
  translation is on from the first cycle at the default privilege S.
- ``table t0 sv39 asid=2 alt`` gives the thread a second table under its own
  ASID. ``map`` and ``walkfault`` lines with ``alt`` write it, and ``level t0
  satp=alt`` switches to it.
- ``map t0 va= pa= flags=0xc7 level=2m`` writes a leaf (4 KiB unless
  ``level=`` says otherwise), and ``pte=`` writes any 64-bit PTE instead,
  malformed ones included.
- ``walkfault t0 va= access`` (or ``page``) makes the walker end the walk of
  that VA with the fault.
- ``walker lenient`` has the walker hand back reserved-bit and misaligned
  leaves as it finds them, so that the leaf check of the LSU raises the
  fault.
  ``walker latency=60`` sets the cycles from a walk's acceptance to its
  answer (12 unless given).

A ``map`` or ``walkfault`` line led by a cycle rewrites the tables in that
cycle, and a ``map`` line removes any walk fault of its entry. The walker
reads the tables when it accepts a walk, so a page remapped during a walk is
answered with the old leaf, and an entry already in the TLB stays until an
SFENCE.VMA removes it. At each SFENCE.VMA and level change of a thread, the
reference model moves the thread's loads that wait for a walk to the frame
the tables give at that point, because the walk is then stale and they walk
again.

An expect line led by ``any`` or ``none`` instead of a cycle holds for the
whole run. For ``wb``, ``stc`` and ``except`` lines it names the final pass of
the op, which must end exactly as written, or a replay that must occur at
least once. A word that one of these lines does not take fails the run.
An ``l2`` request line led by ``any`` or ``none`` matches beat 0 of a
request in the cycle the L2 takes it.

The life of each kind of op, in port order:

========== ====================================================================
Kind       Sequence
========== ====================================================================
LOAD       alloc, ld issue, writebacks up to the final one, commit
STORE      alloc, sta and std in either order, store complete, commit
FENCE      alloc, commit, ordered completion
LR         alloc, sta, store complete, commit, ordered completion (value)
SC         alloc, sta and std, store complete, commit, ordered completion
           (status)
AMO        alloc, sta and std, store complete, commit, ordered completion
           (old value)
========== ====================================================================

Any op can be discarded by a flush or violation before its commit, after
which it gets no further response.

Rules for the core
------------------

The core model of the testbench keeps these rules, and the port checker
asserts each under the name given. A breach is undefined behaviour of the
LSU.

======================= ======================================================
Check                   Rule
======================= ======================================================
core_alloc_limit        At most three valid load lanes and one valid
                        store-kind lane per cycle, over both threads.
core_alloc_order        Each thread's ops are allocated in program order:
                        lower lanes are older, and every op is younger than
                        every live op of its thread allocated before.
core_alloc_fields       ``alloc_kind`` is one of the six kinds,
                        ``alloc_amo_op`` is one of the nine operations on an
                        AMO lane, and ``alloc_aq`` and ``alloc_rl`` are low
                        except on LR, SC and AMO lanes.
core_rob_window         A thread's uncommitted ops, and every ROB id
                        presented for it, lie within 128 consecutive ids.
core_issue_load         ``ld_*`` names an LQ entry allocated to that thread
                        in an earlier cycle, not discarded and not issued
                        before.
core_issue_store        ``sta_*`` names a STORE, LR, SC or AMO entry of the
                        thread, allocated in an earlier cycle, not discarded,
                        with no earlier ``sta``. ``std_*`` likewise names a
                        STORE, SC or AMO with no earlier ``std``. LR, SC and
                        AMO have size WORD or DOUBLE.
core_commit_limit       At most three valid load lanes and one valid
                        store-kind lane per cycle, over both threads.
core_commit_order       A thread commits in program order, lower lanes
                        first. A load lane names the thread's oldest
                        uncommitted load, a store-kind lane its oldest
                        uncommitted store-kind op, with the op's own kind.
core_commit_done        A load is committed only after its final writeback,
                        in an earlier cycle, with HIT, FWD_SQ or FWD_SB. A
                        STORE, LR, SC or AMO is committed only after its
                        store complete without exception, and STORE, SC and
                        AMO only after their ``std``, both in earlier cycles.
                        An op that reported an exception is never committed.
core_commit_ordered     After committing a FENCE, LR, SC or AMO, the core
                        commits no younger op of that thread before the
                        cycle after its ordered completion.
core_flush_quiet        In a cycle with ``flush_valid`` for thread ``t`` no
                        alloc lane, load issue, ``sta``, ``std`` or commit
                        lane of thread ``t`` is valid.
core_flush_range        No committed op of the thread is at or after
                        ``flush_rob``. Committed ops count as older than
                        every uncommitted op, so a flush at or after the
                        thread's oldest uncommitted op is legal whatever
                        the ids of its committed ops. The checker compares
                        ``flush_rob`` with the last committed id only while
                        every id allocated since lies in the 127 ids after
                        it.
core_discarded          After a flush or violation the core presents nothing
                        of the discarded ops: no issue and no commit.
core_priv               ``xlat_priv`` is never 2.
core_reset_quiet        ``cmt_valid``, ``flush_valid`` and ``sfence_valid``
                        are low until the first cycle after reset.
======================= ======================================================

The core also follows the prediction on ``pred_*`` to keep violations rare,
but that is a performance rule and not checked.

Memory model
------------

The LSU keeps both threads to RVWMO. The reference model predicts load
values from the following.

- A store becomes visible to the other thread and to the L2 when the store
  buffer writes it into the L1. A store buffer entry writes its words over
  one or more cycles, in any order, and every word of an entry is written
  before any entry of a younger fence epoch of its thread. The testbench
  takes these writes, with their cycle, from a monitor bound to the L1 write
  port. Outside writes come from the L2 model, which invalidates this L1
  before it changes a line.
- Each byte of a load comes from the youngest store of its thread that
  is older than the load and not yet written into the L1 (FWD_SQ or FWD_SB),
  and otherwise from the L1 at the load's stage 3 read (HIT). For a split
  load each half has its own source and its own stage 3.
- A load never takes bytes from the other thread's uncommitted or
  undrained stores.
- The value that counts is that of the last writeback before the commit.
  Earlier writebacks of a load that was later discarded are dropped by the
  core.
- Loads of one thread to one byte never go backward in coherence order, and
  a load ordered by a FENCE or by an acquire (LR, SC or AMO with aq) reads
  no older value than the memory state in the cycle that op performed.
  Violations enforce both (see `Requests that meet`_).
- A FENCE performs in the cycle in which every older store of its thread has
  been written into the L1, and an LR, SC or AMO when it executes at the L1.
  LR, SC and AMO execute when they are the oldest entry of their thread in
  the store buffer, so every older store has been written, and the release
  bit needs no action. A FENCE or acquire completes once it has performed
  and every line search of its thread that was pending in that cycle has
  ended. Searches of later events do not hold it, because a load it orders
  can take its place in memory order at the perform cycle.
- LR takes the line in M, reads it and sets the thread's reservation on the
  line. SC succeeds, writes and returns 0 when the thread's reservation is
  valid on its line, and otherwise writes nothing and returns 1. Either way
  the reservation is cleared. AMO takes the line in M, reads, applies the
  operation with the rs2 operand (WORD operations on the low 32 bits,
  results sign-extended) and writes.
- The reservation is also cleared by a snoop invalidation or eviction of the
  line and by any write of the other thread into the line. SNPSHARED and
  stores of its own thread leave it. An LR holds its line against snoops
  for up to ``LK_LR_HOLD_CYCLES`` (64) cycles, and a successful SC ends the
  hold.

Requests that meet
------------------

Where two requests can meet on one address or resource, the outcome is as
below. Where no outcome is given the order is free and the reference model
must accept either.

Store address and younger load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A store-kind op writes its page offset and byte masks (both halves) into its
SQ entry at the end of S1, with its PA marked pending, and its PA at the end
of S2. A load's stage 2 selects candidate stores by page offset and mask.
Its stage 3 compares the PA and ignores a candidate whose PA is still
pending. Let a store half be in S2 in cycle s and a younger load of the same
thread, in either pipe, overlap that half's bytes, with its stage 2 in cycle
s + d:

===== ============ ============ ==============================================
d     Load stage 2 Load reads   Outcome
===== ============ ============ ==============================================
-3    s-3          s-2          read without the store. The store's check
                                reports a violation in s+3
-2    s-2          s-1          same
-1    s-1          s            same. The load searched before the offset was
                                written
0     s            s+1          the load finds the offset in s and the PA in
                                s+1, and the store decides its bytes (see
                                `Forwarding`_). No violation
+1    s+1          s+2          same as 0
+2    s+2          s+3          same as 0
+3    s+3          s+4          same as 0
===== ============ ============ ==============================================

A load is stale, and named by the store's check, when it overlaps the half,
has read its data in a pass whose stage 2 was in s-1 or earlier, and took the
overlapping bytes from the L1, from the store buffer, or from an SQ store
older than this one. A load that forwarded from a younger store than this one
is not stale. The check reports the oldest stale load of the thread. SC and
AMO check like stores. LR writes nothing and checks nothing.

A split store's second half is in S2 one cycle after the first, so its
violations come one cycle later. A store that missed the TLB keeps its
offset and a pending PA, and loads ignore it until its second S2, from which
the table applies again. The same table holds for a load half against a
store half, so a store resolving between the two halves of a split load is
seen by the second half and caught by its check for the first.

Forwarding
~~~~~~~~~~

Among the older SQ entries of its thread that overlap a load half (PA
known), the youngest decides:

=========================================== ==============================
Deciding store                              Load half
=========================================== ==============================
LR, SC or AMO                               REPLAY ATOMIC until it has
                                            executed at the L1
covers only some of the bytes               REPLAY PARTIAL until that
                                            store has been written into
                                            the L1
covers every byte, no data yet              REPLAY STDATA until its
                                            ``std``
covers every byte, has data                 FWD_SQ from that entry
no overlapping SQ store, youngest           same rules against that entry
overlapping store buffer entry of the       (FWD_SB, PARTIAL, ATOMIC)
thread
none                                        the L1 decides: HIT, or REPLAY
                                            with MISS, MSHR or BANK
=========================================== ==============================

FENCE entries never take part. A store that the load's stage 2 selected and
that leaves the SQ for the store buffer before the load's stage 3 is still
found. A wait ends even if its event happens in the cycle of the load's stage
3 or 4, so no wake-up is lost. A load may be woken early and replay again
with the same reason.

Loads and banks
~~~~~~~~~~~~~~~

Two loads (or load halves) in stage 3 in the same cycle that use the same
bank (PA[5:3]) are both served when they read the same row (equal PA[13:3]).
Otherwise the load in pipe 0 is served and the one in pipe 1 replays with
``LK_RPL_BANK``. Fills, drains, eviction reads and snoop reads take the bank
cycles that loads leave. A background request that has waited
``LK_URGENT_WAIT`` (8) cycles takes its bank, and every load to that bank in
that cycle replays with ``LK_RPL_BANK``.

A load that misses also replays with ``LK_RPL_BANK`` instead of taking an
MSHR in three cases:

- both pipes miss on one line in the same cycle and no MSHR holds it, so the
  load in pipe 0 takes the MSHR and the one in pipe 1 replays,
- an MSHR holds the line, its fill is installed, and its GRANTACK has not yet
  been sent (a load in the cycle in which the fill completes still takes the
  MSHR and waits for it),
- an ownership request of the store buffer is being allocated for the line.

Line events and line searches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line event is a snoop invalidation or an eviction of a line from the L1
(probed for both threads) or a store buffer write of one thread into the
L1 (probed for the other thread). The thread's filter decides whether the
LQ is searched, so a filter hit without a match changes nothing but the
needless-search counter. The search judges the LQ as it stood in the event
cycle. It names the oldest load ``L`` of the thread such that, at the event:

- ``L`` had read its data for a half on the line by the end of the event
  cycle, which means that the half had executed, or that its stage 3 was in
  the event cycle or earlier and supplied its data (an L1 hit or a
  forward). A load in stage 2
  in the event cycle, or one whose stage 3 found no data, has not read, and
- either an older load of the thread on the same line had not yet read its
  data, or ``L`` was ordered by a FENCE or acquire that had not yet
  performed.

An older load on another line does not make ``L`` stale, because RVWMO
orders only same-address loads without a fence. An older load whose physical
address is not yet known counts as being on the line, because it may read
it. Such a search can name a load that the final addresses would not, which
costs a flush and never a wrong value. The reference model must accept it.

While a search of a thread is pending for a line, every load of that thread
to the line whose stage 3 comes after the event cycle replays with
``LK_RPL_PROBE`` until the search has ended, its report included, and the
thread's FENCE and acquire completions wait. The named load therefore cannot
have been committed. The filter is probed when the search runs, at least one
cycle after the event, so that it counts the loads that inserted in the
event cycle. A store buffer entry whose words are written over several
cycles is one event, in the cycle of its first word write, and its search
stays pending at least until the cycle after its last word write.

No load reads a line in a cycle in which the store buffer writes into it.
The write waits while a load in stage 3 reads the line, and an urgent write
replays those loads with ``LK_RPL_BANK``. An invalidated or evicted way keeps
its data for the loads in stages 3 and 4 that hit it.

The search is delayed by at most the probe queue (``LK_PROBE_QUEUE``
entries). While the queue is full, the event source waits (the snoop
channel, the drain or the fill). An event that finds no stale load reports
nothing.

Violations and flushes
~~~~~~~~~~~~~~~~~~~~~~

=========================================== ===================================
Case                                        Outcome
=========================================== ===================================
store check and line search violations      the store check goes first. The
ready in one cycle                          line search reports later if its
                                            load is still live
violations of both threads pending          one per cycle, order free
core transfers of thread ``t`` in the       taken. Those of ops at or after
cycle of a violation of ``t``               ``viol_rob`` are discarded with the
                                            rest at the end of the cycle and
                                            get no response
core flush of ``t`` in the cycle of a       everything at or after the older of
violation of ``t``, ``flush_rob`` older,    the two ids is discarded. The
equal or younger                            violation is still reported, and
                                            the core ignores it when its own
                                            flush was older or equal
core flush of the other thread in the       each applies to its own thread
cycle of a violation
flush or violation that discarded the       no violation names it in a later
stale load in an earlier cycle              cycle
commit and flush of one thread in one       a breach (``core_flush_quiet``)
cycle
commit of one thread, flush of the other    both take effect
responses in the cycle of a flush that      presented, and ignored by the core
discards their op
=========================================== ===================================

A violation never names a committed op or one discarded in an earlier cycle.

Allocation limits
~~~~~~~~~~~~~~~~~

=========================================== ===================================
Case                                        Outcome
=========================================== ===================================
queue full for the thread, or thread at its ``alloc_ready`` of the thread is
cap                                         low, no lane of that thread
                                            transfers, the other thread is
                                            unaffected
thread above its miss cap (more than three  as at the cap, until it falls below
MSHRs)                                      the miss cap
shared pool used up by the sibling          the thread keeps its reservation:
                                            its ready stays high while three
                                            LQ and one SQ of its own reserved
                                            entries are free
entries of a flush still in filter removal  held, so ready can stay low for
                                            up to half their number of cycles
=========================================== ===================================

Snoops and the L1
~~~~~~~~~~~~~~~~~

See `L2 channels`_ for the message rules. The cases where a snoop meets the
LSU's own work on its line:

=========================================== ===================================
Snoop meets                                 Outcome
=========================================== ===================================
a fill of the line                          cannot happen. The L2 sends no
                                            snoop for a line between its grant
                                            and the GRANTACK, and the LSU sends
                                            GRANTACK only after the line is
                                            installed
a pending UPGRADE (line in S)               SNPINV invalidates the S copy and
                                            gets ACK. The L2 answers the
                                            UPGRADE with DATA granting M
a dirty eviction                            the snoop waits until the copy is
                                            in the writeback buffer, never for
                                            the PUTM to be taken, then gets
                                            ACKDATA from the buffer. The PUTM
                                            still gets PUTACK
a store buffer read-modify-write or an      waits until the write has ended,
atomic on the line                          then is answered with the new data
an LR hold on the line                      waits until the hold ends, at most
                                            ``LK_LR_HOLD_CYCLES`` (64) cycles
                                            after the LR executed. An SC of
                                            the holding thread to the line
                                            still executes in the hold, ends
                                            it, and the snoop is answered
                                            after its write with the new data
a line marked leaving                       a drain or atomic that finds a
                                            leaving line treats it as not owned
                                            and requests it again
=========================================== ===================================

The L1 marks a line as leaving before it reads the first word of an
eviction or of a dirty snoop copy, so no store is written into a line whose
copy is under way. A repeated LR to a held line never restarts the hold.
When a hold expires, a snoop waiting for the line is answered before any new
LR to that line executes.

Other cases
~~~~~~~~~~~

=========================================== ===================================
Case                                        Outcome
=========================================== ===================================
the other thread's store buffer writes a    the reservation is cleared, the
line that a thread holds reserved           next SC of the thread fails
                                            (``ord_data`` 1). The LR hold does
                                            not delay the other thread's write
a flush lands on a load whose fill is       no writeback for the load after
returning                                   the flush cycle. The fill completes
                                            into the L1. The LQ entry can be
                                            allocated again after its filter
                                            removal, and the new load's result
                                            is its own
a filter counter saturates                  the thread enters full-search mode,
                                            in which every probe searches the
                                            LQ. Results are unchanged and only
                                            the search counters show it. The
                                            mode ends, and the counters clear,
                                            when the thread has no load left
                                            in the filter. The register block
                                            can also force the mode
a page-crossing load is half forwarded      each half translates and searches
                                            on its own. For example the lower
                                            half forwards from SQ entry k and
                                            the upper half hits: FWD_SQ with
                                            ``wb_fwd_sq`` k, merged data, in
                                            c+4
a split load whose halves end differently   the first of: lower half
                                            exception, lower half replay
                                            (its reason), upper half
                                            exception, upper half replay.
                                            Otherwise the data
loads of the two threads to one address     no forwarding between threads. A
                                            store is seen by the other thread
                                            only after its L1 write
a load needs an MSHR and the thread is at   REPLAY MSHR, woken when an MSHR of
its quota (6 while the sibling holds LQ or  the thread frees
SQ entries, 12 otherwise)
a walk returns after an SFENCE.VMA or a     it installs nothing and raises
change of the thread's levels               nothing. Its waiters walk again
two ordered completions ready in one cycle  one per cycle, order free between
                                            threads
=========================================== ===================================

Exceptions
----------

========================= ===== ================ ===================================
Localparam                Cause Ops              Raised when
========================= ===== ================ ===================================
LK_CAUSE_LD_MISALIGN      4     LR               VA not aligned to the size
LK_CAUSE_LD_ACCESS        5     LOAD, LR         walker access fault, leaf PTE
                                                 PPN bits above the PA
                                                 (PTE[53:38] not zero), or,
                                                 untranslated, VA[63:40] not zero
LK_CAUSE_ST_MISALIGN      6     SC, AMO          VA not aligned to the size
LK_CAUSE_ST_ACCESS        7     STORE, SC, AMO   as cause 5
LK_CAUSE_LD_PAGE          13    LOAD, LR         non-canonical VA, walker page
                                                 fault, bad leaf, or a failed
                                                 permission check
LK_CAUSE_ST_PAGE          15    STORE, SC, AMO   as cause 13
========================= ===== ================ ===================================

A plain load or store is never misaligned, because it is split. A VA is
canonical when VA[63:39] all equal VA[38] (Sv39) or VA[63:48] all equal
VA[47] (Sv48). The permission check of a translated access fails when:

- A is clear,
- the privilege is U and U is clear, or the privilege is S, U is set and
  SUM is clear,
- a LOAD or LR finds R clear, unless X and MXR are both set,
- a STORE, SC or AMO finds W clear or D clear (an AMO also needs R).

For one access the first cause in this order wins: misaligned, non-canonical,
walker fault or bad leaf, permission (page fault), PPN range (access fault).

``tval`` is the 64-bit VA of the access. For a split access it is the VA of
the half that faulted, which for the upper half is ``(VA & ~7) + 8``, the
first byte of the next doubleword. When both halves fault the lower half
wins, cause and tval both, and the upper half's fault is reported only after
the lower half has translated without fault.

A LOAD reports its exception on its final writeback (``LK_OUT_EXCEPT``,
``wb_cause``, ``wb_tval``) in stage 4 of the pass that found it. STORE, LR,
SC and AMO report it on their store complete (``stc_except``). A FENCE never
faults. An op waiting for a walk that faults completes with the exception
when it looks up again. The faulting access sends no L2 request, allocates
no MSHR and writes nothing. The core must not commit the op and flushes it
when it takes the trap.

Reset
-----

``rst_n`` is the only reset and there is one clock domain. The L2 and walker
models and the core model are reset by the same ``rst_n``. The top passes
``rst_n`` through a two-flop synchronizer (``lk_reset_sync``), and every flop
inside the LSU uses its output. Assertion is asynchronous. Release comes two
rising edges after ``rst_n`` rises.

Counting the rising edges at which ``rst_n`` is sampled high as E1, E2, E3:

========================== ===================================================
When                       State of the ports
========================== ===================================================
``rst_n`` low, up to E2    every ready and every output valid is low, from
                           the fall of ``rst_n`` on. Payload outputs are
                           don't care
after E2                   internal reset released, readies still low
after E3                   the first cycle after reset: every ready of the
                           LSU (``alloc_ready``, ``ld_ready``, ``sta_ready``,
                           ``std_ready``, ``snp_ready``) is high. A transfer
                           offered in this cycle is taken at E4 and behaves
                           as in any later cycle
========================== ===================================================

Inputs without a ready (``cmt_valid``, ``flush_valid``, ``sfence_valid``,
``l2_rsp_valid``, ``ptw_rsp_valid``) must stay low until the first cycle
after reset. Register accesses sampled at E2 or earlier are ignored, and
later ones are taken. A reset may arrive at any time, in the middle of
traffic, and then:

===================================== =========================================
State                                 After reset
===================================== =========================================
LQ, SQ, replay queue, probe queue     empty, every entry free
store buffer                          empty. Committed stores not yet written
                                      into the L1 are lost
fence epochs, reservations, LR hold   cleared
MSHRs, fill and writeback buffers     empty. Outstanding L2 transactions are
                                      abandoned
L1                                    every line invalid, PLRU reset. Dirty
                                      data is lost
TLB                                   every entry invalid, walks abandoned,
                                      held faults and generations cleared
filters                               every counter zero, full-search mode off
SSIT, LFST                            every entry invalid
registers                             reset values of the register note
pipes                                 empty
L2 model                              forgets every transaction with this LSU
                                      and records it as holding no line. Its
                                      memory keeps its contents
walker model                          forgets every walk
===================================== =========================================

L2 channels
-----------

The L1 talks to the L2 over three channels: requests (``l2_req``, with a
ready), responses (``l2_rsp``, no ready) and snoops (``snp``, with a ready)
with their responses (``snp_rsp``, with a ready). Each carries one beat per
transfer. Lines are named by PA[39:6].

=============== ===== === ====================================================
Signal          Width Dir Meaning
=============== ===== === ====================================================
l2_req_valid    1     out request beat
l2_req_ready    1     in  the L2 takes it
l2_req_opcode   2     out ``LK_L2_GETS``, ``GETM``, ``UPGRADE``, ``PUTM``
l2_req_id       4     out transaction id
l2_req_line     34    out line address, PA[39:6]
l2_req_beat     1     out beat number (PUTM), else 0
l2_req_data     256   out line data of the beat (PUTM)
l2_rsp_valid    1     in  response beat, no ready
l2_rsp_opcode   2     in  ``LK_L2_DATA``, ``UPGRADEACK``, ``PUTACK``
l2_rsp_id       4     in  id of the request answered
l2_rsp_grant    2     in  granted state for DATA (``LK_MESI_S``, ``E``, ``M``)
l2_rsp_beat     1     in  beat number (DATA), else 0
l2_rsp_data     256   in  line data of the beat (DATA)
snp_valid       1     in  snoop
snp_ready       1     out the LSU takes it
snp_opcode      1     in  ``LK_SNP_INV`` or ``LK_SNP_SHARED``
snp_line        34    in  line address
snp_rsp_valid   1     out snoop response beat
snp_rsp_ready   1     in  the L2 takes it
snp_rsp_opcode  2     out ``LK_SNPRSP_ACK``, ``LK_SNPRSP_ACKDATA`` or
                          ``LK_SNPRSP_GRANTACK``
snp_rsp_id      4     out id of the DATA or UPGRADEACK that a GRANTACK ends
snp_rsp_beat    1     out beat number (ACKDATA), else 0
snp_rsp_data    256   out line data of the beat (ACKDATA)
=============== ===== === ====================================================

A line moves in two beats. Beat 0 carries bytes 0 to 31 and beat 1 bytes 32
to 63, with byte ``i`` of the beat in bits ``8*i+7:8*i``.

Ids 0 to 11 are the MSHRs and name GETS, GETM, UPGRADE, GRANTACK and their
responses. Ids 12 and 13 are the two writeback buffers and name PUTM and its
PUTACK. An id is used again only after its transaction has ended, so the
L2 sees at most one open transaction per id.

========== =========== ===== ==============================================
Message    Channel     Beats Answer
========== =========== ===== ==============================================
GETS       request     1     DATA granting S or E
GETM       request     1     DATA granting M
UPGRADE    request     1     UPGRADEACK while the L1 still holds the line in
                             S, DATA granting M when a snoop invalidated the
                             S copy after the UPGRADE left
PUTM       request     2     PUTACK, also for a PUTM that a snoop overtook
GRANTACK   snoop rsp.  1     none, ends a DATA or UPGRADEACK
DATA       response    2     GRANTACK once the line is installed
UPGRADEACK response    1     GRANTACK once the line is M
PUTACK     response    1     none, frees the writeback buffer
SNPINV     snoop       1     ACK, or ACKDATA for a dirty line
SNPSHARED  snoop       1     ACK, or ACKDATA for a dirty line
ACK        snoop rsp.  1     none
ACKDATA    snoop rsp.  2     none
========== =========== ===== ==============================================

The L1 answers a snoop by the state it finds:

=================================== ============================ ==============
L1 state of the line                SNPSHARED                    SNPINV
=================================== ============================ ==============
absent, including silently evicted  ACK                          ACK
S                                   ACK, stays S                 ACK, to I
E                                   ACK, to S                    ACK, to I
M                                   ACKDATA, to S                ACKDATA, to I
absent, but in a writeback buffer   ACKDATA from the buffer      same
valid and also in a writeback       as for its state in the L1,  same
buffer                              which holds the newer data
=================================== ============================ ==============

Channel rules:

- The two beats of a PUTM, and of an ACKDATA, follow each other on their
  channel with no other message between them, beat 0 first. The ready may
  drop between them. The two beats of a DATA come beat 0 first, and other
  responses may come between them.
- The L1 sends GRANTACK for a DATA only after it has installed the line and
  set its state, and for an UPGRADEACK after the line is M. The L2 sends no
  snoop for a line between its DATA or UPGRADEACK and the GRANTACK.
- Clean lines (S, E) are evicted silently. A dirty line leaves by PUTM. The
  L2 answers a PUTM from an L1 that no longer owns the line with PUTACK at
  once, also while the line is busy, and drops its data. The round that made
  the PUTM stale may wait for a fill that needs its writeback buffer (see
  *L1 protocol model*, section Cases settled by the model).
- Snoops are answered one response per snoop, in the order the snoops were
  taken. A snoop waits only for work inside the LSU (a copy under way, a
  read-modify-write, an LR hold, a full probe queue), never for a
  response from the L2 or for ``l2_req_ready``.
- The L2 never sends a snoop of a line while an earlier snoop of that line
  is unanswered. A snoop is unanswered from the cycle it is taken through
  the cycle in which its ACK, or the second beat of its ACKDATA, is taken,
  so the next snoop of the line can be taken in the following cycle at the
  earliest. The L1 does not order two snoops of one line itself.
- The L1 takes every response in the cycle it arrives.
- GRANTACK travels on the snoop response channel, among the snoop answers
  in the order the L1 sends them, and names its transaction by
  ``snp_rsp_id``. The L2 takes snoop responses without waiting for anything
  it has not yet answered.
- The L2 takes every request within a bounded number of cycles that does not
  depend on a message from any L1. A request for a busy line is taken and
  answered once the line is free, except a stale PUTM (see above). The L2 must never hold the request channel
  while a request's line is busy, because a fill of this L1 can wait for a
  message behind the held request and the busy line can wait for that fill's
  GRANTACK. A fill that must evict a dirty line needs a free writeback
  buffer, and a buffer is freed only after its PUTM has left on the request
  channel. The L1 has at most 14 transactions open (ids 0 to 13), so 14
  request slots per L1 let the L2 take every request at once. GRANTACK
  travels with the snoop responses for the same reason (see *L1 protocol
  model*, section Cases settled by the model).
- The L1 has at most one GETS, GETM or UPGRADE and at most one PUTM open
  per line. A second eviction of a line waits for the PUTACK of the first.
  A request for a line may follow its PUTM before the PUTACK, and the L2
  sees the PUTM first.
- A fill that finds every way of its set pinned (pending UPGRADE, LR hold,
  read-modify-write lock) keeps its data in the fill buffer and sends no
  GRANTACK until it has installed the line.
- At reset both sides drop every open transaction.

The L2 model of the testbench must:

- answer each request as in the message table, after a latency of 20 cycles
  by default and 40 for the isolation measurement,
- serialize transactions per line (one grant or snoop round at a time),
  taking a request for a busy line at once and answering it when the line is
  free, and drop ``l2_req_ready`` only at random for a bounded time,
- act as the directory for the other cores: snoop this L1 with SNPSHARED
  before granting a line it holds in E or M to another reader, and with
  SNPINV before granting a line it holds to another writer,
- make outside writes only after this L1's copy is invalidated, and report
  them to the scoreboard with their cycle,
- update its memory from PUTM data of the owner and from ACKDATA,
- keep the rules above and fail on a message that its state does not
  expect.

The message rules are model-checked. The note *L1 protocol model* gives the
checks, the choices the model settled and what it leaves out, and the note
*Pipeline ordering model* does the same for the race and line search rules
of `Requests that meet`_.

Protocol checks
---------------

The port checker (``dv/sva/lk_lsu_chk.sv``, bound to ``lk_lsu``) asserts the
rules for the core above and the rules below. The partner rows are breaches
by the walker or L2 model. The LSU rows are obligations of the LSU and fail
the test like any mismatch.

======================= ======================================================
Check                   Rule
======================= ======================================================
ptw_rsp_match           A walker response names a thread with a walk
                        accepted in an earlier cycle and not yet answered,
                        and ``ptw_rsp_fault`` is not 3.
l2_rsp_match            A response names an open id with the expected
                        message and grant (message table), and DATA beats
                        come beat 0 first.
l2_snoop_window         No snoop for a line between its grant and the
                        GRANTACK.
l2_snp_hold             ``snp_*`` is stable from valid until taken.
partner_reset_quiet     ``l2_rsp_valid`` and ``ptw_rsp_valid`` are low until
                        the first cycle after reset.
lsu_reset_outputs       Every ready and output valid is low while in reset,
                        and every ready is high in the first cycle after it.
lsu_req_hold            ``ptw_req_*``, ``l2_req_*`` and ``snp_rsp_*`` are
                        stable from valid until taken.
lsu_alloc_index         Each transferring lane gets an entry that no live op
                        holds, distinct within the cycle, and no thread
                        passes its cap.
lsu_pred                ``pred_valid`` only on a lane that transferred a load
                        in the previous cycle, naming an older store-kind op
                        of its thread.
lsu_wb_cycle            A load accepted in c writes back on its pipe in c+3,
                        or c+4 when split, unless discarded before.
lsu_wb_final            Each allocated load gets exactly one final writeback
                        unless discarded first, and nothing after it.
lsu_wb_fields           A writeback names a live load by thread, entry and
                        ROB id. FWD_SQ names the entry of an older store of
                        its thread that the load's stage 2 selected. The
                        store may have moved to the store buffer since, and
                        its entry may have been allocated again.
lsu_stc_once            One store complete per ``sta``, no earlier than c+4.
lsu_ord_once            One ordered completion per committed FENCE, LR, SC or
                        AMO, no earlier than the cycle after its commit, and
                        none for other ops.
lsu_viol_target         A violation names a live, uncommitted load of its
                        thread.
lsu_discard_silent      No writeback, store complete, ordered completion or
                        violation for an op discarded in an earlier cycle.
lsu_ptw_one             At most one walk per thread outstanding.
lsu_l2_ids              Requests use ids as specified, with one open
                        transaction per id, at most one GETS, GETM or UPGRADE
                        and one PUTM open per line, and PUTM and ACKDATA
                        beats in pairs with nothing between them.
lsu_grantack            One GRANTACK per DATA or UPGRADEACK, after it.
lsu_snp_order           One snoop response per snoop, in order.
======================= ======================================================

Register accesses have no port rule.
