L1 data cache
=============

The L1 data cache (``lk_dc``) is 64 KiB, 4-way set associative with 64-byte
lines and 256 sets, write-back, and keeps MESI state per line. It is
physically indexed. The set is PA[13:6], and because the page offset only
gives PA[11:6], every tag read returns all four page colours of the set
(PA[13:12] = 0 to 3) and the colour is picked after translation. There are
no synonyms.

The unit serves two load pipes, the store buffer's drain port, and the L2
request, response, snoop and snoop response channels of the interface
specification (section *L2 channels*). It has 12 MSHRs with 64-byte fill
buffers, two writeback buffers, a fill installer with two victim slots and
a snoop engine that holds two snoops.

Arrays
------

Tags are kept in three copies, one per load pipe and one for the service
port, which serves lock and ownership lookups of the store buffer, snoops and
fill installs. Each copy is an ``lk_ram_1r1w`` of 64 rows by 448 bits read
with PA[11:6]. Field ``c*4+w`` of a row (bits ``[(c*4+w)*28 +: 28]``) holds
PA[39:12] of way ``w`` in colour ``c``. All three copies are written
together from the service port, so a fill does not take the tag read of a
load.
The register files have no write mask, so a tag write is a read-modify-write
of the whole row that the service port has just read.

The MESI state (2 bits, ``LK_MESI_I`` is invalid), the PLRU tree (3 bits per
set) and every pin are flops. Nothing is read from a RAM in a search loop.

The PLRU tree of a set has three bits. Bit 0 picks the pair (0 for ways 0
and 1, 1 for ways 2 and 3), bit 1 the way of the first pair and bit 2 the
way of the second (0 for the lower way). The PLRU way is therefore way
``bit1`` when bit 0 is 0, else way ``2 + bit2``. A load hit in stage 3 and
the state set of an install make their way the most recent: bit 0 becomes
``~w[1]``, and the bit of the way's pair becomes ``~w[0]``. Two loads of one
set in one cycle touch in pipe order. Reset clears every tree, so way 0 is
the first PLRU way.

Data lives in eight banks selected by PA[5:3]. A bank is four
``lk_ram_sp`` of 256 x 64, one per way, addressed by the set. A load reads
all four ways of its bank and picks the way in stage 3. A background access
enables one way only.

Ports
-----

``P`` is the number of load pipes (2), ``T`` the number of threads (2).
Pipe vectors have pipe 0 in the low bits, thread vectors thread 0.

Load pipes
~~~~~~~~~~

The load port uses the names of *Address generation and pipe control*
(section L1 load port).

======================= ====== === ===============================================
Signal                  Width  Dir Meaning
======================= ====== === ===============================================
dc_ld_valid_s1          P      in  access in stage 1, tag read launched
dc_ld_index_s1          P x 9  in  VA[11:3] (set bits 11:6 and bank 5:3)
dc_ld_valid_s2          P      in  access in stage 2, wants its bank
dc_ld_thread_s2         P      in  thread of the stage 2 access
dc_ld_pa_s2             P x 40 in  PA from the TLB, late in stage 2. Only
                                   PA[39:12] is used
dc_ld_xlat_s2           P      in  the TLB hit for the access
dc_ld_hit_s3            P      out the stage 3 access hit a valid way of its
                                   colour, register
dc_ld_replay_s4         P      out no L1 data, replay with ``dc_ld_reason_s4``,
                                   register
dc_ld_reason_s4         P x 3  out ``LK_RPL_BANK``, ``LK_RPL_MSHR`` or
                                   ``LK_RPL_MISS``, register
dc_ld_mshr_s4           P x 4  out the MSHR of a ``LK_RPL_MISS``, register
dc_ld_word_s4           P x 64 out doubleword PA[39:3] when ``dc_ld_replay_s4``
                                   is low, register
dc_ld_miss_s4           P      out the access had a translation and ends with
                                   ``LK_RPL_MISS``, register
dc_ld_thread_s4         P      out thread of the stage 4 access, register
======================= ====== === ===============================================

The stage 4 outputs refer to the access that was in stage 2 with
``dc_ld_valid_s2`` two cycles before, and they are don't care for an access
without a translation. ``dc_ld_valid_s2`` does not include a kill of the
same cycle, so a killed access still takes its bank. A miss of an access
whose stage 2 had
``dc_ld_xlat_s2`` takes or merges into an MSHR whatever the pipe later
decides (forwarding, a kill or another replay), so an MSHR can be spent on
a load that no longer needs the line. Its fill then completes into the
cache like any other.

