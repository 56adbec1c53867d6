Address generation and pipe control
===================================

The address generation unit (``lk_agu``) runs the two load pipes, the
store-address pipe and the store-data pipe. It picks what enters each pipe,
forms the virtual address, splits misaligned accesses, carries every access
through its stages with the fields that the kill and the queue writes need,
and assembles the load writeback and the store complete. The queues, the
TLB, the forwarding network and the L1 do the work of each stage. The unit
drives their stage ports and collects their results.

Load pipe
---------

Each load pipe carries one access per cycle. An access is a whole load or
one half of a split load. A load accepted from the core in cycle c is in
stage 1 in c and writes back in c+3.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work in the unit
     - Registered at the end of the stage
   * - 1
     - source select, ``base + offset`` (64 bits), split detect, byte mask,
       L1 tag read launch, ROB id and epoch of the LQ entry, kill compare
     - valid, thread, ROB id, LQ entry, epoch, VA of the access, first-byte
       VA[2:0], size, sign, split, half
   * - 2
     - TLB lookup, forwarding candidate search, L1 tag compare, LQ stage 2
       write (PA word, mask, VA for re-issue)
     - TLB outcome and cause, PA[39:3]
   * - 3
     - frame to the forwarding select, filter insert, PROBE check, snapshot
       lanes, L1 data read and miss handling
     - PROBE result and slot
   * - 4
     - outcome per half, split merge, align and sign extension, LQ stage 4
       write, replay insert, writeback
     - lower-half result of a split

