Forwarding network
==================

The forwarding network (``lk_fwd``) finds, for a load access, the youngest
older store of the same thread that writes any of its bytes, first in the
store queue and then in the store buffer, and either takes the bytes from it
or sends the load to replay. Each load pipe carries one access per cycle. A
misaligned load is two accesses in consecutive cycles of its pipe (half 0,
then half 1), each an aligned doubleword, and each access is searched on its
own. Forwarding never crosses threads.

We split the search over two stages because the stage 3 select sits beside
the data SRAM read:

- Stage 2 compares the load's page offset and byte mask with every SQ entry
  and store buffer entry, checks thread and age, and registers candidate
  vectors.
- Stage 3 confirms candidates with the physical frame, picks the youngest
  confirmed store and muxes its bytes. The result is registered and
  presented in stage 4.

The unit has no input for the load's size or sign, because the write-back
aligns and extends the load value from the forwarded doubleword.

Access
------

An access names the load's thread and ROB id, the doubleword it reads
(``word``, PA[11:3], equal to VA[11:3]) and the bytes of that doubleword it
reads (``mask``, bit k for byte k, never zero). For half 1 of a split load,
``word`` is the next doubleword, which is word 0 of the next page when the
load crosses a page. The frame (PA[39:12]) of the access arrives one cycle
later, at stage 3.

Store queue search
------------------

An SQ entry is a store, fence, LR, SC or AMO. It has a first half in
doubleword ``sq_word`` with bytes ``sq_mask0`` and, for a misaligned store,
a second half in the next doubleword (``sq_word + 1`` modulo 512) with bytes
``sq_mask1`` (zero when the store is not split). Each half has its own frame
and its own PA-valid bit.

Entry ``i`` is a candidate of an access in stage 2 when all of these hold in
the stage 2 cycle:

- ``sq_fwd_valid[i]`` and ``sq_fwd_offv[i]`` are set,
- ``sq_fwd_thread[i]`` equals the load's thread,
- ``sq_fwd_kind[i]`` is STORE, LR, SC or AMO,
- the entry is older than the load, which holds when ``sq_fwd_committed[i]``
  is set or ``(sq_fwd_rob[i] - rob) mod 256`` has bit 7 set. A committed entry is older
  than every uncommitted op of its thread whatever its ROB id, because the
  core may reuse the id of a committed op,
- half 0 matches (``sq_fwd_word[i] == word`` and ``sq_fwd_mask0[i] & mask``
  is non-zero) or half 1 matches (``(sq_fwd_word[i] + 1) mod 512 == word``
  and ``sq_fwd_mask1[i] & mask`` is non-zero).

At most one half of a store can match one access. We record which half
matched (``h``) and whether that half covers the access
(``(sq_fwd_mask_h[i] & mask) == mask``).

In stage 3 a candidate is confirmed when, in the stage 3 cycle,
``sq_fwd_pav_h[i]`` is set and ``sq_fwd_frame_h[i]`` equals the access's
frame. A candidate whose PA is still pending is ignored. The youngest
confirmed candidate decides, which is the confirmed ``i`` for which
``sq_fwd_younger[i*SQ_ENTRIES + j]`` is set for every other confirmed ``j``.
The matrix is allocation order, which is program order within a thread, so
ROB ids are never compared between two stores. Its outcome is, in this order
of precedence:

.. list-table::
   :header-rows: 1

   * - Deciding store
     - Outcome
     - Reason
     - ``fwd_rob_s4``
   * - kind LR, SC or AMO
     - REPLAY
     - ATOMIC
     - store's ROB id
   * - its half does not cover the access
     - REPLAY
     - PARTIAL
     - store's ROB id
   * - ``sq_fwd_datav[i]`` clear in stage 3
     - REPLAY
     - STDATA
     - store's ROB id
   * - otherwise
     - FWD_SQ
     - 0
     - store's ROB id

``fwd_sq_s4`` is the deciding entry's index for all four, and
``fwd_committed_s4`` is its ``sq_fwd_committed`` bit in stage 3. The forwarded
doubleword is the store's data placed at its address. Byte lane
``(sq_fwd_lane[i] + k) mod 8`` holds byte ``k`` of ``sq_fwd_data[i]``, which is
``sq_fwd_data[i]`` rotated left by ``8 * sq_fwd_lane[i]`` bits. Only the
access's bytes are kept.