``dc_ld_hit_s3`` is the stage 2 tag hit, registered for stage 3 and gated by
the stage 3 valid flop. The pipe control leaves a half out of its MSHR quota
count when the bit is high, so an access shown with a hit does not take or
merge into an MSHR and does not end with ``LK_RPL_MISS`` or ``LK_RPL_MSHR``.
Without a translation the bit reflects a compare with a meaningless PA, and
the pipe control treats it like any other.

``dc_ld_miss_s4`` and ``dc_ld_thread_s4`` carry the miss count of the
register block (MISSES), so the block needs no copy of the pipe's thread.
Unlike the other stage 4 outputs, ``dc_ld_miss_s4`` is low for an access
without a translation.

MSHRs, fills and threads
~~~~~~~~~~~~~~~~~~~~~~~~

======================= ====== === ===============================================
Signal                  Width  Dir Meaning
======================= ====== === ===============================================
thread_active           T      in  the thread holds an LQ or SQ entry
dc_mshr_count           T x 4  out MSHRs held by each thread, from flops
dc_mshr_free            T      out an MSHR of the thread was freed, register
dc_fill_done_valid      1      out the line of an MSHR is installed, register
dc_fill_done_mshr       4      out that MSHR
======================= ====== === ===============================================

Store buffer
~~~~~~~~~~~~

These are the ports of *Store buffer* (section Ports) seen from the L1, with
the same names and widths: ``sb_dc_lock_*``, ``dc_sb_lock_ready``,
``dc_sb_lock_rsp_*``, ``sb_dc_wr_*``, ``dc_sb_wr_ready``,
``dc_sb_wr_done_*``, ``sb_own_*``, ``dc_sb_own_ready``,
``dc_sb_own_done_*``, ``dc_sb_bank_busy``, ``sb_dc_hold_valid``,
``sb_dc_hold_line``, ``dc_sb_hold_snoop`` and ``dc_sb_lev_*``. Every L1
output among them is a register, except ``dc_sb_hold_snoop`` (section
*Snoops*). ``dc_sb_own_ready`` has one bit per thread, and a request is
taken when ``sb_own_valid`` is high with the bit of ``sb_own_thread``.

Line events
~~~~~~~~~~~

======================= ====== === ===============================================
Signal                  Width  Dir Meaning
======================= ====== === ===============================================
dis_lev_ready           1      in  the probe queue can take an L1 line event
dc_sb_lev_valid         1      out a snoop was answered or a line evicted,
                                   register
dc_sb_lev_line          34     out its line, PA[39:6]
dc_sb_lev_inv           1      out the line left the L1 (SNPINV or eviction)
dc_sbw_valid            1      out first doubleword of a store buffer write
                                   written into the L1, register
dc_sbw_thread           1      out thread of the store buffer entry
dc_sbw_line             34     out its line
======================= ====== === ===============================================

The disambiguation unit takes ``dc_sb_lev_*`` with ``inv`` high as the
snoop invalidation and eviction events of both threads, and ``dc_sbw_*`` as
the store buffer write event of the other thread. The store buffer takes
every ``dc_sb_lev_*``.

L2 channels
~~~~~~~~~~~

``l2_req_*``, ``l2_rsp_*``, ``snp_*`` and ``snp_rsp_*`` (with
``snp_rsp_id``) are the ports of the interface specification (section *L2
channels*). ``l2_req_*``, ``snp_ready`` and ``snp_rsp_*`` are registers.

The request channel carries PUTM beats first (the second beat right after
the first) and then GETS, GETM and UPGRADE of the MSHRs, lowest index
first. The snoop response channel carries snoop answers first and GRANTACK
otherwise, again with the second ACKDATA beat right after the first. A
GRANTACK therefore never waits behind a request, and a snoop answer waits at
most for one GRANTACK beat already in the register. A PUTM can still wait
behind a request that the L2 has not taken, and a fill with a dirty victim
waits for a free writeback buffer before its GRANTACK, so the L1 relies on
the L2 taking every request without waiting for a busy line (interface
specification, section *L2 channels*). The unit test's L2 model stalls the
channel for a busy line only while the line is held for another core for a
fixed time.

Load pipe timing
----------------

============ ===============================================================
Stage        Work in the L1
============ ===============================================================
1            the pipe's tag copy is read with VA[11:6]. VA[11:3] is
             registered for stage 2
2            the 16 tags of the row are compared with PA[39:12], the colour
             PA[13:12] picks four of them, and the MESI flops of the set
             give the hit way. The bank arbiter grants the bank, and the
             four way macros of the bank are read at the end of the cycle
             with the set {PA[13:12], VA[11:6]}
3            the macro outputs of the bank are selected by the registered
             hit way. MSHR compare, allocation, quota and outcome. PLRU is
             updated for a hit
4            outcome and doubleword are registers
============ ===============================================================

The stage 2 hit is the tag compare and colour select behind the TLB, which
is the path that sets the clock. Everything after it in stage 2 is a
register input.

