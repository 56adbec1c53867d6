L1 protocol model
=================

The L1 keeps MESI state per line and talks to the L2 over four channels:
request (GetS, GetM, Upgrade, PutM), response (Data granting S, E or M,
UpgradeAck, PutAck), snoop (SnpInv, SnpShared) and snoop response (Ack,
AckData, GrantAck). The message table and the per-state snoop answers are
in the interface specification, section *L2 channels*. The Murphi model of
the protocol is ``model/l1_mesi.m``.

We check the protocol at the smallest size at which requests collide. The
L1 has one set with one way and two lines that compete for it, so a fill
of one line must first evict the other if it is resident. A peer cache
shares line 0 with the L1, an outside core writes line 1, and the L2 is a
blocking directory for both lines. The L1 has one writeback buffer. Data
values are one bit, and every write stores the inverse of the latest
value, so a lost write shows up as a wrong value.

Agents
------

.. list-table::
   :header-rows: 1

   * - Agent
     - What the model has
   * - L1
     - Per line: MESI state, data, miss (GetS, GetM, Upgrade, Upgrade whose
       S copy was lost), a fill buffer for Data not yet installed, a
       two-step copy-out for a dirty eviction or a dirty snoop, and the
       leaving mark. ``WB_BUFFERS`` writeback buffers are shared by all
       lines. A dirty eviction takes one when its copy starts and PutAck
       frees it, so a fill whose victim is dirty waits for a free buffer.
   * - Snoop engine
     - Two slots, kept in the order the snoops were taken. Each slot looks
       up its line, changes it and has its answer on its own, and a dirty
       line is copied first. A dirty snoop waits while the other slot
       copies. Answers leave in order, so a slot that is done waits for the
       older one.
   * - Store buffer
     - One entry of one thread: a store, an LR or an SC. A store drains in
       two steps (lock and read, then write and unlock), which is the
       read-modify-write lock. LR and SC need the line owned.
   * - LR hold
     - One reservation and one hold counter. Snoops to the held line wait
       while the hold runs. A separate rule counts the hold down, which
       stands for the 64 cycles of the specification.
   * - Peer cache
     - Reads, writes, GetS, GetM, silent clean eviction and PutM with a
       writeback entry per line. It never sends Upgrade. It has no ways and
       no fills to install, so it has no buffer limit.
   * - Outside core
     - Writes line 1 through the L2 whenever the L1 holds it. The L2 first
       takes the line from the L1 with SnpInv and writes the new value once
       the answer is in. With ``OUTSIDE_KEEPS`` it may also keep a line
       busy that the L2 does not list in the L1, until it has taken another
       line. This stands for another core whose GRANTACK waits for its own
       fill, as the ``l2 busy`` line of the top-level cases does.
   * - L2
     - Per line: owner, sharers, data, and a busy state (waiting for a
       snoop response or for GrantAck). It serves one transaction per line
       at a time. With ``L2_TAKES_ALL`` it takes the oldest request of any
       idle line from a channel, which stands for an L2 that takes every
       request at once and queues those of busy lines inside. Otherwise it
       takes only the head and holds the channel while the head's line is
       busy.

Channels are FIFOs per agent and direction. The L1 takes every response and
every snoop response is taken by the L2 at once. A snoop for the L1 goes
straight into a slot of its engine, which always has room, because the L2
has at most one snoop open per line. Snoop answers carry no line, and the L2
takes each one as the answer of its oldest open snoop to that cache. A cache
sends a new request only while its request channel has room, and a dirty
eviction takes the room for its PutM before the copy starts.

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
   * - Snoop engine
     - Assertion: the L2 never sends a snoop of a line that has one in the
       engine, so the engine does not hold two snoops of one line.
   * - Unexpected messages
     - Every receiver fails on a message that its state does not expect
       (Data without a miss, UpgradeAck without an S copy, PutAck without a
       writeback, a snoop for a line whose Data is not yet acknowledged, a
       GrantAck or snoop response the L2 is not waiting for).
   * - Deadlock
     - Rumur's deadlock check, and a liveness property that from every
       state all channels, misses, writebacks and the store buffer can
       drain. Both cover a fill that waits for a writeback buffer.

Channel rules
-------------

The model checks these rules of the interface specification (section *L2
channels*).

.. list-table::
   :header-rows: 1

   * - Channel rule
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
   * - The L2 takes every request within a bounded time, and answers a
       request for a busy line once the line is free
     - Needed, but not enough. A PutM from an L1 that the L2 no longer lists
       as owner must also be answered while its line is busy (see below).

Cases settled by the model
--------------------------

