Known issues
============

Every failing test, missed target and missing feature is listed here with its reason.
The test flow still runs a listed test and reports it, but its failure does not fail
the run. A listed test that passes is reported so that its row can be removed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or item
     - Reason
   * - Top level not wired
     - ``lk_lsu`` instantiates only the reset synchronizer and the register block.
       The built units are tested on their own, so the block does not yet carry
       loads and stores, and no top-level test, measured target, formal proof,
       coverage figure or layout exists.
   * - Disambiguation and dependence prediction
     - ``lk_dis`` (filters, probe queue, violation decision) and ``lk_mdp`` (store
       sets) have no RTL. The pipe control and the LQ define the signals they
       expect from them in their unit notes.
   * - Store buffer release port
     - The release port from the SQ has one ready for both threads. A thread at
       its store buffer cap holds back the other thread's releases until one of
       its own entries drains, which costs the other thread throughput.
   * - Store buffer per-thread cap
     - The registered release ready counts every offer as two entries, so a
       thread reaches 12 entries only with a line-crossing store and otherwise
       stops at 11.
   * - Fence completion under line searches
     - A fence or acquire completion waits while its thread has any pending line
       search, not only the searches pending when it became ready. A steady
       stream of searches can delay it without bound.
   * - Filter removal bandwidth
     - The LQ hands the filter up to five removals a cycle (three commit pops and
       two flush-walk entries, up to 20 counter decrements). Commit removals
       cannot be throttled, so the filter must take all of them.
   * - Replay credits after a sibling becomes active
     - A thread that becomes active while its sibling runs alone gets no replay
       credit for 7 cycles. The throughput cost has not been measured.
   * - Replay entries above the sibling cap
     - A thread that holds more than 8 replay entries when its sibling becomes
       active keeps them until its loads finish, with no bound on how long the
       sibling waits for them.
   * - Multi-word drain event
     - A store buffer entry written over several cycles is one line event whose
       search stays pending until after its last word. The pipeline model drains
       one word per entry, so this rule is not model-checked.
   * - Timing margins
     - Unit synthesis estimates, run by hand outside the make targets with inputs
       taken at or near the clock edge, met 3.125 ns with a few picoseconds to
       spare for ``lk_lq``, ``lk_alloc``, ``lk_tlb`` and ``lk_sq``. The units
       have not been timed together, placed or routed.
   * - Mutant waivers
     - Both waivers of the mutant table are used (m02, m06), so every later
       survivor needs a test or an equivalence proof.
   * - Replay queue reference model
     - The ``rpl`` testbench model and the RTL follow one reading of the unit
       note, so that test is not independent of the design.
   * - L1 ownership requests and snoops
     - Store buffer ownership requests wait in a one-entry register and count
       against the MSHR quota, so one thread's stores can hold back the
       sibling's. The snoop engine and the fill installer each handle one line
       at a time. The throughput cost has not been measured.
   * - L1 replacement observed only by a directed test
     - The independent ``dc`` bench does not check the victim choice. The PLRU
       order is checked by the replacement phase of ``dc_smoke`` only.
   * - Split load arbitration
     - The upper half of a split load goes ahead of a woken replay, because the
       two halves must take consecutive slots of one pipe. The replay goes in the
       next slot, still ahead of core issue.