Bank arbiter
------------

Each bank takes one access per cycle, granted in stage 2 of the loads:

- A load in stage 2 with ``dc_ld_valid_s2`` wants the bank PA[5:3]. Pipe 0
  gets the bank if it wants it. Pipe 1 is served when pipe 0 does not want
  that bank, or when both read the same doubleword (equal PA[13:3]).
  Otherwise pipe 1 replays with ``LK_RPL_BANK``.
- Background requests (snoop copy reads, eviction copy reads, fill writes,
  drain writes, lock reads) take a bank that no load wants, in that order
  of priority. The drain write is that of one entry of the write queue in
  each cycle (section *Store buffer drain*).
- A background request counts the cycles in which it waited for a bank and
  got none. After ``LK_URGENT_WAIT`` (8) such cycles it is urgent and takes
  its bank ahead of the loads, and every load to that bank replays with
  ``LK_RPL_BANK``. Among urgent requests the order above holds. The drain
  counts for each queue entry, so an entry that waits while the other one
  writes also becomes urgent.
- A drain write to a line is not granted in a cycle in which a load in
  stage 2 reads a row of the same PA[11:6], in any bank. We compare the
  page offset bits only, which is cheap and early. An urgent drain write is
  granted and every stage 2 load with that PA[11:6] replays with
  ``LK_RPL_BANK``. No load therefore reads a line at the clock edge at
  which the store buffer writes it.

``dc_sb_bank_busy`` bit ``b`` is high when a stage 2 load wanted bank ``b``
or a background request for it was pending in the cycle before.

Load misses and MSHRs
---------------------

A stage 3 load whose stage 2 found no valid way compares its line with every
live MSHR. The outcome below leaves in stage 4 (``LK_RPL_MISS`` with the
MSHR, ``LK_RPL_BANK`` or ``LK_RPL_MSHR``):

============================================ =================================
Case                                         Outcome
============================================ =================================
an MSHR holds the line, fill not yet done    miss with that MSHR
an MSHR holds the line, installed and        miss with that MSHR if stage 3 is
waiting to send GRANTACK                     in the cycle of its
                                             ``dc_fill_done``, else BANK
the allocation register of an ownership      BANK
request holds the line
pipe 1, and pipe 0 misses on the same line   BANK for pipe 1
with no MSHR holding it
no MSHR holds the line, the thread has       miss with a new MSHR, allocated
fewer MSHRs than its quota and one is free   when ``dc_ld_xlat_s2`` was high
otherwise                                    MSHR
============================================ =================================

The quota of a thread is 6 (``LK_MSHR_QUOTA_SHARED``) while
``thread_active`` of the other thread is high, and 12 otherwise. Pipe 0
takes the free MSHR of lowest index and pipe 1 the one of highest index. For
pipe 1's quota, a pipe 0 miss that would allocate counts as allocated, even
when pipe 0 had no translation. A stage 3 hit with a bank not served gives
BANK.

A load can merge into an MSHR up to the cycle of its ``dc_fill_done``, so
a parked load must also match the wake of the cycle before its park, which
is stage 4. From the cycle after ``dc_fill_done`` every stage 2 lookup sees
the line.

An MSHR is freed when its GRANTACK is taken by the L2, and its thread gets
a ``dc_mshr_free`` pulse in the next cycle. ``dc_mshr_count`` counts every
MSHR of the thread held at the start of the cycle, including ownership
requests, so it drops in the cycle of the pulse.

An MSHR holds the line, thread, request kind (GETS, GETM or UPGRADE), the
set and way of an UPGRADE, a flag for a waiting store buffer ownership
request, a flag that an ownership request allocated it, and a 64-byte fill
buffer. It moves through these states:

========= =====================================================================
State     Meaning
========= =====================================================================
REQ       request waits for the request channel
WAIT      request sent, waiting for DATA (both beats) or UPGRADEACK
FILLED    both DATA beats are in the fill buffer, waiting for the installer
INSTALL   the installer works on the line
ACK       line installed with its state, GRANTACK waits for the snoop
          response channel
========= =====================================================================

Ownership requests
------------------

Each thread has a request register and a ready of its own, and a thread
whose requests wait does not hold back the other thread. ``sb_own_*`` is taken
into the register of ``sb_own_thread`` and looked up on the service port,
the two threads in turn when both wait:

- Line in E or M, not leaving: ``dc_sb_own_done`` at once, no request.
- Line leaving: looked up again later, because the L2 must see the PUTM of
  the line before any new request for it.
- An MSHR holds the line: its ownership flag is set.
- The allocation register of either thread holds the line: the request
  joins it and nothing more is done.
