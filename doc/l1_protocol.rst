L1 protocol model
=================

The L1 keeps MESI state per line and talks to the L2 over four channels:
request (GetS, GetM, Upgrade, PutM, GrantAck), response (Data granting S, E
or M, UpgradeAck, PutAck), snoop (SnpInv, SnpShared) and snoop response
(Ack, AckData). The message table and the per-state snoop answers are in the
interface specification, section *L2 channels*. The Murphi model of the
protocol is ``model/l1_mesi.m``.

We check the protocol at the smallest size at which requests collide. The
L1 has one set with one way and two lines that compete for it, so a fill
of one line must first evict the other if it is resident. A peer cache
shares line 0 with the L1, and the L2 is a blocking directory for both
lines. Data values are one bit, and every write stores the inverse of the
latest value, so a lost write always shows up as a wrong value.

Agents
------

.. list-table::
   :header-rows: 1

   * - Agent
     - What the model has
   * - L1
     - Per line: MESI state, data, miss (GetS, GetM, Upgrade, Upgrade whose
       S copy was lost), a fill buffer for Data not yet installed, a
       writeback buffer entry, a two-step copy-out for a dirty eviction or a
       dirty snoop, and the leaving mark.
   * - Store buffer
     - One entry of one thread: a store, an LR or an SC. A store drains in
       two steps (lock and read, then write and unlock), which is the
       read-modify-write lock. LR and SC need the line owned.
   * - LR hold
     - One reservation and one hold counter. Snoops to the held line wait
       while the hold runs. A separate rule counts the hold down, which
       stands for the 64 cycles of the specification.
   * - Peer cache
     - Reads, writes, GetS, GetM, silent clean eviction and PutM with its
       own writeback entry. It never sends Upgrade.
   * - L2
     - Per line: owner, sharers, data, and a busy state (waiting for a
       snoop response or for GrantAck). It serves one transaction per line
       at a time and takes a request only when its line is idle.

Channels are FIFOs per agent and direction. The L1 takes every response and
every snoop response is taken by the L2 at once. A cache sends a new request
only while its request channel has room, and a dirty eviction takes the room
for its PutM before the copy starts.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Form
   * - Single writer
     - Invariant: a line in E or M in one cache is invalid in the other.
   * - Data value
     - Invariant: every valid copy holds the latest value in coherence
       order. Every load, LR and peer read also asserts it.
   * - Order
     - Follows from the data check, because each read returns the last
       write in the single coherence order of the line.
   * - Drain ownership
     - Assertion: a drain writes only a line in M.
   * - Atomicity
     - Assertion: an SC succeeds only if the peer has not written the line
       since the LR.
   * - LR hold bound
     - Invariant: a snoop waits for at most one hold of its line.
   * - Unexpected messages
     - Every receiver fails on a message that its state does not expect
       (Data without a miss, UpgradeAck without an S copy, PutAck without a
       writeback, a snoop for a line whose Data is not yet acknowledged, a
       GrantAck or snoop response the L2 is not waiting for).
   * - Deadlock
     - Rumur's deadlock check, and a liveness property that from every
       state all channels, misses, writebacks and the store buffer can
       drain.

Channel rules
-------------

.. list-table::
   :header-rows: 1

   * - Rule of the architecture plan
     - Result
   * - No snoop for a line between its grant and GrantAck
     - Confirmed, and needed. It holds only if GrantAck leaves after the
       fill has installed the line and set its state (see below).
   * - A snoop that finds its line in the writeback buffer is answered from
       there
     - Confirmed. The L2 then gets a PutM from an L1 that no longer owns
       the line and must answer PutAck and drop the data.
   * - A snoop that meets a pending Upgrade invalidates the S copy, and the
       L2 answers the Upgrade with Data
     - Confirmed. The L2 decides by whether it still lists the requester as
       a sharer when the Upgrade arrives.
   * - Clean lines are evicted silently, a snoop to an absent line gets Ack
     - Confirmed, with local evictions at any time for any way that is not
       pinned.
   * - Snoop responses never wait on the LSU's own requests
     - Confirmed for snoop responses, but GrantAck on the request channel
       can deadlock (see below).

Cases settled by the model
--------------------------