A load waiting on STDATA is woken by the SQ's store-data event for that ROB
id. A load waiting on PARTIAL or ATOMIC is woken by the SQ's drain event
(see the store queue note).

Store buffer search
-------------------

The store buffer is searched only when no SQ candidate is confirmed. This
is safe because a thread releases its stores in order, so every store still
in the SQ is younger than every store of that thread in the store buffer. Its
entries are 64-byte lines of one thread. Entry ``e`` is a candidate in
stage 2 when, in the stage 2 cycle, ``sb_fwd_valid[e]`` is set, its thread
equals the load's, ``sb_fwd_line[e][5:0] == word[8:3]``, and the entry's mask
bits for the access's doubleword (``sb_fwd_mask[e][8*word[2:0] +: 8]``)
overlap ``mask``.

In stage 3 a candidate is confirmed when, in the stage 3 cycle, it is still
valid and of the load's thread, ``sb_fwd_line[e]`` equals
``{frame, word[8:3]}``, and its mask for the doubleword still overlaps
``mask``. The youngest confirmed entry by ``sb_fwd_younger`` decides:

.. list-table::
   :header-rows: 1

   * - Deciding entry
     - Outcome
     - Reason
     - ``fwd_rob_s4``
   * - ``sb_fwd_atomic[e]`` set
     - REPLAY
     - ATOMIC
     - ``sb_fwd_rob[e]``
   * - its doubleword mask does not cover ``mask``
     - REPLAY
     - PARTIAL
     - ``sb_fwd_rob[e]``
   * - otherwise
     - FWD_SB
     - 0
     - ``sb_fwd_rob[e]``

The forwarded doubleword is ``sb_fwd_data[e][64*word[2:0] +: 64]``, of which
only the access's bytes are kept. ``fwd_sq_s4`` is zero for store buffer
outcomes. With no confirmed candidate in either search the outcome is HIT,
meaning the access reads the L1, with reason, ``fwd_sq_s4`` and
``fwd_rob_s4`` zero.

Result and write-back
---------------------

The result of an access is registered at the end of stage 3 and presented
in stage 4. ``fwd_word_s4`` holds the forwarded doubleword with every byte
outside ``mask`` zero when the outcome is FWD_SQ or FWD_SB, and is zero
otherwise.