- Line in S: a new MSHR sends UPGRADE. Line absent: a new MSHR sends GETM.
  The lookup hands the request to the thread's allocation register, and the
  MSHR is taken from it in a later cycle ahead of the loads, when one is
  free within the thread's quota. One allocation register is offered per
  cycle, the threads in turn while both are full. The turn does not wait
  for the quota, which is late, so a thread at its quota delays the other
  by at most a cycle. The S way is pinned from the lookup's stage 2 on.
  While the allocation register is full, or while a stage 3 load misses on
  the same line in the lookup's stage 1 or stage 2, the lookup is repeated
  four cycles later.

A second request for a line must not allocate, because the L1 keeps at
most one open request per line (interface specification, section *L2
channels*). From the end of the stage 2 of the lookup that decided on a
new request, its line is held by the thread's allocation register, and the
MSHR takes it over at the clock edge at which the register empties. A
later lookup of the line cannot be in stage 1 before then, because it has
the same row, so every later lookup of either thread finds the line in one
of the two and joins. A load miss allocates at the edge after its stage 3,
and a lookup whose stage 1 or stage 2 falls in that stage 3 cycle is
repeated. Loads in turn replay with ``LK_RPL_BANK`` while an allocation
register holds their line.

A request that joins is ended by the ``dc_sb_own_done`` of the MSHR it
joined. That names only the line, so it ends the waiting entries of both
threads, and two requests for one line get a single ``dc_sb_own_done``.

The ownership requests of a thread have a quota of their own, two less than
the thread's MSHR quota (4 while the other thread is active, 10 otherwise),
so that they leave two MSHRs to the thread's loads. They count the
MSHRs they allocated and the allocation register. ``dc_sb_own_ready`` of a
thread is a register. It is high when the thread's request register is
empty or being emptied and the quota has room for one more request beyond
those counted and the one in the request register. It falls in the cycle
after a request is taken. Otherwise it can fall without a take only when
the quota shrinks, because the other thread became active. Requests taken
under the old quota still count, so the count can stay above a quota that
has just shrunk, and the ready stays low until it is below. Because the
ready is a register, one more request can be taken in the first cycle in
which the other thread is active. Until enough of these requests have ended,
the thread's loads can find its MSHR quota full and replay with
``LK_RPL_MSHR``.

When an MSHR with the ownership flag has sent its GRANTACK, it ends with
``dc_sb_own_done`` for its line if the line is now E or M. When it was
granted S, the same MSHR sends an UPGRADE as a new transaction with the same
id.

Fill install
------------

The installer has two victim slots and one data writer. An empty slot takes
the FILLED MSHR of lowest index whose set is not already in the other slot,
so the two slots always work on different sets. A set that waits for a free
way therefore holds one slot, and fills of other sets go on through the
other. Each slot runs these steps:

1. On the service port it reads the set and picks as victim an invalid
   way if there is one, else the PLRU way, else the first way after it in
   way order. A pinned way is not picked. A way is pinned by a pending
   UPGRADE on a valid line, an installed line whose GRANTACK has not been
   taken, an LR hold (``sb_dc_hold_line``), a drain lock, an eviction or
   snoop copy, or another install. With every way pinned the fill stays in
   its buffer, no GRANTACK is sent, and the slot tries again four cycles
   later.
2. A clean or invalid victim is made invalid and the new tag is written in
   the same cycle. A dirty victim needs a free writeback buffer, none
   holding the same line, and no other eviction copy under way, because the
   buffers copy one line at a time (else the slot tries again later). The
   way is marked leaving, then copied into the buffer (eight reads in the
   bank cycles that loads leave), and only then made invalid, with the new
   tag written in the same cycle.
3. The slot hands the fill to the writer when it is free, slot 0 first,
   and the eight doublewords are written from the fill buffer as
   banks allow. The slot is then free for the next fill.
4. In the cycle of the last write the state is set (the grant) and the way
   becomes the PLRU's most recent. The MSHR goes to ACK and
   ``dc_fill_done`` names it in the next cycle, which wakes its parked
   loads.
5. GRANTACK is sent on the snoop response channel. Every step changes the
   line only in the cycles after the loads in stage 2 that hit the old line
   have read it.

The way chosen by a slot stays pinned until its writer has set the state,
so the victim choice of the other slot never takes it. A victim that was
valid gives a line event with ``inv`` high, in the cycle after it became
invalid, and like a snoop invalidation it waits while ``dis_lev_ready`` is
low. Only the slot that needs the event waits. An UPGRADEACK sets the line
to M in the cycle it arrives and the MSHR goes to ACK.

Writeback buffers
-----------------

Each buffer holds a line, its 64 bytes and a state: COPY (the eviction is
reading the way), PUTM (the two beats wait for the request channel) and
PUTACK. PUTACK frees the buffer. A snoop to a line in a buffer in state PUTM
or PUTACK is answered with ACKDATA from the buffer. A request (GETS, GETM,
UPGRADE) for a line whose buffer is in COPY or PUTM waits, so the L2 sees
the PUTM first.