Each fix is a boolean constant at the top of the model. ``make model`` runs
the model with every fix true. The first five counterexamples below were
found with one constant false at a time, each in under 3 s. The last two
need the outside core to keep a line (``OUTSIDE_KEEPS``) and more lines than
the shipped size (see Run). Each case file is in ``dv/tests/cases/``.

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
       peer also holds it (single writer). The model now reports a shorter
       form first, in which the outside core's SnpInv of line 1 finds the
       line absent and the L1 then holds it with the old value (data
       value).
     - GrantAck for Data leaves only after the line is installed with its
       state, and for UpgradeAck only after the line is M.
     - ``dir_fill_pinned_set``
   * - ``GRANTACK_WITH_ACKS``
     - With GrantAck on the request channel and the peer on both lines, the
       L1's channel holds GetS B ahead of GrantAck A and the peer's holds
       GetS A ahead of GrantAck B. Line A waits for the L1's GrantAck and
       line B for the peer's, so neither head can move (deadlock).
     - GrantAck travels on the snoop response channel, which the L2 always
       takes. With GrantAck on the request channel and ``L2_TAKES_ALL``
       true, the peer on both lines gave no error in 18.9 million states
       before the run was cut off at 300 s, against 93,099 states for the
       counterexample with the head held. With the peer on line 0 only it
       passed in full. So taking every request also appears to break the
       cycle, but that is not proved at the size the cycle needs.
     - ``dir_grantack_channel``
   * - ``ANSWER_IN_ORDER``
     - The L1 holds line 1 in E, and line 0 is no longer in the L1 but the
       L2 still lists it as owner. The outside core's write of line 1 puts
       SnpInv line 1 into slot 0, and the peer's GetS of line 0 puts
       SnpShared line 0 into slot 1. Slot 1 finds line 0 absent and answers
       Ack first. The L2 takes that Ack as the answer for line 1 and writes
       the outside value while the L1 still holds line 1 in E (data value).
     - A slot's answer leaves only after the answers of every older slot,
       as in the RTL, so a younger snoop that is done waits.
     - the LR hold part of ``dir_snoop``
   * - ``L2_TAKES_ALL``
     - Four lines, one writeback buffer, the outside core keeping lines. The
       L1 holds GetS C at the head of its channel with PutM B behind it, and
       the outside core keeps C until it has taken D. The fill of D has its
       Data, but its victim A is dirty and the only buffer holds B, whose
       PutAck needs the PutM to pass the held GetS. D waits for the L1's
       GrantAck, so nothing moves (deadlock).
     - The L2 takes every request in a bounded time that does not depend on
       an L1 message, and answers a request for a busy line when the line is
       free.
     - ``dir_grantack_wb_full``
   * - ``STALE_PUTM_AT_ONCE``
     - Three lines, one buffer, ``L2_TAKES_ALL`` true. The outside core
       takes line B from the L1's writeback buffer with SnpInv and keeps B
       until it has taken C. The PutM of B is now stale, but B is busy, so
       the L2 does not answer it. The fill of C needs the buffer for its
       dirty victim A, and C waits for the L1's GrantAck (deadlock).
     - The L2 answers a PutM from an L1 it no longer lists as owner at
       once, also while the line is busy. It drops the data.
     - none yet

We also removed the pending Upgrade from the pinned ways (*Design review*,
finding R4) to check that the model catches that fault. A local eviction
drops the S line, the L2 answers the Upgrade with UpgradeAck, and the L1
fails on an UpgradeAck without an S copy.

Decisions
---------

These are choices that the channel rules left open and the model had to
settle. The RTL and the L2 model of the testbench must keep them.

- The L1 sends GrantAck only after the fill has installed the line and set
  its state.
- The L2 never holds its request channel while a request's line is busy.
  GrantAck still travels on the snoop response channel.
- A fill that finds every way pinned keeps its data in the fill buffer and
  installs when a way frees. It does not send GrantAck meanwhile.
- A snoop to a line whose eviction copy is under way waits until the copy
  is in the writeback buffer and is then answered from the buffer.
- A dirty eviction reserves its PutM slot on the request channel before
  the copy starts, so that a snoop waiting for the copy does not wait for the
  request channel.
- The L1 keeps at most one writeback entry per line. A second eviction of a
  line waits for the PutAck of the first. A dirty eviction waits for a free
  buffer, and the fill that needs it waits with it.
- A snoop to a line that is valid in the cache and also in the writeback
  buffer is answered from the cache, which holds the newer data.
- A snoop invalidation of the reserved line, and an eviction of it, clear
  the reservation. SnpShared does not. A successful SC ends the hold.