The write-back takes the load value from ``{64'b0, fwd_word_s4}`` for a
whole load that forwards. The value is the ``2**size`` bytes starting at
byte ``addr`` (VA[2:0]), sign-extended for a signed load and zero-extended
otherwise. A split load is merged from its two accesses, each taken either
from its forwarded doubleword or from its L1 doubleword:

- each half's doubleword is ``fwd_word_s4`` when that half's outcome is
  FWD_SQ or FWD_SB, and the L1's doubleword otherwise,
- the value is the ``2**size`` bytes starting at byte ``addr`` of
  ``{half 1 doubleword, half 0 doubleword}``, sign- or zero-extended,
- the load replays if either half replays, with half 0's reason when both
  do,
- otherwise the outcome is FWD_SQ if either half forwarded from the SQ
  (``wb_fwd_sq`` is half 0's store when half 0 forwarded from the SQ, else
  half 1's), else FWD_SB if either half forwarded from the store buffer,
  else HIT,
- each half reports its own forwarded-from (SQ ROB id or store buffer) to
  the LQ at its own stage 4.

``lk_fwd_extract`` is the combinational extract and sign-extend of a
16-byte window, and the write-back instantiates it for every load value.

Rules for the neighbours
------------------------

- For an SQ entry that is a candidate, ``sq_fwd_thread``, ``sq_fwd_kind``,
  ``sq_fwd_rob``, ``sq_fwd_word``, ``sq_fwd_lane``, the masks and its
  ``sq_fwd_younger`` row and column against other candidates must not
  change between stage 2 and stage 3, and ``sq_fwd_committed`` may only
  rise. The SQ keeps them, and keeps an
  entry's fields, until the entry is allocated again, which is never earlier
  than the stage 3 of a load that saw the entry valid in stage 2.
- For any two valid SQ entries of one thread exactly one of
  ``sq_fwd_younger[i*SQ_ENTRIES+j]`` and ``sq_fwd_younger[j*SQ_ENTRIES+i]``
  is set, in program order, and committed entries are older than
  uncommitted ones. The same holds for two valid store buffer entries of
  one thread on one line in ``sb_fwd_younger``, in program order of their
  stores. The result is undefined for inputs that break this.
- A store released from the SQ in cycle t stays valid on ``sq_fwd_*``
  through cycle t+1, so the store buffer must show it on ``sb_fwd_*`` from
  cycle t+2.
- A store buffer entry is valid on ``sb_fwd_*`` until its bytes can be read
  from the L1 by a stage 3 read.

Ports
-----

Pipe fields are flattened with pipe 0 in the low bits. Per-entry vectors
have entry 0 in the low bits. ``N`` is ``SQ_ENTRIES``, ``B`` is the store
buffer size (16), and the cycle column gives the load stage in which a
port is sampled or valid.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
     - Stage
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - clock, active-low asynchronous reset
     -
   * - ``fwd_ld_valid_s2``
     - 2
     - in
     - access in stage 2
     - 2
   * - ``fwd_ld_thread_s2``
     - 2 x 1
     - in
     - load thread
     - 2
   * - ``fwd_ld_rob_s2``
     - 2 x 8
     - in
     - load ROB id
     - 2
   * - ``fwd_ld_word_s2``
     - 2 x 9
     - in
     - doubleword of the access, PA[11:3]
     - 2
   * - ``fwd_ld_mask_s2``
     - 2 x 8
     - in
     - bytes of the doubleword the access reads
     - 2
   * - ``fwd_ld_frame_s3``
     - 2 x 28
     - in
     - PA[39:12] of the access
     - 3
   * - ``sq_fwd_valid``
     - N
     - in
     - entry holds a store, or was released in the previous cycle
     - 2
   * - ``sq_fwd_thread``
     - N x 1
     - in
     - entry thread
     - 2
   * - ``sq_fwd_kind``
     - N x 3
     - in
     - op kind
     - 2, 3
   * - ``sq_fwd_rob``
     - N x 8
     - in
     - store ROB id
     - 2, 3
   * - ``sq_fwd_committed``
     - N
     - in
     - the op is committed
     - 2
   * - ``sq_fwd_offv``
     - N
     - in
     - page offset and masks are written
     - 2
   * - ``sq_fwd_word``
     - N x 9
     - in
     - doubleword of half 0, VA[11:3]
     - 2
   * - ``sq_fwd_lane``
     - N x 3
     - in
     - VA[2:0] of the store's first byte
     - 3
   * - ``sq_fwd_mask0``, ``sq_fwd_mask1``
     - N x 8 each
     - in
     - bytes of half 0 and half 1
     - 2
   * - ``sq_fwd_pav0``, ``sq_fwd_pav1``
     - N each
     - in
     - frame of the half is valid (clear while PA-pending)
     - 3
   * - ``sq_fwd_frame0``, ``sq_fwd_frame1``
     - N x 28 each
     - in
     - PA[39:12] of half 0 and half 1
     - 3
   * - ``sq_fwd_datav``
     - N
     - in
     - store data is written
     - 3
   * - ``sq_fwd_data``
     - N x 64
     - in
     - store data as issued, byte 0 in the low bits
     - 3
   * - ``sq_fwd_younger``
     - N x N
     - in
     - bit ``i*N+j`` set when entry i is younger than entry j
     - 3
   * - ``sb_fwd_valid``
     - B
     - in
     - entry holds committed stores
     - 2, 3
   * - ``sb_fwd_thread``
     - B x 1
     - in
     - entry thread
     - 2, 3
   * - ``sb_fwd_line``
     - B x 34
     - in
     - PA[39:6]
     - 2, 3
   * - ``sb_fwd_mask``
     - B x 64
     - in
     - bytes written in the line
     - 2, 3
   * - ``sb_fwd_data``
     - B x 512
     - in
     - line data, byte 0 in the low bits
     - 3
   * - ``sb_fwd_atomic``
     - B
     - in
     - entry is an LR, SC or AMO
     - 3
   * - ``sb_fwd_rob``
     - B x 8
     - in
     - ROB id of the youngest store merged into the entry
     - 3
   * - ``sb_fwd_younger``
     - B x B
     - in
     - bit ``e*B+f`` set when entry e holds younger stores than entry f
     - 3
   * - ``fwd_valid_s4``
     - 2
     - out
     - access in stage 4, register
     - 4
   * - ``fwd_outcome_s4``
     - 2 x 3
     - out
     - HIT, FWD_SQ, FWD_SB or REPLAY, register
     - 4
   * - ``fwd_reason_s4``
     - 2 x 3
     - out
     - STDATA, PARTIAL or ATOMIC for REPLAY, else 0, register
     - 4
   * - ``fwd_sq_s4``
     - 2 x SQ index
     - out
     - deciding SQ entry, register
     - 4
   * - ``fwd_rob_s4``
     - 2 x 8
     - out
     - ROB id of the deciding store, or the store buffer entry's, register
     - 4
   * - ``fwd_committed_s4``
     - 2
     - out
     - the deciding SQ store had committed, meaningful with FWD_SQ, register
     - 4
   * - ``fwd_word_s4``
     - 2 x 64
     - out
     - forwarded bytes of the access in place, register
     - 4

The module takes ``LQ_ENTRIES``, ``SQ_ENTRIES`` and ``FLT_COUNTERS``. Only
``SQ_ENTRIES`` is used.

Registers and timing
--------------------

At 3.125 ns the stage 3 path runs beside the SRAM read, so we keep the wide
compares out of it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Logic
     - Registered at the end of the stage, per pipe
   * - 2
     - Per SQ entry, the thread, an 8-bit ROB subtract, two 9-bit doubleword
       compares, mask overlap and cover. Per store buffer entry, the thread,
       a 6-bit line-in-page compare and an 8-bit slice overlap.
     - SQ candidates (N), matched half (N), cover (N), store buffer
       candidates (B), access fields
   * - 3
     - Per candidate, a 28-bit frame compare and PA-valid, then the youngest
       select through the age matrix, a one-hot mux of data, lane, ROB id,
       kind and index, and the byte rotate. The store buffer's 34-bit line
       compare, slice mux, youngest select and data mux run in parallel,
       and the outcome follows.
     - valid, outcome, reason, SQ index, ROB id, doubleword

Stage 3 carries no ROB compare and no page-offset compare. The youngest
select is one AND-OR over N bits per entry, because the age matrix is
kept by the SQ. Every output is a register.

A result is produced for every valid access. The pipe drops the result of
an access that a flush or an earlier replay decision has killed.

Verification
------------

The directed testbench (``dv/unit/fwd_directed``) drives the module with a
small SQ and store buffer model written from this note and checks every
size and alignment, sign extension, the youngest of several stores, partial
cover, missing data, atomics, the store buffer fallback, a store buffer
entry that changes between stage 2 and stage 3, committed stores whose ROB
id the core has reused, a store of the other thread, a page-crossing load
forwarded on one half, and a store whose S1 and S2 fall from three cycles
before to three cycles after the load's stage 2.

The random testbench (``dv/unit/fwd_ref``) runs SQ and store buffer traffic
under the rules above against a reference written from this note alone, and
compares every stage 4 output of every access.

Both benches compare ``fwd_word_s4`` byte for byte with their model, and
take the load value as the write-back does, through ``lk_fwd_extract`` on
the forwarded doubleword, to check it against the model's own extract and
extend. The bound checker (``lk_fwd_chk``) asserts that a forwarded store is
of the load's thread and older than the load.

The directed testbench passes in the simulator at 56, 24, 64 and 6 SQ
entries with the checker bound, and the random one at 56, 24 and 64.
Synthesis of ``lk_fwd`` alone at the slow corner (ASAP7 RVT, SS), with 300 ps
of delay on every port, meets 3.125 ns at 56 and 64 entries. Its longest path
runs from ``fwd_ld_frame_s3`` through the frame compare and youngest select
to the stage 4 doubleword register. This was a unit run without layout.