Store buffer drain
------------------

A lock takes one of four slots, and ``dc_sb_lock_ready`` is high while a
slot will be free. The service port looks the line up:

=========================================== ================================
Line                                        Answer
=========================================== ================================
present and marked leaving (eviction or     LEAVING
dirty snoop copy), or present while the
snoop engine holds a snoop for it that is
not yet answered or copying, unless the
lock is an SC (``sb_dc_lock_sc``) whose
thread holds the line with an LR hold
M or E otherwise                            GRANT. E becomes M, the way is
                                            locked for the entry
S, I or absent                              NOTOWN
=========================================== ================================

The SC of the thread whose LR hold covers the line is answered as if no
snoop waited, so that it can succeed and end the hold (interface
specification, section *Memory model*). The snoop then waits for the SC's
write and is answered with the new data. The hold is compared in stage 1 of
the lookup, so an SC looked up in the last cycle of the hold is granted as
well. The next lookup of the snoop cannot pass it, because it has the same
row and therefore comes after the stage 2 write that sets the lock.

Every other lock of the line still leaves it to the waiting snoop. This
includes an SC of the other thread, an SC looked up after the hold has
ended, and the LRs, stores and AMOs of the holding thread. A repeated LR
granted late in the hold would execute after the hold and keep the snoop
waiting for its lock, so only the SC, which ends the hold, goes ahead of
the snoop.

A GRANT reads the doublewords of ``sb_dc_lock_rd_banks`` as background bank
reads and answers with them. The slot is held until the answer, which comes
four or more cycles after the lock is taken. Answers can come in another
order than the requests. The other words of ``dc_sb_lock_rsp_data`` are
undefined.

Writes enter a two-entry queue (``dc_sb_wr_ready`` while it will have
room), and each entry writes its ``sb_dc_wr_banks`` into the locked way.
The two entries are always different locked lines, so either can finish
first. In each cycle one entry is shown to the bank arbiter, in this order:

1. the older entry if it is urgent, then the younger if it is urgent,
2. the older entry if it can write now, then the younger,
3. the older entry.

An entry can write now when it has no banks left, or when a bank it needs
is wanted by no stage 2 load and no request of higher priority and no
stage 2 load reads its PA[11:6]. Only the early bank and page offset bits
of the loads enter this choice. For example, with the older write for bank
5, the younger for bank 0 and the stage 2 loads on banks 5 and 2, the
younger entry writes bank 0 in that cycle.

In the cycle after the last bank of an entry is written, ``dc_sb_wr_done``
names the entry and the lock ends. ``dc_sbw_*`` reports the line in the
cycle after the first bank is written. Because one entry is shown per
cycle, each of them names at most one entry per cycle. A write with no
banks ends its lock in the cycle after it is shown.

Snoops
------

The snoop engine has two slots, so a snoop that waits does not hold back
the next one. ``snp_ready`` is high while a slot is free. Each slot looks
its snoop up on the service port, ahead of every other request and the
older snoop first, and changes the line and gives its line event on its
own. The answers leave in the order the snoops were taken, so a younger
snoop that is done waits for the older answer. The two slots always hold
different lines, because the L2 sends no snoop of a line while an earlier
snoop of that line is unanswered (interface specification, section *L2
channels*). The engine has no rule of its own for a second snoop of a line.

The answer is the table of the interface specification. The snoop waits and
looks up again four cycles later while its line:

- is marked leaving for an eviction copy,
- is locked for a drain or an atomic,
- is held by an LR hold of either thread, or
- is to be invalidated (SNPINV) while ``dis_lev_ready`` is low. Evictions
  wait for it in the same way, so every event with ``inv`` high finds room
  in the probe queue.

A dirty line (M) is marked leaving, copied into the slot's buffer with eight
background reads, then set to S (SNPSHARED) or I (SNPINV), and ACKDATA is
sent from the buffer. The slots share the copy reads, so a dirty snoop that
finds the other slot copying waits and looks up again four cycles later.
Other states change at the end of the lookup's stage 2, and ACK is sent.

A line that is absent but in a writeback buffer after its copy gets ACKDATA
from that buffer, for every snoop until the PUTACK, also after an earlier
snoop took the data. The L2 then drops the data of an L1 that is no longer
owner, as it does for a PUTM. A snoop that finds an S line with a pending
UPGRADE invalidates it like any S line.

``dc_sb_hold_snoop`` of a thread is high in every cycle in which a slot of
the snoop engine holds a snoop that is not yet answered or copying, the
thread's hold is valid, and its hold line is the snoop's line. It is the
one store buffer output that is not a register. It compares the snoop line
with the hold registers of the store buffer in the same cycle, and so falls
in the cycle in which the hold ends or moves to another line.

