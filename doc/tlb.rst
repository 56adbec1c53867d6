Data TLB
========

The data TLB (``lk_tlb``) translates the virtual addresses of both load pipes
and the store-address pipe. It holds 48 entries in flops and compares all of
them in parallel on each of its three lookup ports. Misses go to the external
page table walker, one walk per thread at a time, and the result is installed
in one cycle. Entries are tagged with the thread and the ASID, so an address
space switch needs no flush.

Every lookup in cycle ``c`` sees the entries, the held faults and the
translation controls as they stood at the end of cycle ``c-1``. Everything that happens in cycle ``c`` (an install, an SFENCE.VMA, a
generation advance, reference bit updates) is seen from cycle ``c+1``.

Entries
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - valid
     - 1
     - reset to 0
   * - thread
     - 1
     - thread of the walk that installed the entry
   * - asid
     - 16
     - ASID field of the satp that the walk carried
   * - global
     - 1
     - bit G of the returned PTE
   * - vpn
     - 36
     - VA[47:12] of the walk
   * - size
     - 2
     - 4 KiB, 2 MiB, 1 GiB or 512 GiB (level 0 to 3)
   * - ppn
     - 28
     - PTE PPN bits [27:0], PA[39:12]
   * - beyond
     - 1
     - PTE PPN bits above the PA width (PTE[53:38]) are not all zero
   * - R, W, X, U, A, D
     - 6
     - PTE permission and status bits
   * - referenced
     - 1
     - not-recently-used bit, reset to 0

An entry matches a lookup when it is valid, its thread equals the lookup's
thread, its ASID equals the ASID of that thread's satp or its global bit is
set, and the VPN bits above the page size are equal. A 2 MiB page ignores
VPN[8:0], a 1 GiB page VPN[17:0] and a 512 GiB page VPN[26:0].

At most one entry can match a lookup. An install invalidates, at the same
clock edge, every other entry of its thread whose page overlaps the new page
and that could match under one ASID (either entry is global, or the ASIDs are
equal). A thread only walks after a miss, so this matters only when software
changed a mapping without the fence that the privileged specification asks
for, and it keeps such software from seeing the OR of two PPNs.

Translation is on for a thread when its satp mode is Sv39 (8) or Sv48 (9) and
its effective privilege is not M. Any other mode is bare. With translation
off the PA is VA[39:0].

The PA of a hit takes its low bits from the VA: PA[11:0] always, PA[20:12]
for 2 MiB and larger, PA[29:21] for 1 GiB and larger, and PA[38:30] for
512 GiB. The other PA bits come from the entry's PPN.

Ports
-----

