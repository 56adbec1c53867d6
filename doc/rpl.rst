Replay queue and flush controller
=================================

The replay unit (``lk_rpl``) holds loads that a load pipe could not finish
and that wait for an event inside the LSU, and it runs them again when the
event has happened. It also merges the core's flush with the LSU's own
violation flush and sends one kill per thread to the pipes, the
disambiguation unit and the dependence predictor.

The queue has ``LK_RPL_ENTRIES`` (16) entries of flops. Every entry is
written, woken, killed and checked in parallel, and the oldest ready load of
each thread is found with an age matrix. Loads that wait on the core's
progress beyond a small cap, and every load waiting on a line fill, are not
kept here but park in their LQ entry (see *Load queue*, section Parking
and re-issue).

Entries
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - entry holds a load (reset)
   * - woken
     - 1
     - the load's event has happened, it can run again (reset)
   * - issuing
     - 1
     - the load sits in a re-issue register (reset)
   * - thread, ROB id
     - 1, 8
     - of the load
   * - LQ index, epoch
     - LQ index, 1
     - the load's LQ entry and that entry's epoch at insert
   * - reason, event
     - 3, 8
     - ``LK_RPL_*`` and its event (store ROB id or probe slot)
   * - VA, size, signed, split
     - 48, 2, 1, 1
     - the access, for re-issue

The age matrix holds, for every pair of entries of one thread, which load is
older by wrap-aware ROB compare. It is written when an entry is inserted and
relates no entries of different threads.

Insert and park
---------------

A load that replays is presented on ``ins_*`` by its pipe in stage 4, from
the stage 4 registers, with the reason decided in stage 3. Both pipes can
present one load per cycle. In that cycle the unit drops the load, inserts
it, or parks it, in this order of rules:

#. A load of a thread that is killed in this cycle (see `Flush`_) is dropped.
#. A load with reason ``LK_RPL_MISS`` parks.
#. A load with reason STDATA, PARTIAL or ATOMIC (a wait) parks when its
   thread has ``LK_RPL_WAIT_MAX`` (4) waits counted. The count is the wait
   entries held at the start of the cycle before, including those that left
   in it, plus the waits given an entry by rule 4 in that cycle, plus a wait
   of pipe 0 in the same cycle that rule 4 gives an entry, and it is at
   least the number of wait entries held. A wait also parks while its thread is
   above its cap (see `Above the cap`_).
#. Any other load takes the lowest-numbered free entry, pipe 0 before
   pipe 1.

Rules 3 and 4 are applied as if no load were killed, and rule 1 then only
leaves the dropped load's entry free. A killed wait of pipe 0 therefore
still counts for pipe 1, and pipe 1 still takes the second free entry. This
keeps the kill out of the entry writes and the age matrix.

The park outputs drive the LQ's park port directly, with the load's entry,
epoch, reason and event. An insert that finds no free entry is a breach of
the credit rule below. The load is then lost, and the bound checker fails.

Wake events
-----------

.. list-table::
   :header-rows: 1

   * - Reason
     - Event field
     - Woken by
   * - ``LK_RPL_BANK``
     - 0
     - nothing, the entry is inserted woken
   * - ``LK_RPL_TLB``
     - 0
     - ``tlb_walk_done`` of its thread
   * - ``LK_RPL_MSHR``
     - 0
     - ``dc_mshr_free`` of its thread (one waiter), or the thread holding no
       MSHR (every waiter)
   * - ``LK_RPL_STDATA``
     - store ROB id
     - ``sq_wake_std_*`` of its thread with that ROB id
   * - ``LK_RPL_PARTIAL``, ``LK_RPL_ATOMIC``
     - store ROB id
     - ``sq_wake_drain_*`` of its thread with a ROB id at or after the event
   * - ``LK_RPL_PROBE``
     - probe slot (bits 2:0)
     - ``dis_probe_done`` of that slot