Every answered snoop gives a line event in the cycle after its state
change, with ``inv`` high for SNPINV. A snoop never waits for the request
channel or for an L2 response.

Line events keep the order of the state changes behind them. The event of
a snoop comes in the cycle after its state change, two cycles after its
lookup decision (or after its copy), and can come before its response.
When a dirty eviction and a snoop of one line
overlap, the eviction event comes at the end of the copy and the snoop,
which waited for the copy, gives its event after it.

An event with ``inv`` high is decided only in a cycle in which
``dis_lev_ready`` is high and appears in the next cycle, one per cycle. So
at most one such event appears in the cycle after ``dis_lev_ready`` was low
for the first time, and the probe queue must keep room for it.

Service port
------------

The service port is a three-stage pipeline. Stage 0 picks a request and
reads the service tag copy, stage 1 decides, and stage 2 carries the
decision out. Requests are picked one per cycle, in this order: the snoop
engine (a snoop, or the finish of its copy, the older slot first), the
installer (a victim choice, or the finish of an eviction copy, slot 0
first), a lock, an ownership request of either thread. Each source keeps
its request until it is taken.

The decision is registered at the end of stage 1. Every answer to a
source, every request to another part of the unit and every change of
MESI state, pins and tags comes from these stage 2 registers, and the
changes take effect at the end of stage 2. No path therefore runs from the
tag read through the decision to another part in one cycle.

A request whose tag row (PA[11:6]) is the row of the request in stage 1 is
not taken in that cycle, and neither is any request behind it. The next
cycle it goes ahead. A decision therefore does not read a set, a pin or a
tag row before the stage 2 write of the request ahead. A row holds all four
colours of a set, and a tag write rewrites the whole row, so the check is
on the row, not the set. A request for another row follows back to back,
and its decision also sees the two changes of the request ahead that are
not tied to a set: a writeback allocation, after which a dirty victim
waits, and a snoop copy, after which a dirty snoop waits.

A tag row written in stage 2 and read for a new request at the same edge
is taken from a bypass register.

The MESI states and PLRU tree of the set are read in stage 0 from the next
state of the flops, which includes every change made at that edge (the
stage 2 write of the request ahead, an install, an UPGRADEACK and the PLRU
touches of the loads), and registered. The decision therefore starts from
flops and sees the same state as a read in its own cycle would. Stage 0
also registers the set as a one-hot row and colour select, which is kept
until the stage 2 write, so the write needs only that select and a per-way
enable at each line.

A decision that needs a line event with ``inv`` high (a snoop
invalidation, the eviction of a valid line, the finish of a dirty
eviction) is taken as if the probe queue had room. If ``dis_lev_ready`` is
low in stage 2, the snoop waits or the install retries, with no state or
tag change and no event. The event rule of `Snoops`_ therefore still holds.

An ownership lookup is checked again in stage 2, and is repeated four
cycles later if:

- it set the flag of an MSHR that ended at the edge before,
- it allocates while a stage 3 load misses on the same line, or
- it is done while an MSHR gives ``dc_sb_own_done`` in the same cycle.

Registered outputs
------------------

Every ready, every request and response towards the L2 and the store
buffer except ``dc_sb_hold_snoop``, the events, ``dc_mshr_free``,
``dc_fill_done_*`` and the stage 4 load outputs are registers.
``dc_ld_hit_s3`` is the AND of two stage 3 flops.
``dc_mshr_count`` is a count of MSHR valid flops.

Reset
-----

Reset makes every line invalid, clears the PLRU, the MSHRs, fill and
writeback buffers, the queues, the locks and the snoop engine. Outstanding
L2 transactions are abandoned. Readies are low while ``rst_n`` is low and
rise at the first clock edge at which it is high, so the unit takes its
first transfer at the second edge.

Verification
------------

The smoke test (``dv/unit/dc_smoke``) drives the load port, the drain port
and the L2 channels against an L2 directory model and a reference
memory written from this note and the interface specification. Its directed
phases are:

- a load miss filled from the L2, a hit, and one GRANTACK per fill,
- a drain of an E line (ownership, lock with reads of every word, write of
  two banks) and loads of the new words,
- four more lines in the set of the written line, which evict it with one
  PUTM carrying the stored data,
- SNPSHARED of an M line (ACKDATA with the stored data, the line stays
  readable), SNPINV of the S line and of an absent line (ACK),
- two pipes on one row of a bank (both served) and on two rows (pipe 1
  replays with BANK),
- a lock of an S line (NOTOWN), its ownership by UPGRADE, and ownership of
  an absent line by GETM,