Lane ``p`` of a lookup port vector is lookup port ``p``: 0 for load pipe 0,
1 for load pipe 1 and 2 for the store-address pipe. Per-thread vectors hold
thread 0 in the low bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Dir
     - Stage
     - Meaning
   * - ``clk``
     - 1
     - in
     -
     - core clock
   * - ``rst_n``
     - 1
     - in
     -
     - active-low reset (the top's synchronized reset)
   * - ``xlat_satp``
     - 2 x 64
     - in
     - level
     - satp of each thread (mode [63:60], ASID [59:44], root PPN [43:0])
   * - ``xlat_priv``
     - 2 x 2
     - in
     - level
     - effective privilege of loads and stores (U 0, S 1, M 3, and 2 acts as S)
   * - ``xlat_sum``
     - 2
     - in
     - level
     - mstatus.SUM of each thread
   * - ``xlat_mxr``
     - 2
     - in
     - level
     - mstatus.MXR of each thread
   * - ``sfence_valid``
     - 1
     - in
     -
     - SFENCE.VMA, one cycle, no ready
   * - ``sfence_thread``
     - 1
     - in
     -
     - thread of the fence
   * - ``sfence_va_valid``
     - 1
     - in
     -
     - rs1 is not x0
   * - ``sfence_va``
     - 48
     - in
     -
     - VA from rs1 (bits 47:0)
   * - ``sfence_asid_valid``
     - 1
     - in
     -
     - rs2 is not x0
   * - ``sfence_asid``
     - 16
     - in
     -
     - ASID from rs2
   * - ``ptw_req_valid``
     - 1
     - out
     - walk
     - walk request
   * - ``ptw_req_ready``
     - 1
     - in
     - walk
     - walker accepts the request
   * - ``ptw_req_thread``
     - 1
     - out
     - walk
     - thread of the walk
   * - ``ptw_req_vpn``
     - 36
     - out
     - walk
     - VA[47:12] to translate
   * - ``ptw_req_satp``
     - 64
     - out
     - walk
     - satp to walk with
   * - ``ptw_rsp_valid``
     - 1
     - in
     - walk
     - walk result, no ready
   * - ``ptw_rsp_thread``
     - 1
     - in
     - walk
     - thread of the walk that ended
   * - ``ptw_rsp_pte``
     - 64
     - in
     - walk
     - leaf PTE
   * - ``ptw_rsp_level``
     - 2
     - in
     - walk
     - level of the leaf (0 for 4 KiB up to 3 for 512 GiB)
   * - ``ptw_rsp_fault``
     - 2
     - in
     - walk
     - 0 leaf found, 1 page fault, 2 access fault
   * - ``tlb_lookup_valid_s2``
     - 3
     - in
     - 2
     - lookup on the port
   * - ``tlb_lookup_thread_s2``
     - 3 x 1
     - in
     - 2
     - thread of the op
   * - ``tlb_lookup_va_s2``
     - 3 x 64
     - in
     - 2
     - full virtual address, registered at the end of stage 1
   * - ``tlb_lookup_read_s2``
     - 3
     - in
     - 2
     - op reads memory (load, LR, AMO)
   * - ``tlb_lookup_write_s2``
     - 3
     - in
     - 2
     - op writes memory (store, SC, AMO)
   * - ``tlb_pa_s2``
     - 3 x 40
     - out
     - 2
     - physical address, meaningful with ``tlb_hit_s2``
   * - ``tlb_hit_s2``
     - 3
     - out
     - 2
     - translation done without fault
   * - ``tlb_miss_s2``
     - 3
     - out
     - 2
     - no translation yet, the op waits for ``tlb_walk_done`` of its thread
   * - ``tlb_fault_s2``
     - 3
     - out
     - 2
     - the op takes an exception with ``tlb_cause_s2``
   * - ``tlb_cause_s2``
     - 3 x 5
     - out
     - 2
     - 5, 7, 13 or 15, meaningful with ``tlb_fault_s2``
   * - ``tlb_walk_done``
     - 2
     - out
     - walk
     - one-cycle pulse per thread, a walk of that thread has ended

A lookup with ``tlb_lookup_write_s2`` low is a read. With it high the op is a
store, and an AMO when ``tlb_lookup_read_s2`` is also high. When
``tlb_lookup_valid_s2`` is high exactly one of ``tlb_hit_s2``,
``tlb_miss_s2`` and ``tlb_fault_s2`` is asserted, and when it is low none is.
``tlb_pa_s2`` is driven on every cycle and is not known to be meaningful
without a hit.

Timing
------

The lookup inputs come straight from the stage 2 pipe registers of the AGU.
Stage 2 also carries the L1 tag compare, so the path from the VA register
through the VPN compare and the 48-way AND-OR of the PPN to ``tlb_pa_s2`` is
kept free of any other logic. The ASID and thread compares use only
registered state and settle before the VA compare does. The permission and
fault logic selects the matching entry's bits with its own AND-OR and runs
beside the PA select, never in front of it.

.. list-table::
   :header-rows: 1

   * - Output
     - Where it comes from
   * - ``tlb_pa_s2``
     - combinational in stage 2, from the VA register and the entry flops (early)
   * - ``tlb_hit_s2``, ``tlb_miss_s2``, ``tlb_fault_s2``, ``tlb_cause_s2``
     - combinational in stage 2, later than the PA, registered by the pipe at the end of stage 2
   * - ``ptw_req_valid``, ``ptw_req_thread``
     - flops, through a two-way thread select driven by flops
   * - ``ptw_req_vpn``, ``ptw_req_satp``
     - per-thread flops through the same select
   * - ``tlb_walk_done``
     - flops

The unit registers ``xlat_satp``, ``xlat_priv``, ``xlat_sum`` and
``xlat_mxr`` and works only from the copies, so a change on these inputs is
seen by lookups one cycle later. The copies have no reset and load in every
cycle, reset included, so the first lookup after reset sees the values
presented in the last cycle of reset.

The unit also registers ``ptw_rsp_*``, so no install logic depends on when
the walker drives its response within the cycle. A response presented in
cycle ``r`` acts in cycle ``r+1``, which this note calls its response cycle,
and a leaf is installed at the end of the response cycle.

The longest register-to-register path of the replacement runs from the entry
flops through the victim select into the all-set test and the reference
bits. The victim select finds the lowest entry of every candidate set side
by side (invalid entries, unreferenced entries, and per thread its own
unreferenced and its own entries), and the set flags, each a 48-input OR of
flops, only pick among them. In the next-state logic the victim enters each
reference bit and the all-set test once, as the last term, and the all-set
test is an AND over the entries of a term formed without the victim.

Lookup outcome and fault priority
---------------------------------

With translation on for the lookup's thread, the first rule that applies
decides the outcome:

#. The VA is not canonical (Sv39: VA[63:39] not all equal to VA[38], Sv48:
   VA[63:48] not all equal to VA[47]). Page fault.