A ``dc_mshr_free`` pulse wakes only the oldest unwoken MSHR waiter of its
thread, so a freed MSHR costs one replay. Because a woken waiter can find its
line present and take no MSHR, the thread could run out of MSHRs with
waiters left. We therefore wake every MSHR waiter of a thread in any cycle in
which ``dc_mshr_count`` of that thread is zero.

The wait entries of a thread above its cap are woken in every cycle,
whatever their event (see `Above the cap`_).

An entry inserted in cycle c also matches the events of cycles c and c-1,
because its stage 3 decided in c-1 from state that did not yet show them.
For the MSHR reason that means a ``dc_mshr_free`` of its thread in c or c-1,
or a zero count in c. A split load inserts at its upper half's stage 4, and
when its lower half replays, the reason and event are those that the lower
half judged at stage 3 in c-2. A split insert (``ins_split_s4``) therefore
also matches the events of c-2, a ``dc_mshr_free`` of c-2 included. For
example, the walk behind a ``tlb_walk_done`` in c-2 installed its page at
the end of c-3, too late for the lower half's lookup in that cycle. A wait
may end early, and the load then replays with the same reason. The wake is
written at the end of the event cycle, so the entry is ready from the next
cycle.

Every entry compares its epoch with the LQ's ``lq_epoch`` bit of its entry in
every cycle. An entry whose epoch differs is dropped in that cycle. It is
never woken or re-issued, and a re-issue register that holds it is cleared.

Re-issue
--------

Woken entries run again ahead of new issue. Each pipe has a re-issue
register (``rpl_rei_*``) that holds one load until the pipe takes it with
``agu_rei_ready``. A register that is empty, taken in this cycle or holding
a load whose epoch is stale in this cycle loads a new load at the end of the
cycle from the ready entries (woken and not issuing). A register whose load
is killed in this cycle is cleared instead and loads again in the next
cycle. The taken entry leaves the queue at the end of the cycle of the
transfer and the load is in stage 1 of that pipe in the next cycle.

Within a thread the oldest ready load goes first into a register, by ROB
age. A register waits while the stage 1 slot of its pipe belongs to an upper
half, so the other pipe can take a younger load first. The threads share the
registers by round robin:

- with both registers loading and ready loads in both threads, each thread
  gets one register, and the round-robin thread gets pipe 0,
- with one register loading and ready loads in both threads, the
  round-robin thread gets it,
- with ready loads in one thread only, its oldest goes to pipe 0 (or to the
  one register loading) and its second oldest to pipe 1.

The round-robin thread changes in every cycle in which both threads had
ready loads and a register was free to load. A pick whose entry is dropped
(killed or stale) in that cycle leaves its register empty. A load woken in
cycle c can be in a re-issue register in c+2 and in stage 1 in c+3 or later.

Credits
-------

The unit gives each thread a credit (``rpl_credit``, a register), the
number of replay entries that the thread's loads may still claim. Let
``N_t(c)`` be the number of loads of thread ``t`` in stages 1 to 3 of both
pipes in cycle c, of any origin, plus its loads in stage 4 that insert in c
(``ins_valid_s4``). The pipe control must accept at most
``rpl_credit_t(c) - N_t(c)`` new loads of thread ``t`` into stage 1 in cycle
c+1, counting core issues and the LQ's re-issues. A re-issue from this queue
needs no credit, because its entry leaves as the load enters stage 1. With
this rule no insert finds the queue full, and a replaying load does not wait
for space.

A load in stage 4 that does not insert claims no entry. A thread with 8
credits that runs two loads a cycle on L1 hits therefore has ``N_t = 6`` and
room for two more.