- The L2 answers a PutM from an L1 that is not the owner with PutAck and
  drops its data. It does so at once, also while the line is busy, because
  the round of that line can wait for this L1's GrantAck and the buffer is
  freed only by PutAck. An Upgrade from an L1 that the L2 no longer lists as a
  sharer is served as a GetM.
- Two snoops of one line never meet in the snoop engine, because the L2
  sends the second only after the answer to the first. This is a rule of
  the L2 side of the snoop channel, and the RTL engine has no rule of its
  own for a second snoop of a line. The model asserts the rule when a snoop
  enters the engine, and the bound checker of the L1 asserts it at the
  snoop port in every simulation.
- The RTL answers LEAVING to a lock of a line whose snoop waits in the
  engine, unless the lock is the SC of the thread whose LR hold covers the
  line. That SC is granted, so it can succeed and end the hold, and the
  snoop then waits for its write. An SC of the other thread, an SC looked up
  after the hold has ended, and every LR, store and AMO still get LEAVING.
  The model lets the drain and the SC lock such a line and the snoop then
  waits for the write, so it checks both orders. Its LR waits for the snoop
  only when no hold covers the line, so it also checks a repeated LR during
  the hold, which the RTL refuses.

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
- Two snoops overlap only on different lines, one from the peer on line 0
  and one from the outside core on line 1. The outside core never reads, so
  SnpShared comes only from the peer, and the peer never snoops line 1.
- The snoop engine takes a snoop as soon as the L2 sends it, so the snoop
  channel's back-pressure is not modelled.
- One data word per line, and a message moves in one step. The copy-out of
  eight words is two steps (first read, then done), which is enough to
  expose a write between them.
- The hold is one tick long, and ticks are not tied to other events.
- No MSHR merging of loads and stores beyond a store waiting for a line's
  open miss, no MSHR limit, and no reset.
- One writeback buffer, where the design has two. At the shipped size of
  two lines a fill never waits for the buffer. A line's PutAck always comes
  before a later fill of that line, so the buffer would have to hold a
  third line. The buffer wait needs three lines with one buffer (four for a
  held GetS), and two buffers need one line more, which is far past the
  five minutes. The buffer cases are therefore checked in separate runs at
  three and four lines without the peer cache (``PEER_CACHE`` false). With
  every fix true the three-line run passes in full, but the four-line run,
  the only size with a held GetS, did not finish.

Run
---

``make model`` builds and runs the model at the shipped size. The runs
below were made on the shared machine (8 cores) at a load average of 16 to
40, so their wall times are far above those of a quiet machine. The runs at
three and four lines set ``LINES``, one snoop slot per line, ``OUTSIDE_KEEPS``
true and ``PEER_CACHE`` false. The four-line run also has six response
slots, because four Data and a PutAck can wait at once.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``l1_mesi.m`` under ``make model``, every fix true, load about 20
     - 3,494,648
     - 18,872,288
     - 86 s
     - no error, liveness proved
   * - ``L2_TAKES_ALL`` false, shipped size
     - 3,468,024
     - 18,012,188
     - 127 s
     - no error, liveness proved
   * - ``L2_TAKES_ALL`` false, four lines
     - 25,579,149
     - 107,288,216
     - 182 s
     - deadlock, the counterexample above
   * - ``STALE_PUTM_AT_ONCE`` false, three lines
     - 2,716,373
     - 11,781,105
     - 46 s
     - deadlock, the counterexample above
   * - every fix true, three lines
     - 13,499,584
     - 66,497,784
     - 1,045 s
     - no error, liveness proved
   * - every fix true, four lines
     - 138.2 million
     - not printed
     - cut off at 1,380 s
     - no error in the search, liveness not proved
   * - ``GRANTACK_WITH_ACKS`` false, peer on both lines
     - 93,099
     - 332,787
     - 2 s
     - deadlock, the counterexample above
   * - the same with ``L2_TAKES_ALL`` true
     - 18.9 million
     - not printed
     - cut off at 300 s
     - no error in the search, liveness not proved
   * - ``GRANTACK_WITH_ACKS`` false, ``L2_TAKES_ALL`` true, shipped size
     - 3,000,472
     - 16,585,356
     - 100 s
     - no error, liveness proved
   * - ``MARK_LEAVING``, ``BOUNDED_HOLD`` and ``ACK_AFTER_INSTALL`` false,
       one at a time
     - 859, 12,817 and 866
     - 1,948, 39,148 and 1,809
     - under 1 s each
     - the counterexamples above
   * - ``ANSWER_IN_ORDER`` false
     - 7,098
     - 20,774
     - under 1 s
     - the counterexample above