- an LR hold that keeps a SNPINV of the held line waiting and raises
  ``dc_sb_hold_snoop``, while a SNPSHARED of an absent line is taken behind
  it, gives its line event during the hold and is answered after the first
  snoop (the single snoop engine this replaced failed all three checks),
- the quota: with the sibling active the seventh miss of a thread replays
  with ``LK_RPL_MSHR``,
- replacement order: four dirty lines fill one set, loads touch the ways in
  the orders 3 2 1 0, 1 0 3 2, 2 3 0 1 and 0 1 2 3, and each following
  ownership miss must send the PUTM of the PLRU way of the tree above, so
  every way is the victim once,
- both pipes reading one bank in every cycle while a lock read and a drain
  write need that bank in another row, where both become urgent and finish
  within 20 cycles and loads replay with ``LK_RPL_BANK``,
- a fill into a set whose four ways are pinned by two LR holds and two drain
  locks, with no GRANTACK for 80 cycles, then the install and its GRANTACK
  once a lock ends, with the held lines still present,
- an LR hold of thread 0 on an M line with a SNPINV waiting, where an SC
  of thread 1 and a repeated LR of thread 0 must get LEAVING, the SC of
  thread 0 GRANT, and the snoop its ACKDATA only after the SC's write, with
  the written word,
- the same hold ended from four cycles before an SC of thread 0 is shown
  to twelve cycles after it is taken. An SC answered inside the hold must
  get GRANT, and one shown after the hold has ended must not. A GRANT is
  followed by the write and the snoop's answer as above, any other answer
  by the snoop's answer and then NOTOWN for the line.

A random phase of 8,000 cycles follows on sixteen lines of two sets: loads
on both pipes with and without a translation, drains with full lock reads
and random writes, snoops of both kinds with an outside write after some
SNPINV, random grants of S or E, backpressure on ``l2_req_ready`` and
``snp_rsp_ready``, probe queue stalls, LR holds of up to 64 cycles and
changes of ``thread_active``. Every load hit on a line that no write
touched during the load is compared, as are every lock answer and every
ACKDATA. Every load that gets ``LK_RPL_MISS`` after a translation must see
``dc_fill_done`` of its MSHR in its stage 3 cycle or later. Seed 1 checked
1,687 hits, 150 drains and 247 snoops, with 57 UPGRADE (2 of them answered
with DATA after a SNPINV) and 6 LEAVING answers. The test ends with a reset
in the middle of misses and a snoop, and a load in the first cycle after
it.

The test list runs seeds 1 to 3, about 2 s each in the simulator. The same
testbench also runs in Verilator, where seeds 1 to 3 together reach 98 % of
the lines of the unit (1,677 of 1,708 coverage points, testbench and
checker included). In the RTL only the default arms of two state machines
and the retry of an ownership lookup that finds its line leaving are not
reached. Three runs from a random register state of the unit (seeds 1 to 3)
passed as well.

Nine single-line faults were each caught at seed 1: the PUTM beat order,
the way select of load data, the state after SNPINV, the fill beat
placement, a lock answer that ignores the leaving mark, a victim choice that
ignores drain locks or LR holds, a snoop that ignores drain locks, and an
arbiter without urgent grants. The replacement phase also catches an
inverted update of PLRU bit 2, which no other phase observed. A fault that
lets loads merge into an MSHR after its ``dc_fill_done`` was not caught,
because the smoke test does not park loads.

The hold phase granted 11 SCs and answered 6 with LEAVING at each of
seeds 1 to 3. With the earlier lock answer, which gave LEAVING to every
lock while a snoop waited, it failed at the first SC and at every SC
answered inside the hold. Four faults of the new answer were each caught
at seed 1: granting any lock of the holding thread (the repeated LR was
granted), taking the hold of either thread (the SC of thread 1 was
granted), and ignoring the waiting snoop or the end of the hold (an SC
shown after the hold was granted).

The class-based bench (``dv/unit/dc``) has two phases for ownership
requests. In the race phase both threads ask for one line in the same
cycle and up to eight cycles apart, with the line absent or in S, and an
absent line also with a load miss of either thread in between. A load miss
of one thread then meets an ownership request of the other at offsets of
-6 to 10 cycles. Each round must send one GETM for an absent line, or one
GETS that the requests join followed by at most one UPGRADE, and one
UPGRADE for a line in S. The stored words are read back after each round.
With the join of a waiting allocation register removed from the lookup,
seed 1 sent two GETMs in the first round.

The other phase is for the ownership quota. Its L2 model holds back the
GETMs of eight absent lines stored by thread 0.
Exactly four ownership requests of thread 0 must be taken and four GETMs
held at the L2, with the ready of thread 0 low in each of the next 540
cycles, while four stores of thread 1 to absent lines get their ownership
and are written. Its store buffer model keeps one request per thread and
shows a request only while its thread's ready is high, as the store buffer
does.