A thread is active when ``thr_active`` is high. The allocation unit must
drive it high in every cycle in which the thread holds an LQ or SQ entry, so
an inactive thread has no load in the pipes and no replay entry. It can
still allocate in a cycle in which it is inactive and have loads accepted in
the next cycle under the credit it holds in that cycle. Thread ``t`` may
hold ``LK_RPL_SHARED_MAX`` (8) entries while its sibling ``s`` is active and
all ``LK_RPL_ENTRIES`` otherwise. The credit loaded at the end of cycle c is

``credit_t = max(0, 16 - O_t - B_s)``

where ``O_t`` and ``O_s`` count the entries of the thread at the start of
the cycle, less its re-issues taken in the cycle, plus its stage 4 loads that
insert or would insert but for the kill of the cycle. The kill and the
epoch drops of the cycle are left out, so that the credits do not wait for
the core flush. ``O_t`` is therefore never below the entries held at the
end of the cycle, which only lowers a credit, and it is exact again one
cycle later. ``B_s`` bounds every entry the sibling can still come to hold:

- ``B_s = min(C_s, 2)`` when ``s`` is inactive, whether or not ``t`` is
  active, where ``C_s`` is the credit register of ``s`` (``rpl_credit_s``)
  in cycle c,
- ``B_s = O_s + 10`` when ``t`` was inactive, so that ``s`` could take
  loads against a cap of 16, in any of the cycles c-6 to c,
- otherwise ``B_s = max(8, O_s + X_s)``.

``X_s`` is the number of re-issues of ``s`` taken in cycles c-3 to c, plus
its split re-issues taken in c-4. These are in stages 1 to 4 in c+1 and can
insert again without a credit. A split inserts from its upper half, which
enters stage 1 one cycle after the lower half, so a split taken in c-4 still
inserts in c+1.

The first bullet keeps room for the loads that ``s`` can have accepted in
c+1. Because ``s`` has nothing in the pipes in c and a load needs an LQ
entry allocated in an earlier cycle, these are at most ``C_s`` and at most
one on each of the two pipes (``LK_LD_PIPES``), each claiming one entry (a
split counts once). Its loads from c+2 on fall under its own credit formed
in c, which keeps room for ``O_t + 10`` by the second bullet.

The 10 covers what ``s`` can add to ``O_s`` by the end of c+1, which is
eight loads in stages 1 to 4 and two stage 4 inserts in c+1. A load issued
against a cap of 16 has inserted or left after 7 cycles. ``B_s`` is at least
8 while the sibling is active, so the credit also enforces the cap of 8.
While both threads stay active and within their caps it gives ``8 - O_t``
and costs nothing.

While a thread runs alone, the credit of its inactive sibling is
``max(0, 6 - O_t)``, formed in the cycle before. The thread therefore gets
``14 - O_t`` while its ``O_t`` of the cycle before is at most 4, ``15 - O_t``
when that was 5 and ``16 - O_t`` when it was 6 or more. Two idle threads get
16 credits each in the first credit after reset and 14 each from the next
cycle on.

A thread that becomes active while its sibling runs alone gets
``6 - O_s`` credits for its first 7 cycles, and 8 after them unless the
sibling is above its cap. Two threads that become active in the same cycle
get 6 each for 7 cycles. That costs nothing while they share the two pipes,
because a thread that takes one load a cycle has ``N_t`` of about 3.

Above the cap
-------------

A thread can hold more than 8 entries when its sibling becomes active. We
say it is above its cap in a cycle when, at the end of the cycle before, its
sibling was active and its counted entries plus its re-issues in flight
(``O_t + X_t``, with ``O_t`` as for the credits) were more than 8. This flag
is a register. While it is set:

- every wait that the thread would insert parks in its LQ entry,
- every wait entry of the thread is woken, so that it runs again at once and
  parks at its stage 4 if its store is still not ready.

The thread gets no credit while it is above its cap, so it takes no new
core issue or LQ re-issue, and the re-issues of its woken entries count in
``X_t`` until they have passed stage 4. Waits are the only reasons whose
event depends on the core. The other reasons wait on a walk, an MSHR, a
line search or a bank, which the LSU ends by itself.