#. An entry matches and the permission check below fails. Page fault.
#. An entry matches and its beyond bit is set. Access fault.
#. An entry matches. Hit, with the PA built as above.
#. The thread holds a fault whose VPN equals VA[47:12]. The held fault, page
   or access.
#. Miss.

The permission check fails when any of these holds:

- the privilege is U and the entry's U bit is clear,
- the privilege is S, the entry's U bit is set and SUM is clear,
- the op reads (``tlb_lookup_write_s2`` low, or ``tlb_lookup_read_s2``
  high) and R is clear, unless MXR and X are both set,
- the op writes and W is clear,
- A is clear,
- the op writes and D is clear.

With translation off there is no canonical check. The op takes an access
fault when VA[63:40] is not zero and hits otherwise.

A page fault gives cause 15 when ``tlb_lookup_write_s2`` is high and 13 when
it is low. An access fault gives 7 and 5 in the same way. The fault value
(tval) is always the VA that the lookup port presented, all 64 bits, so a
split access reports the address of the half that faulted. The unit itself
carries no tval.

Walks
-----

Each thread keeps, for each lookup port, at most one waiting miss. It is the
VPN of the latest miss of that thread on that port that neither started a walk
nor shares one. A miss shares a walk when its VPN equals the VPN of the
thread's walk in progress, or of the walk captured in the same cycle.

In a cycle ``c`` in which a thread has no walk in progress, a port is a
candidate for that thread when it misses for the thread in ``c`` or holds a
waiting miss of the thread. Its VPN is that of its miss in ``c`` if it has
one, and its waiting miss otherwise. Each thread has a start port (0 after
reset). The first candidate in the order start, start + 1, start + 2
(modulo 3) wins, and at the end of ``c`` the thread captures a walk with the
winner's VPN and the registered satp copy of ``c``, and its start port moves
to the port after the winner. A walk is in progress from the cycle after its
capture up to and including its response cycle. A waiting miss can
therefore start a walk in a cycle in which no lookup misses, and a port that
holds one wins at the latest the third capture of its thread, unless an
advance clears it first.

At the end of every cycle the waiting misses of a thread are updated, the
first rule that applies deciding for each port:

#. An advance of the thread's generation (see Generations) clears them all.
#. The winner of a capture has its waiting miss cleared.
#. A miss of the thread on the port in that cycle that shares no walk
   becomes the port's waiting miss, replacing any older one.
#. A waiting miss equal to the VPN captured in that cycle is cleared.

Every miss waits for the next ``tlb_walk_done`` pulse of its thread and then
looks up again, whether or not its VPN was walked.

Request handshake:

- ``ptw_req_valid`` rises in the cycle after the capture and stays high,
  with its thread, VPN and satp unchanged, until ``ptw_req_ready`` is seen
  high with it.
- With requests of both threads waiting, the thread that did not win the
  last accepted request goes first (thread 0 after reset). A request that is
  being presented is never replaced by the other thread's.
- ``ptw_req_valid`` never depends on ``ptw_req_ready`` in the same cycle.

Response handshake:

- The walker returns exactly one response per accepted request, in a later
  cycle, on ``ptw_rsp_*`` with the request's thread. The two threads' walks
  may end in either order.
- A response for a thread that has no accepted request at its response
  cycle is ignored. The walker is reset with the LSU, so a walk in progress
  at reset never answers.
- ``ptw_rsp_level`` is 0 for a 4 KiB leaf and up to 2 (Sv39) or 3 (Sv48)
  for a superpage. The walker reports a non-leaf, invalid or reserved PTE
  met on the way down as a page fault, and a PTE fetch outside memory as an
  access fault. It sets G in the returned PTE when any PTE of the walk had G
  set.