Stage 1 does no address work besides the add. Only the low 12 bits are
added, and the upper 52 bits are the base, the base plus one or the base
minus one, picked by the low carry and the offset's sign (see `Registers and
timing`_). Split detect uses only the low three sum bits and the size.
The upper half of a split computes its VA in its stage 1 slot, from the
lower half's stage 2 register, as ``(VA & ~7) + 8``. That is a 61-bit
increment with no add in front of it.

Stage 4 selects each half's doubleword (forwarded or L1, both registered),
shifts it by the first-byte offset and extends it. The writeback outputs are
combinational from stage 4 registers. No input of the cycle reaches
``wb_data``.

Store pipes
-----------

The store-address pipe runs S1 to S5. S1 forms the VA, reads the op's kind
and ROB id from the SQ entry, and writes the VA and size into the SQ (both
halves of a split store at once, in the lower half's S1). S2 looks the half
up in the TLB and writes its frame, miss or fault into the SQ. S3 presents
the half to the disambiguation unit as a store probe. S4 carries it while
the LQ store CAM runs. S5 reports the store complete on ``stc_*``, for a
split store in the upper half's S5.

An LR, SC or AMO is never split. If its VA is not aligned to its size it
takes the misaligned cause (4 for LR, 6 for SC and AMO) at S2 without a TLB
lookup. LR sends no store probe, because it writes nothing.

The store-data pipe is one cycle. A ``std`` transfer goes straight to the
data write of the SQ, and ``std_ready`` is the per-thread ready register of
the SQ.

Issue arbitration
-----------------

Each load pipe owns one stage 1 slot per cycle. The owner of the slot in
cycle c+1 is fixed at the end of cycle c, in this order:

#. The upper half of a split whose lower half is in stage 1 in c. The two
   halves of one load always take consecutive slots of one pipe.
#. A woken replay from the replay queue. ``agu_rei_ready[p]`` is high in c
   unless rule 1 holds, and a transfer in c puts the load in stage 1 in c+1.
#. A woken parked load from the LQ re-issue register. The register is taken
   by the lowest-numbered pipe that rules 1 and 2 leave free, when the
   load's thread has a credit (see `Issue readies`_).
#. Core issue, through ``ld_ready``.

Rules 2 and 3 are "oldest first" within each source, because the replay
queue and the LQ pick by age. Rule 1 comes before the replays because the
upper half has no other slot. A replay offered in the cycle of a lower half
waits one cycle and still goes ahead of core issue.

The store-address pipe follows the same scheme: the upper half of a split
store, then the SQ re-issue register (``sq_rei_*``, stores whose walk has
returned), then core ``sta``.

A re-issued load carries a 48-bit VA. The unit rebuilds the 64-bit VA by
sign extension of bit 47, which is exact for every load that passed its
canonical check once.

Split accesses
--------------

An access is split when ``VA[2:0] + 2^size > 8``. The lower half reads the
doubleword of VA and the upper half the next doubleword, which lies in the
next page when VA[11:3] is all ones. Each half has its own TLB lookup, LQ
stage 2 and stage 4 writes, forwarding search, L1 access and filter insert.
The byte masks are the two halves of ``((1 << 2^size) - 1) << VA[2:0]``
over 16 bytes.

The pipe drops ``ld_ready`` of both threads for the cycle after it accepts
a split load, and ``sta_ready`` likewise after a split store.

A split load writes back once, in the stage 4 of its upper half, which is
c+4 for a load accepted in c. The lower half's result is held in a register
for that cycle. The outcome follows this priority:

#. lower half exception, with its cause and ``tval = VA``,
#. lower half replay, with its reason and event,
#. upper half exception, with its cause and ``tval = (VA & ~7) + 8``,
#. upper half replay,
#. data: the ``2^size`` bytes at VA[2:0] of the 16 bytes
   ``{upper doubleword, lower doubleword}``, extended. The outcome is FWD_SQ
   if either half forwarded from the SQ (``wb_fwd_sq`` is the lower half's
   store if it had one), else FWD_SB if either half forwarded from the store
   buffer, else HIT.

Within one half the first of these decides:

#. TLB fault: exception with the TLB's cause,
#. TLB miss: replay TLB,
#. a pending line search on the half's line: replay PROBE, event the probe
   slot,
#. forwarding replay (ATOMIC, PARTIAL, STDATA), event the store's ROB id,
#. forwarding data (FWD_SQ, FWD_SB),
#. L1 replay (BANK, MSHR, MISS), event the MSHR for MISS,
#. L1 data (HIT).

Forwarded data wins over an L1 replay, because the load needs no L1 byte.
Each half writes its executed and forwarded-from state into the LQ in its
stage 4. A half is executed when its outcome is data. The upper half of a
split load is written as executed only when the lower half took its data as
well. The load is issued again whole when either half replays, and the LQ
must not keep the upper half as read across that replay. A half that
forwarded from an SQ store that had already committed (``fwd_committed_s4``)
is written as forwarded from the store buffer, because the core may have
reused the ROB id of that store. The writeback still reports FWD_SQ with the
entry.

A split store reports one store complete, in the upper half's S5. A lower
half that faulted wins. When the lower half missed, an upper-half fault is
reported to the SQ as a miss, so that the store re-enters after the walk and
the upper fault is raised only once the lower half has translated. When the
lower half faulted, the upper half writes nothing into the SQ. A pass that
ends with a miss in either half reports no store complete.

Issue readies
-------------

Every ready is a register. Readies are low in reset and are first loaded at
the first clock edge after reset.

``ld_ready[p*2+t]`` for cycle c+1 is loaded at the end of cycle c. It is
high when the slot of pipe ``p`` in c+1 belongs to core issue and thread
``t`` has room for one more load under both of these limits:

- Replay credits. ``N_t`` counts the loads of thread ``t`` in stages 1 to 3
  of both pipes in c, including core issues accepted in c, and those in
  stage 4 that present a replay insert in c. A split load counts once. The
  loads that may enter stage 1 in c+1 from core issue and from the LQ
  re-issue register are at most ``rpl_credit_t - N_t``. Replay queue
  re-issues need no credit.
- MSHR quota, only while the sibling is active (``thr_active``). ``H_t`` is
  ``dc_mshr_count_t`` plus the halves of ``t`` that can still take an MSHR
  in c, plus the re-issues of ``t`` entering stage 1 in c+1. The halves
  counted are those in stages 1 and 2 and those in stage 3 with
  ``dc_ld_hit_s3`` low. The lower half of a split in stage 1 counts its
  upper half too, which enters stage 1 in c+1 without a ready. Core issues
  of ``t`` in c+1 are at most ``LK_MSHR_QUOTA_SHARED - H_t``.

A load in stage 4 that finishes needs no replay entry, so a thread with 8
credits can take two loads in every cycle on L1 hits. The quota counts
halves, not loads, because each half of a split is an L1 access of its own
and can take an MSHR. A stage 3 half that hit the L1 tags takes no MSHR and
leaves the count, so a thread whose loads hit has ``H_t = 4`` and keeps two
loads a cycle while its sibling is active. Counting every stage 3 load gave
it only 1.5.

A stage 3 half that missed is counted in the cycle in which the L1 allocates
its MSHR, and ``dc_mshr_count`` holds that MSHR from the next cycle. Because
of this, a thread that misses on every load while its sibling is active
never has more halves in stages 1 to 3 than its free quota, none of its
loads replays with ``LK_RPL_MSHR`` unless its own ownership requests take
MSHRs in the meantime, and each miss costs its issue slot and one re-issue
after the fill.

Loads taken up to the first cycle in which the sibling is active are the
exception. Their readies were loaded while the sibling held nothing and
checked no quota, so such a load can still replay with ``LK_RPL_MSHR`` when
its stage 3 meets the quota of 6. For example, when the sibling allocates in
c, the L1 applies that quota from c+1, and a load taken in c+1 was readied in
c and reaches stage 3 in c+3. The replay needs no more than the credit that
the load was taken under, and the thread's own MSHR frees wake it.

Two cases stay in the count although they may not need an MSHR. A half
without a translation counts unless the L1 shows a hit, because the L1
counts a pipe 0 tag miss against pipe 1's quota with or without a
translation. A half that forwards counts too, because the L1 takes an MSHR
for a tag miss whatever the forwarding result.

When the room is one load, only the lowest-numbered pipe whose slot is free
gets the ready. When it is two or more, both pipes do.

In the first cycle after the internal reset ends, ``rpl_credit`` still holds
its reset value of zero while every pipe stage and replay entry is empty. The
readies loaded at the end of that cycle therefore take a room of two loads per
thread, which the empty replay queue covers at every cap. In the LSU no load
is taken under them, because they apply in the first cycle in which
``alloc_ready`` is high, and a load names an entry allocated in an earlier
cycle. The credits formed in that cycle therefore need to keep no room for
them.

``sta_ready`` of both threads is low in a cycle that the upper half of a
split store or an SQ re-issue owns, and high otherwise. ``std_ready`` is the
SQ's ready.

Kill
----

The flush controller sends ``kill_valid[t]`` and ``kill_rob[t]``. Every
stage of every pipe, and the stage 1 access of the same cycle, compares its
ROB id when its thread is killed, and an access with ``(rob - kill_rob) mod
256 < 128`` does not advance. The other thread is not compared.

Because a violation does not drop the readies, the core can issue a load or
store of the discarded range in the violation cycle. That stage 1 access is
killed in the same cycle. It writes nothing into the SQ at S1 and does not
enter stage 2. A re-issue taken in a kill cycle is killed the same way.

Outputs of a stage in the kill cycle are still presented (the writeback in
stage 4, the store complete in S5, the filter insert in stage 3), which the
interface allows. From the next cycle the killed access is gone.

Ports
-----

Per-pipe and per-thread vectors have pipe 0 or thread 0 in the low bits.
``I`` is the LQ index width, ``J`` the SQ index width, ``N`` is
``LQ_ENTRIES`` and ``M`` is ``SQ_ENTRIES``.

Core
~~~~

The unit has the load issue, store-address issue, writeback and store
complete ports of *Lyskamm-LSQ interface* (``ld_*``, ``sta_*``, ``wb_*``,
``stc_*``), with the same names and widths, and the store-data issue signals
``std_valid``, ``std_thread`` and ``std_ready``. The SQ takes ``std_sq`` and
``std_data`` from the top.

Flush controller and replay queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``kill_valid``, ``kill_rob``
     - 2, 2 x 8
     - in
     - kill of each thread from this ROB id on
   * - ``rpl_rei_valid``, ``rpl_rei_thread``, ``rpl_rei_rob``
     - 2, 2 x 1, 2 x 8
     - in
     - replay re-issue register of each pipe
   * - ``rpl_rei_lq``, ``rpl_rei_epoch``
     - 2 x I, 2
     - in
     - its LQ entry and epoch
   * - ``rpl_rei_va``, ``rpl_rei_size``, ``rpl_rei_signed``, ``rpl_rei_split``
     - 2 x 48, 2 x 2, 2, 2
     - in
     - its access
   * - ``agu_rei_ready``
     - 2
     - out
     - the pipe takes its register in this cycle
   * - ``rpl_credit``
     - 2 x 5
     - in
     - replay entries each thread may still claim
   * - ``ins_valid_s4``, ``ins_thread_s4``, ``ins_rob_s4``
     - 2, 2 x 1, 2 x 8
     - out
     - the load in stage 4 replays
   * - ``ins_lq_s4``, ``ins_epoch_s4``
     - 2 x I, 2
     - out
     - its LQ entry and epoch
   * - ``ins_reason_s4``, ``ins_event_s4``
     - 2 x 3, 2 x 8
     - out
     - reason and event
   * - ``ins_va_s4``, ``ins_size_s4``, ``ins_signed_s4``, ``ins_split_s4``
     - 2 x 48, 2 x 2, 2, 2
     - out
     - the access, first-byte VA

Allocation and L1 counts
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``thr_active``
     - 2
     - in
     - the thread holds an LQ or SQ entry
   * - ``dc_mshr_count``
     - 2 x 4
     - in
     - MSHRs held by each thread

Load queue
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``lq_epoch``, ``lq_rob``
     - N, N x 8
     - in
     - epoch bit and ROB id of every entry, read at stage 1 of a core issue
   * - ``lq_rei_valid``, ``lq_rei_thread``, ``lq_rei_lq``, ``lq_rei_epoch``, ``lq_rei_rob``
     - 1, 1, I, 1, 8
     - in
     - LQ re-issue register (woken parked load)
   * - ``lq_rei_va``, ``lq_rei_size``, ``lq_rei_signed``, ``lq_rei_split``
     - 48, 2, 1, 1
     - in
     - its access
   * - ``agu_lq_rei_ready``
     - 1
     - out
     - a pipe takes the LQ re-issue register in this cycle
   * - ``agu_s2_valid``, ``agu_s2_lq``, ``agu_s2_epoch``, ``agu_s2_half``
     - 2, 2 x I, 2, 2
     - out
     - stage 2 write of a half that hit in the TLB
   * - ``agu_s2_word``, ``agu_s2_mask``
     - 2 x 37, 2 x 8
     - out
     - PA[39:3] and bytes of the half
   * - ``agu_s2_va``, ``agu_s2_size``, ``agu_s2_signed``, ``agu_s2_split``
     - 2 x 48, 2 x 2, 2, 2
     - out
     - first-byte VA and access, meaningful with half 0
   * - ``agu_s4_valid``, ``agu_s4_lq``, ``agu_s4_epoch``, ``agu_s4_half``, ``agu_s4_exec``
     - 2, 2 x I, 2, 2, 2
     - out
     - stage 4 result of a half
   * - ``agu_s4_fwd_sq``, ``agu_s4_fwd_rob``, ``agu_s4_fwd_sb``
     - 2, 2 x 8, 2
     - out
     - forwarded from the uncommitted SQ store with this ROB id, or from the
       store buffer or a committed SQ store
   * - ``agu_snap_valid``, ``agu_snap_lq``, ``agu_snap_half``
     - 4, 4 x I, 4
     - out
     - halves in stage 3 (lanes 0, 1) and stage 4 (lanes 2, 3) after a
       stage 2 hit, for the line snapshot

The load issue port of the core carries no ROB id. The unit reads it from
the entry (``lq_rob``), as it reads the epoch. The entry reads are an AND-OR
over the entries, and an index beyond the queue reads zero.

Store queue
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``sq_fwd_kind``, ``sq_fwd_rob``
     - M x 3, M x 8
     - in
     - kind and ROB id of every entry, read at S1
   * - ``sta_s1_valid``, ``sta_s1_sq``, ``sta_s1_va``, ``sta_s1_size``
     - 1, J, 48, 2
     - out
     - S1 write of a store (lower half only)
   * - ``sta_s2_valid``, ``sta_s2_sq``, ``sta_s2_half``
     - 1, J, 1
     - out
     - S2 result of one half
   * - ``sta_s2_miss``, ``sta_s2_fault``, ``sta_s2_frame``
     - 1, 1, 28
     - out
     - TLB miss, fault (TLB or misaligned), PA[39:12]
   * - ``sq_rei_valid``, ``sq_rei_thread``, ``sq_rei_sq``, ``sq_rei_va``, ``sq_rei_size``
     - 1, 1, J, 48, 2
     - in
     - SQ re-issue register (store whose walk has ended)
   * - ``sq_rei_ready``
     - 1
     - out
     - the store-address pipe takes the register in this cycle
   * - ``sq_std_ready``
     - 2
     - in
     - SQ data-write ready per thread, driven out as ``std_ready``
   * - ``agu_std_valid``
     - 1
     - out
     - ``std`` transfer, with ``std_thread``, ``std_sq`` and ``std_data``

Data TLB
~~~~~~~~

Lookup port ``p`` is load pipe ``p`` for ``p`` 0 and 1, and the
store-address pipe for 2.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``tlb_lookup_valid_s2``, ``tlb_lookup_thread_s2``, ``tlb_lookup_va_s2``
     - 3, 3 x 1, 3 x 64
     - out
     - lookup from the stage 2 registers
   * - ``tlb_lookup_read_s2``, ``tlb_lookup_write_s2``
     - 3, 3
     - out
     - load, LR and AMO read; store, SC and AMO write
   * - ``tlb_pa_s2``, ``tlb_hit_s2``, ``tlb_miss_s2``, ``tlb_fault_s2``, ``tlb_cause_s2``
     - 3 x 40, 3, 3, 3, 3 x 5
     - in
     - lookup result in the same cycle

Forwarding network
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``fwd_ld_valid_s2``, ``fwd_ld_thread_s2``, ``fwd_ld_rob_s2``
     - 2, 2 x 1, 2 x 8
     - out
     - access in stage 2
   * - ``fwd_ld_word_s2``, ``fwd_ld_mask_s2``
     - 2 x 9, 2 x 8
     - out
     - VA[11:3] of the half and its bytes
   * - ``fwd_ld_frame_s3``
     - 2 x 28
     - out
     - PA[39:12] of the half, register
   * - ``fwd_valid_s4``, ``fwd_outcome_s4``, ``fwd_reason_s4``
     - 2, 2 x 3, 2 x 3
     - in
     - forwarding result of the half in stage 4
   * - ``fwd_sq_s4``, ``fwd_rob_s4``, ``fwd_word_s4``
     - 2 x J, 2 x 8, 2 x 64
     - in
     - deciding store, its ROB id, forwarded bytes in place
   * - ``fwd_committed_s4``
     - 2
     - in
     - the deciding SQ store had committed

L1 load port
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``dc_ld_valid_s1``, ``dc_ld_index_s1``
     - 2, 2 x 9
     - out
     - half in stage 1 and its VA[11:3] (set VA[11:6], bank VA[5:3])
   * - ``dc_ld_valid_s2``, ``dc_ld_thread_s2``
     - 2, 2 x 1
     - out
     - half in stage 2 (a kill of the same cycle is not applied)
   * - ``dc_ld_pa_s2``, ``dc_ld_xlat_s2``
     - 2 x 40, 2
     - out
     - the TLB's PA and hit for the half
   * - ``dc_ld_hit_s3``
     - 2
     - in
     - the half in stage 3 hit the L1 tags, register
   * - ``dc_ld_replay_s4``, ``dc_ld_reason_s4``, ``dc_ld_mshr_s4``
     - 2, 2 x 3, 2 x 4
     - in
     - L1 replay (BANK, MSHR or MISS) and the MSHR of a MISS, register
   * - ``dc_ld_word_s4``
     - 2 x 64
     - in
     - doubleword read, register

Disambiguation
~~~~~~~~~~~~~~

These ports connect the load pipes and the store-address pipe with the
disambiguation unit (``lk_dis``). A load half in stage 3 goes to the filter
of its thread for the insert and, in the same cycle, to the probe queue,
which answers on ``dis_probe_replay_s3`` when a line event of that thread is
pending on the half's line (see *Disambiguation unit*, section Probe and
search). The unit registers the answer as the PROBE result of the half. A
translated store half in S3 goes to the store probe.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``agu_flt_valid_s3``, ``agu_flt_thread_s3``, ``agu_flt_lq_s3``, ``agu_flt_epoch_s3``, ``agu_flt_half_s3``
     - 2, 2 x 1, 2 x I, 2, 2
     - out
     - load half in stage 3 with a translation, for the filter insert
   * - ``agu_flt_line_s3``
     - 2 x 34
     - out
     - its PA[39:6], register
   * - ``dis_probe_replay_s3``, ``dis_probe_slot_s3``
     - 2, 2 x 3
     - in
     - a search of the thread is pending on the line, and its probe slot
   * - ``agu_sta_valid_s3``, ``agu_sta_thread_s3``, ``agu_sta_rob_s3``, ``agu_sta_sq_s3``
     - 1, 1, 8, J
     - out
     - store half in S3 that translated (STORE, SC, AMO), for the probe
   * - ``agu_sta_half_s3``, ``agu_sta_word_s3``, ``agu_sta_mask_s3``
     - 1, 37, 8
     - out
     - the half, its PA[39:3] and bytes

The filter insert is sent for every stage 3 half with a translation. The
filter inserts only halves that ``lq_flt_ins`` shows as not yet inserted, and
it must not insert for a stage that an earlier kill removed, which the unit
guarantees because a killed access leaves the pipe.

Registers and timing
--------------------

All stage contents are flops, reset only in their valid bits. ``ld_ready``,
``sta_ready``, the slot owners and the re-issue payload registers are flops.
``ld_ready`` is loaded from the stage valid bits, the core transfers of the
cycle and the L1's ``dc_ld_hit_s3``, which is a register of the L1.
``agu_rei_ready``, ``agu_lq_rei_ready`` and ``sq_rei_ready`` are
combinational from stage 1 (split detect from the low sum bits), the
re-issue valids and the credit counts. The credit count of
``agu_lq_rei_ready`` includes the stage 4 replay insert, which is decided
from the stage 4 registers of the unit, the forwarding network and the L1.

Outputs to the TLB, forwarding search and LQ in stage 2 come straight from
stage 2 registers, apart from the LQ's PA word, which is the TLB's PA. The
kill compare runs in every stage in parallel with the stage work, and only
gates the valid bit of the next stage.

The base of a core load or store arrives at 40 % of the cycle, so the
64-bit add is kept short. Each load pipe and the store-address pipe has an
address adder (``lk_agu_va_add``). Only the 12 bits under the offset go
through an adder. The bits above take the increment for a carry out of a
non-negative offset, the decrement for no carry with a negative one, and the
base bits otherwise. We form them without a carry chain:

- Two Sklansky prefix trees of two-input gates, beside the low add, find for
  every bit from 12 up whether the base bits between it and bit 12 are all
  ones or all zeros.
- The high bits for a low carry are the base bits, each flipped when the
  bits below it are all ones and the offset is not negative. The high bits
  for no carry are the base bits, each flipped when the bits below it are
  all zeros and the offset is negative.
- The low carry picks one of the two in a single multiplexer per bit.

The trees are written out gate by gate on purpose. Synthesis folded the
earlier form (base plus one, base minus one and a select) into one ripple
adder behind the low carry, and the block then missed the clock at the
stage 2 VA registers.

The ``ld_ready`` registers take their budget and MSHR quota room from
registers only: the replay credits, the stage 2 to 4 counts and the L1's
MSHR count. Each is compared with every amount from 0 to 7, and the
cycle's own additions (stage 1 loads, which hold the core issue of the
cycle, the LQ take and the re-issues entering) are summed on the side and
only select a compare. The room for one or two loads is the smaller of the
two rooms, so the two compares are simply ANDed. ``agu_lq_rei_ready`` takes
its credit test from the same compares.

Verification
------------

The unit testbench (``dv/unit/agu``) runs the unit with behavioural models
of the TLB, the L1 load port, the forwarding network and the line search,
written from their notes, and with models of the replay queue, the LQ and
SQ re-issue registers and the core. A reference model written from this
note and *Lyskamm-LSQ interface* computes, for every pass through a pipe,
the writeback, the replay insert, the LQ stage 2 and stage 4 writes, the
filter insert, the snapshot lanes, the TLB lookups, the SQ S1 and S2 writes,
the store probe and the store complete, each in its cycle, and every one is
compared in every cycle. It also computes the readies of the next cycle and
the re-issue readies from its own count of loads in the pipes, and compares
them exactly. Table entries (TLB misses and faults, pending searches,
forwarding stores, L1 replays) end after a random time, as a walk or fill
would, so that every replay finishes. The L1 model shows a stage 3 tag hit
that agrees with its stage 4 outcome: no hit before MISS or MSHR, either
value before BANK, and a random value for a half without a translation. The
reference counts the halves that can still take an MSHR from its own record
of the pipes and that bit.

The directed phases are:

- reset with a load on each pipe in the first cycle after it,
- every size, alignment and sign, within a doubleword and across a page,
- a replay against core issue, a replay behind a split, and a replay with
  an LQ re-issue in the same cycle,
- a kill of each thread at each of the five cycles from stage 1 to stage 4,
  split and not, with a load of the other thread beside it,
- stores of every size and alignment, and LR, SC and AMO aligned and
  misaligned,
- every pair of TLB outcomes (hit, miss, page fault, access fault) on the
  two halves of a page-crossing load and store,
- a replay, an LQ re-issue and an SQ re-issue taken in the cycle of a kill
  of their range,
- 240 loads of one thread that all hit the L1, with the sibling active and
  no MSHR held, which must be taken in at most 124 cycles (seed 1 takes
  120).

Random phases follow with replays of every reason and parked loads, with
kills of either or both threads, with credits forced between 0 and 3, with
random MSHR counts while the sibling is active and while it is not, with
faults and non-canonical addresses, and with three resets in the middle of
traffic. The bound checker (``dv/sva/lk_agu_chk.sv``) asserts the
writeback cycle, consecutive split slots, no transfer while a ready is low,
registered readies, and a kill that acts on its range and thread only.

The test passes in the simulator on the seeds of the test list, at the
default sizes and at LQ 32, 96 and 8 with SQ 24, 64 and 6, and on seed 11
from a random initial state of the unit, which the test list cannot express.
It also builds and passes in Verilator on seeds 1 to 3. The runs of
``make coverage`` reach every line and branch of ``rtl/agu`` (*Test plan*,
section Coverage and mutants). We checked that the testbench fails on each of 22
hand-made faults in the RTL (priority, merge, credit, quota, kill, split
detect, store half policy, re-issue kill, lookup flags). Two more changed
nothing visible and are equivalent at the ports: the stage 3 gating of the
PROBE result by the TLB hit, and a PROBE check ahead of a TLB miss. A quota
count that ignores ``dc_ld_hit_s3`` fails the test at seed 2, the earlier
count of every stage 3 load fails it at seeds 1 and 2, and a count that
leaves out the upper half of a split in stage 1 fails it at seeds 1 to 3.

``lk_agu`` is placed and routed at full size. It routes with no unrouted net
and no DRC violation, meets setup and hold at both corners and is proved
equal to its RTL, and *Layout*, section Results, gives its figures. In
``make synth`` of the whole block no AGU end point misses the clock, and
``make synth SYNTH_TOP=lk_agu`` reports the slack and worst paths of the
unit alone.