The bound follows. Let the sibling become active in cycle a. The flag is
set in a+1 and the waits are woken at its end, so the first can be taken
into a pipe in a+3. Even when the thread gets a re-issue register only every
other cycle, the last of its at most 4 waits is taken by a+9, reaches stage
4 in a+13 (a+14 for a split) and parks there. The thread is back within its
cap by a+10 and the sibling has its full 8 credits from a+14 (a+15 when that
wait is a split), provided the thread's other entries are within 8 by then
and no older woken entry of the thread goes first. The unit test measures 5
or 6 cycles to the cap and 9 or 10 to full credits for a thread holding four
waits and eight walk replays when its sibling becomes active.

A thread whose non-wait entries alone are more than 8 keeps them until
their walks, MSHR frees and line searches have come, one pass after each.
Every walk resolves at least one page and every MSHR free wakes one waiter,
so this part is bounded by the thread's outstanding walks and fills, not by
the core. Waits hold at most 4 entries, so the thread keeps at least 4
credits for the load that will produce a store's data (*Design review*,
finding R6), once its other entries have woken and left.

Flush
-----

The flush controller merges, per thread, the core flush (``flush_*``) and
the violation of the disambiguation unit (``dis_viol_*``) in the cycle they
arrive. Thread ``t`` is killed when either names it. When both name the same
thread, the kill takes the older of the two ROB ids. A core flush of one
thread and a violation of the other kill both threads in that cycle, each
with its own ROB id.

``kill_valid[t]`` and ``kill_rob[t]`` go to the pipes and the
disambiguation unit. An op of thread ``t`` with ROB id ``r`` is killed when
``(r - kill_rob[t]) mod 256 < 128``. The LQ, the SQ and the dependence
predictor take the core flush and the violation apart and compare each op
with both. This kills the same ops without waiting for the compare of the
two ids. In the same cycle the unit clears every matching replay entry and
re-issue register, and drops a matching insert. Nothing of the other thread
changes. The drop of an insert compares its ROB id with both ids in the
same way, because the merged id comes too late for the park outputs.

The violation is reported on ``viol_*`` in the cycle it arrives, whether or
not a core flush in the same cycle was older (the core then ignores it). The
disambiguation unit presents at most one violation per cycle, from its S5
register.

Ports
-----