Half of the LRs of its random traffic are followed by an SC of the same
thread and doubleword. The SC writes when it is granted inside its
thread's hold, which stands for a valid reservation, and it ends the hold.
The eight runs of the test list wrote 41 to 324 SCs inside a hold, and 4
of them were granted while a snoop of the line was unanswered.

The class-based bench also checks ``dc_ld_thread_s4`` for every load and
``dc_ld_miss_s4`` against the translation and outcome of every stage 4
access. With the translation left out of ``dc_ld_miss_s4``, seed 1 failed
at the first untranslated miss.

Both benches compare ``dc_ld_hit_s3`` with the outcome of every translated
load: a hit must not end with MISS or MSHR, and data must not come without a
hit. The class-based bench also fails a hit shown with no load in stage 3.
Reporting every stage 3 access as a hit fails both benches at seed 1.

In the top-level perf test at seed 1, letting either queue entry write
raised the loads per cycle from 1.880 to 1.956 and the stores from 0.940
to 0.978, and the cycles with ``dc_sb_wr_ready`` low fell from 30 % to
25 %.

We measured the two snoop slots and the two fill slots against the single
snoop engine and installer they replaced, with the ``DC_OCC`` counts, on
the same tree with nothing else changed:

.. list-table::
   :header-rows: 1

   * - Run, seed 1 unless named
     - Count
     - One of each
     - Two slots
   * - ``top_random`` seed 6 with ``+PRED=0 +SHARED=60 +SNOOP=30
       +OUTSIDE=20``
     - cycles with a snoop waiting for ``snp_ready``
     - 749
     - 88
   * -
     - MSHR cycles waiting for the installer, about 140 fills
     - 519
     - 161
   * -
     - cycles of the run
     - 3,704
     - 3,659
   * - ``top_filter``
     - MSHR cycles waiting for the installer, 640 fills
     - 5,495
     - 949
   * -
     - cycles of the run
     - 5,370
     - 4,977
   * - ``top_perf``
     - loads and stores per cycle
     - 1.949 and 0.974
     - 1.952 and 0.976
   * - ``top_isolation``
     - isolation ratio
     - 0.907
     - 0.909

In the snoop run two snoops were open in 434 of the 3,659 cycles. In the
isolation run ``dis_lev_ready`` was low in 951 cycles while a fill was
being installed, which the event rule of the probe queue makes the evicting
fill wait for.

The bound checker (``lk_dc_chk``) asserts:

- one way per line at every service lookup,
- drain writes only into a locked way in M,
- one open request per line among the MSHRs, and no line in an allocation
  register that is also in an MSHR or in the other register,
- the quota at every allocation, and the ownership quota of the cycle
  before at every ownership request taken,
- no MISS or MSHR outcome after a stage 3 hit and no data without one,
- GRANTACK only for a granted id whose line is installed,
- no snoop answer that starts while an eviction copy of its line is under
  way,
- stable requests and snoop responses until taken, and PUTM and ACKDATA
  beats in pairs,
- one lock answer per lock and one write done per write,
- one snoop response per snoop and at most two snoops open,
- the two fill slots on different sets and the two snoop slots on different
  lines,
- no snoop taken for a line that has an open snoop (the rule of the L2 at
  the snoop port, ``a_snoop_line_once``),
- quiet outputs in reset and readies high after it.

At the end of a run it prints two ``DC_OCC`` lines with the
snoops taken, the cycles in which a snoop waited for ``snp_ready``, the
cycles with one and with two snoops open, the fills, the cycles that filled
MSHRs spent waiting for the installer (summed over MSHRs) and in it, and
the service port retries of snoops and fills.

``a_snoop_line_once`` failed in a manual run, outside the test list, of an
earlier smoke test whose reset phase held ``snp_valid`` for two cycles. The
same snoop was taken twice, and the assertion failed at the second take.
The reset phase now drops its snoop once taken.

The unit is clean under Verilator ``-Wall`` and slang, and under the
elaboration check, when the macro models of ``dv/macros`` are given with
its file list (as trusted cells for the elaboration check).

The unit is too large for one layout, so it is laid out by its twelve parts,
each part top at full size. Every part routes with no unrouted net and no
DRC violation, meets setup and hold at both corners and is proved equal to
its RTL, and *Layout*, section Results, gives the figures. In ``make synth``
of the whole block two end points of the service state
(``u_state.svc_states``) miss the clock by up to 162.1 ps, on a path of 46
levels from the snoop engine's copy slot through a net of fan-out 328 that
synthesis leaves unbuffered (see the known issues). ``make synth
SYNTH_TOP=lk_dc`` reports the slack and worst paths of the unit alone.