A response for thread ``t`` presented in cycle ``r`` and not ignored always
ends the walk at the end of its response cycle ``r+1`` and raises
``tlb_walk_done[t]`` for one cycle in cycle ``r+2``. A held fault is seen from cycle ``r+2`` as well.
Every miss reported in cycle ``c`` is therefore followed by a
``tlb_walk_done`` pulse of its thread in a cycle after ``c``. A fresh
response (see Generations) is then treated as follows:

#. ``ptw_rsp_fault`` 1 holds a page fault, and any other non-zero value holds
   an access fault.
#. With ``ptw_rsp_fault`` 0 the leaf is checked again. It gives a held page
   fault when V is clear, when R and X are both clear, when W is set and R is
   clear, when any of PTE[63:54] is set, when the level is 3 in an Sv39 walk,
   or when the superpage is misaligned (PTE PPN[8:0] not zero at level 1 or
   more, PPN[17:9] at level 2 or more, PPN[26:18] at level 3).
#. Otherwise the leaf is installed.

A held fault records the walk's VPN and its kind (page or access) and
replaces the thread's earlier held fault. It serves rule 5 of the lookup
outcome, so every op waiting for the walk completes with the exception when
it looks up again. It stays until the thread's generation advances or the
thread holds a newer fault. A lookup that matches an entry never uses the
held fault. A leaf that fails only the permission check is installed, and the
check raises the fault at each lookup.

Generations
-----------

Each thread has a translation generation. It advances in a cycle in which
``sfence_valid`` is high for that thread, or in which any of the thread's
``xlat_satp``, ``xlat_priv``, ``xlat_sum`` or ``xlat_mxr`` differs from its
value in the previous cycle. A walk is stale when its thread's generation
advances in any cycle from the cycle that captured it up to and including its
response cycle (the cycle after the walker presented the response). A stale
response installs nothing, holds no fault and still raises
``tlb_walk_done``, so its waiters look up again and walk again.
An advance also drops the thread's held fault at the end of that cycle. The
other thread is never touched.

Hardware keeps the generation as a stale bit on the walk in progress, which
is exact because each thread has at most one walk.

SFENCE.VMA
----------

A fence acts at the end of the cycle in which ``sfence_valid`` is high and
invalidates entries of ``sfence_thread`` only:

.. list-table::
   :header-rows: 1

   * - ``sfence_va_valid``
     - ``sfence_asid_valid``
     - Entries of the thread invalidated
   * - 0
     - 0
     - all, global ones included
   * - 0
     - 1
     - non-global entries whose ASID equals ``sfence_asid``
   * - 1
     - 0
     - entries that cover ``sfence_va``, global ones included
   * - 1
     - 1
     - non-global entries that cover ``sfence_va`` and whose ASID equals
       ``sfence_asid``

An entry covers the VA when its VPN equals ``sfence_va[47:12]`` above its
page size, as for a lookup. The core passes only VA[47:0], so a fence with a
non-canonical rs1 acts on the entries that cover its low 48 bits rather than
on none. Dropping entries is always safe. Every fence also advances the
thread's generation. Lookups in the fence cycle still see the old entries.

Replacement
-----------

Each entry has a referenced bit. It is set when the entry matches a valid
lookup of a thread with translation on, whatever the outcome, and when the
entry is installed, and it is cleared when the entry is invalidated. If at
the end of a cycle every entry that is valid after that cycle's installs and
invalidations would have its bit set, all bits are cleared instead, except
those of the valid entries that matched a lookup or were installed in that
cycle.

An install for thread ``t`` picks its entry from the state at the start of
the response cycle:

#. If ``t`` holds 40 or more valid entries, the candidates are ``t``'s own
   valid entries.
#. Otherwise, if any entry is invalid, the lowest-numbered invalid entry is
   taken.
#. Otherwise the candidates are all entries.

Among the candidates the lowest-numbered entry with its referenced bit clear
is taken, or the lowest-numbered candidate when every bit is set. A thread
that holds 40 entries therefore never takes one from its sibling, which keeps
at least 8. An install and a fence of the other thread in the same cycle may
name the same entry, and the install wins.

Reset
-----

Reset clears every valid and referenced bit, the walks in progress, the
waiting misses, the start ports, the held faults, the registered response
and the request arbiter. ``ptw_req_valid`` is low during reset. The lookup
ports have no ready. A lookup in the first cycle after reset follows the
outcome rules with no valid entry and no held fault, so with translation on
it misses (or faults on a non-canonical VA) and starts a walk.

Verification
------------