Per-pipe and per-thread vectors are flattened with pipe 0 or thread 0 in the
low bits.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Dir
     - Meaning
   * - ``thr_active``
     - 2
     - in
     - the thread holds an LQ or SQ entry (allocation unit)
   * - ``ins_valid_s4``, ``ins_thread_s4``, ``ins_rob_s4``
     - 2, 2 x 1, 2 x 8
     - in
     - the load in stage 4 replays
   * - ``ins_lq_s4``, ``ins_epoch_s4``
     - 2 x LQ index, 2
     - in
     - its LQ entry and epoch
   * - ``ins_reason_s4``, ``ins_event_s4``
     - 2 x 3, 2 x 8
     - in
     - ``LK_RPL_*``, event (store ROB id, MSHR id or probe slot)
   * - ``ins_va_s4``, ``ins_size_s4``, ``ins_signed_s4``, ``ins_split_s4``
     - 2 x 48, 2 x 2, 2, 2
     - in
     - the access
   * - ``rpl_park_valid``, ``rpl_park_lq``, ``rpl_park_epoch``
     - 2, 2 x LQ index, 2
     - out
     - park the load in its LQ entry (LQ park port)
   * - ``rpl_park_reason``, ``rpl_park_event``
     - 2 x 3, 2 x 8
     - out
     - reason and event of the park
   * - ``tlb_walk_done``
     - 2
     - in
     - a walk of the thread has ended (TLB)
   * - ``dc_mshr_free``
     - 2
     - in
     - an MSHR of the thread was freed, at most one per thread and cycle (L1)
   * - ``dc_mshr_count``
     - 2 x 4
     - in
     - MSHRs held by the thread (L1)
   * - ``sq_wake_std_valid``, ``sq_wake_std_thread``, ``sq_wake_std_rob``
     - 1, 1, 8
     - in
     - store data written (SQ)
   * - ``sq_wake_drain_valid``, ``sq_wake_drain_thread``, ``sq_wake_drain_rob``
     - 1, 1, 8
     - in
     - store drained to the L1 (SQ)
   * - ``dis_probe_done``
     - ``LK_PROBE_QUEUE`` (8)
     - in
     - the line search of a probe queue slot has ended, its violation
       included (disambiguation)
   * - ``lq_epoch``
     - LQ entries
     - in
     - epoch bit of every LQ entry
   * - ``rpl_rei_valid``, ``rpl_rei_thread``, ``rpl_rei_rob``
     - 2, 2 x 1, 2 x 8
     - out
     - re-issue register of the pipe
   * - ``rpl_rei_lq``, ``rpl_rei_epoch``
     - 2 x LQ index, 2
     - out
     - LQ entry and epoch of the load
   * - ``rpl_rei_va``, ``rpl_rei_size``, ``rpl_rei_signed``, ``rpl_rei_split``
     - 2 x 48, 2 x 2, 2, 2
     - out
     - the access
   * - ``agu_rei_ready``
     - 2
     - in
     - the pipe takes its re-issue register in this cycle
   * - ``rpl_credit``
     - 2 x 5
     - out
     - replay entries the thread may still claim
   * - ``flush_valid``, ``flush_thread``, ``flush_rob``
     - 1, 1, 8
     - in
     - core flush (top port)
   * - ``dis_viol_valid``, ``dis_viol_thread``, ``dis_viol_rob``, ``dis_viol_pc``
     - 1, 1, 8, 48
     - in
     - oldest stale load of a violation, S5 register (disambiguation)
   * - ``kill_valid``, ``kill_rob``
     - 2, 2 x 8
     - out
     - kill of each thread from this ROB id on
   * - ``viol_valid``, ``viol_thread``, ``viol_rob``, ``viol_pc``
     - 1, 1, 8, 48
     - out
     - violation (top port)

Rules for the neighbours
------------------------

- The pipe presents a replaying load at stage 4 only, not one that a kill
  of an earlier cycle covers, and not a load with an exception.
- The pipe takes a re-issue ahead of its core issue and of the LQ's re-issue
  register. ``agu_rei_ready`` is low only when the stage 1 slot of the next
  cycle belongs to the second half of a split.
- The pipe applies the kill of the cycle to a re-issue it takes in that
  cycle, as it does for a core issue.
- A re-issued split load runs both halves again, the upper half in the
  stage 1 slot after the lower half, and only the upper half presents the
  load at stage 4.
- The LQ and SQ do not take the merged kill. Each takes the core flush on
  ``kill_valid`` (per thread) and ``kill_rob``, and the violation on
  ``viol_kill`` (per thread) and ``viol_rob``, so a core flush and a
  violation of different threads in one cycle each reach their own thread.

Timing
------

``rpl_rei_*`` and ``rpl_credit`` are registers. ``rpl_park_*`` are
combinational from the stage 4 inputs, the registered wait thresholds, the
flag above the cap and the kill, and the LQ writes them at the end of the
cycle. ``kill_*`` and ``viol_*`` are combinational from ``flush_*`` and the
disambiguation unit's S5 register through a thread compare and one ROB
compare, because a violation must reach the port three cycles after the
store resolves.