Each fix is a boolean constant at the top of the model. ``make model`` runs
the model with every constant true. The counterexamples below were found
with one constant false at a time, each in under a second, and each is kept
as a case file in ``dv/tests/cases/``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Counterexample with the constant false
     - Fix in the model
     - Case file
   * - ``MARK_LEAVING``
     - Line A is M and a store for it waits in the store buffer. A dirty
       eviction reads A's word for its copy, the drain still sees M, locks
       and writes, and the copy leaves with the old word, so PutM carries
       it and the store is lost. The model reports either the drain
       writing a line that is no longer M or a later read of the old
       value, depending on the order. With dirty evictions switched off,
       the same happens to a dirty SnpShared copy, whose AckData gives the
       peer the old word.
     - The L1 marks a line leaving before its first copy read. A drain, LR
       or SC treats a leaving line as not owned and waits, then requests
       the line again.
     - ``dir_drain_leaving``, ``dir_drain_leaving_snoop``
   * - ``BOUNDED_HOLD``
     - An LR gets A in M and starts the hold. The peer's GetS puts a
       SnpShared in the L1's snoop channel, which waits for the hold. The
       hold expires and a second LR executes before the snoop and starts a
       new hold (LR hold bound). With a hold of two ticks, a repeated LR
       that restarts the running hold fails the same way.
     - A repeated LR to a held line never restarts the hold. Once the hold
       has expired, an LR to a line whose snoop is waiting waits until that
       snoop is answered.
     - ``dir_lr_spin_snoop``
   * - ``ACK_AFTER_INSTALL``
     - The L1 sends GrantAck as Data arrives, before the fill has
       installed the line. The L2 then snoops the line for the peer, the L1
       finds it absent and answers Ack, and the fill installs E while the
       peer also holds it (single writer).
     - GrantAck for Data leaves only after the line is installed with its
       state, and for UpgradeAck only after the line is M.
     - ``dir_fill_pinned_set``
   * - ``GRANTACK_WITH_ACKS``
     - With GrantAck on the request channel and the peer on both lines, the
       L1's channel holds GetS B ahead of GrantAck A and the peer's holds
       GetS A ahead of GrantAck B. Line A waits for the L1's GrantAck and
       line B for the peer's, so neither head can move (deadlock).
     - GrantAck travels on the snoop response channel, which the L2 always
       takes. An L2 that takes every request at once, queueing requests to
       busy lines inside, would also break the cycle, but the model does not
       check that form.
     - ``dir_grantack_channel``

We also removed the pending Upgrade from the pinned ways (design review
R4) to check that the model catches that fault. A local eviction drops the
S line, the L2 answers the Upgrade with UpgradeAck, and the L1 fails on an
UpgradeAck without an S copy.

Decisions
---------

These are choices that the architecture plan left open and the model had
to make. The RTL and the L2 model of the testbench must keep them.

- The L1 sends GrantAck only after the fill has installed the line and set
  its state.
- GrantAck never waits behind a request that the L2 may hold. The model
  carries it on the snoop response channel.
- A fill that finds every way pinned keeps its data in the fill buffer and
  installs when a way frees. It does not send GrantAck meanwhile.
- A snoop to a line whose eviction copy is under way waits until the copy
  is in the writeback buffer and is then answered from the buffer.
- A dirty eviction reserves its PutM slot on the request channel before
  the copy starts, so that a snoop waiting for the copy never waits for the
  request channel.
- The L1 keeps at most one writeback entry per line. A second eviction of a
  line waits for the PutAck of the first.
- A snoop to a line that is valid in the cache and also in the writeback
  buffer is answered from the cache, which holds the newer data.
- A snoop invalidation of the reserved line, and an eviction of it, clear
  the reservation. SnpShared does not. A successful SC ends the hold.
- The L2 answers a PutM from an L1 that is not the owner with PutAck and
  drops its data. An Upgrade from an L1 that the L2 no longer lists as a
  sharer is served as a GetM.

What the model leaves out
-------------------------

- One way and two lines. Replacement order (PLRU) is not modelled, so any
  unpinned resident line can be the victim.
- The peer shares line 0 only. With the peer on both lines the fixed model
  ran for the full five minutes (105 million states, no error) without
  finishing, so the fixed design is checked only with one shared line.
  The deadlock above needs two shared lines and was found with the peer on
  both.
- One store buffer entry and one thread, so no write combining, no fence
  epochs, no sibling thread and no AMO. The sibling's write to a reserved
  line is not modelled.
- The L1 serves only the snoop at the head of its channel. The RTL keeps
  two snoops in flight and answers them in the order they were taken, and a
  second snoop of the same line waits for the answer of the first. The
  overlap of two snoops of different lines is not model-checked. It changes
  no line's order of events, because the L2 serializes each line and the
  two snoops touch different lines.
- One data word per line, and a message moves in one step. The copy-out of
  eight words is two steps (first read, then done), which is enough to
  expose a write between them.
- The hold is one tick long, and ticks are not tied to other events.
- No MSHR merging of loads and stores beyond a store waiting for a line's
  open miss, no MSHR or writeback buffer limits beyond one per line, and
  no reset.

Run
---

``make model`` builds and runs the model. The last runs of the fixed design
on this machine, which was shared with other jobs (8 cores), are below. The
search itself takes about 11 s, and the rest goes to the liveness proof.
Both models together took 55 s under ``make -j2 model`` with the machine
lightly loaded, and up to 129 s under heavy load.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``l1_mesi.m``, every constant true
     - 2,318,344
     - 11,744,840
     - 36 to 70 s
     - no error, liveness proved