The directed test (``dv/unit/tlb_directed``) runs the unit alone against a
page table walk and translation reference of its own, with the bound checker
(``dv/sva/lk_tlb_chk.sv``) asserting the walker handshake, one walk per
thread, one matching entry per port, one outcome per lookup and no install or
held fault from a stale walk. Its cases are:

- lookups in the first cycle after reset, bare and with Sv39,
- every page size of Sv39 and Sv48, both halves of the address space,
- ASID, global and thread match,
- every permission rule over U and S, SUM, MXR and M, for loads, stores and
  AMOs,
- access faults from PTE PPN bits beyond the PA, from the walker and in bare
  mode, and their order against page faults,
- misaligned superpages at each level, reserved PTE bits and leaves that a
  walker should never return,
- non-canonical addresses, which start no walk,
- all SFENCE.VMA variants, global entries, superpages and the other thread,
- walks made stale by a fence, an ASID switch, a SUM or privilege change,
  including a change in the capture cycle and one in the response cycle,
- held faults, their replacement and their drop on an advance,
- walk sharing across ports, the rotating capture with waiting misses, a
  miss during a walk and the request arbitration under backpressure,
- the 40-entry rule, including installs of both threads in consecutive
  cycles,
- overlapping installs after a remap without a fence,
- reset with a walk accepted and with a request waiting,
- walker responses with no accepted request, which are ignored,
- 20,000 cycles of random lookups on all ports over three address spaces,
  with walker backpressure, control changes, fences and page table edits
  (each edit is fenced on both threads before the next lookup, so the
  current tables are the reference for every hit and fault).

The test passes on three seeds, also from a random initial state of the unit.
The held faults have no port, so the testbench reads them from the unit's
own held state.

The reference test (``dv/unit/tlb_ref``) runs random lookups, fences and
walks against state and translation models of its own, written
independently from this note, on four seeds. In every cycle it checks the
walk request, ``tlb_walk_done``, the held fault and VPN of each thread, and
the outcome of every lookup against the models.

The unit is laid out by its parts (one entry, one lookup port, the walk
control and the replacement), whose figures are in the layout note.

Synthesis
---------

Two inputs of the replacement state arrive late in the cycle. One is the
install valid, which waits for an advance of the same cycle from the fence
or the translation controls, and the other is the fence's own kills. We
therefore form the next reference bits and limit flags twice, as if the
victim were installed and as if nothing were, each from the victim, the
overlap compares and the lookups, and the install valid only selects one of
the two. Within each, the all-set test is formed as if no entry were fenced,
and a fenced entry that is not reinstalled only drops out of it at the end.
A fenced entry of a thread clears that thread's limit flag without a
recount. This is exact because no thread holds more than 40 entries, so one
entry less takes it below the limit. The flag is not used in the next cycle
anyway, because the fence makes the thread's walk stale.

A trial synthesis of the unit alone at the slow corner, with the VA arriving
80 ps after the clock edge and the PA required 1.3 ns after it, put
``tlb_pa_s2`` at about 1.1 ns and the lookup outcome at about 1.2 ns. It met
the cycle by the synthesis estimate of the layout with a few picoseconds to
spare. Apart from the PA, the longest paths run from the entry flops through
the victim select to the reference bits and the per-thread limit flags. The
victim select finds the lowest entry of every candidate set side by side,
each by a log-depth OR prefix over the 48 entries, and the set flags only
pick among them.

Under the block's port budget (inputs at 40 % of the cycle, outputs due at
60 %), a synthesis of the unit alone shows ``tlb_lookup_va_s2`` to
``tlb_fault_s2`` and ``tlb_pa_s2`` as input-to-output routes that miss by up
to about 150 ps. They are not routes of the block, because the lookup VA is
the AGU's stage 2 register and the outcome is registered by the pipe at the
end of stage 2. At the top they are register-to-register paths of a full
cycle. The paths from the lookup VA into the walk registers, up to 111 ps
short there, are full-cycle paths in the block for the same reason.

In the latest unit run every register of the replacement met the cycle with
more than 300 ps to spare, its worst path starting at ``sfence_va``. In the
synthesis of the whole block, the reference bits missed by up to 31 ps on
paths from ``xlat_satp`` through the install valid while a single outcome
was formed. With the two outcomes, no path from a block input into the
replacement state is among the 500 worst end points. With the victim
entering the all-set test last, the register-to-register path from an
entry's valid bit into the reference bits has about 250 ps to spare in the
synthesis of the whole block.