The kill of the cycle reaches only short paths: the valid bits of the
entries and of the re-issue registers, and the park outputs. Inserts, free
entries, the age matrix, the oldest selects and the credits are decided
without it, as described above. The age matrix compares each insert with
every held entry and with the other insert before the free entry is known,
and the free-entry pick then only steers the results. ``agu_rei_ready``
arrives late from the pipe. Both re-issue candidates are therefore read out
ahead of it, and it only picks which register loads which. The credit is
likewise formed for every count of re-issues taken in the cycle, before that
count picks one. The held counts are adder trees. The oldest selects are the
common ``lk_age_oldest`` without its index encoder, the same module that the
load queue uses.

``lk_rpl`` is placed and routed at full size. It routes with no unrouted net
and no DRC violation, meets setup and hold at both corners and is proved
equal to its RTL, and *Layout*, section Results, gives its figures. In
``make synth`` of the whole block 58 bits of the re-issue VA registers miss
the clock by 91.5 ps, on a path of 13 levels from the core's ``ld_valid``
through the AGU's re-issue ready and nets of fan-out 74 to 101 that
synthesis leaves unbuffered (see the known issues). ``make synth
SYNTH_TOP=lk_rpl`` reports the slack and worst paths of the unit alone.

Reset
-----

Reset empties the queue and both re-issue registers and sets the credits to
zero. They show the real value from the first cycle after reset, and an
insert in that cycle is taken.

Verification
------------

The unit testbench (``dv/unit/rpl``) drives both pipes through a pipe model
that obeys the credit rule and runs a split load as a lower and an upper
half, together with the event sources, ``lq_epoch``, thread activity and
flushes. It compares every output in every cycle against a reference model
written from this note. Directed phases cover each reason and its wake, a
split and a whole load of every reason with an event, inserted two cycles
after it, a split load of reason TLB and of reason MSHR with the event one
or three cycles before the insert, the caps with and without an active sibling, a
sibling that becomes active while the other thread has loads in flight
against a cap of 16 (at every occupancy from 4 to 14), the wait cap with
parks, the hang case of finding R6 (*Design review*), the bound above the
cap (four waits and eight walk replays, no store data and no walk, at most
10 cycles to the cap and 14 to full sibling credits), oldest-first loading
of the re-issue registers, an epoch drop, a flush of one thread, a core
flush and a violation in one cycle (older, equal and younger ROB id, and of
the other thread), and a reset in mid-traffic with inserts in the first
cycle after it. A directed phase lets a thread that holds a credit of 2
hold nothing for one, two or three cycles while its sibling holds 14 walk
replays above its cap, then issues two loads of the idle thread in the next
cycle under the credit it then holds (still 2 after one idle cycle) and the
sibling's loads on pipe 0, pipe 1 or both under the credit formed in the
idle cycles, with either thread in each role. A settle phase checks that
two idle threads settle at 14 credits each after a reset, and that a thread
running alone on loads that all insert takes every load that the credits
allow, against credits that the phase works out from the rule. Random
phases with both threads, flushes and violations follow. The test runs at
72, 32 and 96 LQ entries. The R6 phase needs 13 LQ entries per thread, so it
does not run at 8.

The testbench also builds and passes in Verilator on seeds 1 to 3.

The bound checker (``lk_rpl_chk``) asserts:

- the caps and the wait cap,
- the flag above the cap, from its own count of entries and re-issues in
  flight (a split until its upper half has passed stage 4), and that no wait
  is inserted while it is set,
- that an insert always finds a free entry,
- that no killed or stale entry is woken or re-issued,
- that a kill changes only its thread.

A second reference model (``rpl_ref``), written independently from this
note, is bound to the unit in the same test and checks the kills, the
violation report, the credits, the re-issue registers and the parks in every
cycle. The first model is not independent of the RTL, because both were
written from one reading of this note. The second model's count of a split
re-issue in flight is not independent either (*Known issues*), and neither
is its match of a split insert against the events of c-2, which follows the
same reading as the RTL. Two bounded proofs run on the unit,
``f_replay_progress`` for the re-issue bound and ``f_flush_isolation_rpl``
for a flush of one thread, and *Test plan*, section Formal properties, gives
their depths.
