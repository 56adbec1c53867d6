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
   * - Timing at 320 MHz
     - ``make synth`` of the whole block at the slow corner, with inputs
       arriving at 40 % of the period and outputs due at 60 %, misses the
       clock. On the latest RTL the synthesis path report gives worst slack
       -208.4 ps and total negative slack -147,785 ps (the layout estimate of
       the same netlist meets with 2 ps to spare). Nearly all of it is in the
       L1, from ``u_dc.u_svc.line_q`` into the writeback buffer's line and set
       and the line state, where synthesis left one register output driving
       64 loads without a buffer. The best whole-block figure so far,
       -149.7 ps and -6,688 ps, came from the RTL before the AGU add, store
       buffer release and TLB victim paths were shortened. That change took
       those paths from -88, -221 and -44 ps to -11, +389 and +247 ps, and
       equivalence runs found it logically unchanged.
       The path from ``reg_write`` into the register read data (about
       -50 ps) was the other one outside the L1. The LQ and the SQ now
       compare each op with the core flush and the violation apart, the
       line search takes its slot one-hot and its line from probe queue
       registers, and the LQ removal walk applies ``flt_walk_ready`` last.
       Before that, ``make synth`` put the flush kill 144 ps short into the
       LQ ordering list tails and 131 ps short into the SQ entries, the
       search slot 77 ps short into the line CAM results, and
       ``flt_walk_ready`` 47 ps short into the removal lanes. After it,
       ``make synth`` gives worst slack -14.1 ps and total negative slack
       -54.0 ps, with the L1 RTL unchanged. The only failing end points are
       the AGU's stage 2 VA registers behind the store and load address
       adds, and no LQ, SQ, probe queue, L1 or register end point fails. The
       nearest end points of these units are the SQ page number register
       behind the same add (+24.7 ps) and the replay credits (+55.9 ps).
       Three rounds of fixes have been made (allocation picks, TLB victim,
       SQ flush; replay credits, violation select, counters; filter mode,
       LQ park and wake, SQ allocation, AGU add, readies, release counts).
       Nothing is placed or routed.
   * - Replay queue reference model, split re-issues
     - The independent ``rpl_ref`` model counts a split load's re-issue as in
       flight for one more cycle, the rule the unit note gained when the cap
       failures were traced to it. That change was written by the unit's
       designer, so this one rule of the model is not independent.
   * - Store buffer write report for one line
     - A probe queue entry of a store buffer write stays until the store
       buffer reports the write complete on ``sb_lev_*``, and a report clears
       every such entry of that thread and line. Two writes of one thread to
       one line are taken to never overlap, because the drain takes a line's
       younger entry only after the older one has left. That has been
       reasoned, not checked.
   * - Mutant waivers
     - Both waivers of the mutant table are used (m02, m06), so every later
       survivor needs a test or an equivalence proof.
   * - L1 snoops and fill installs
     - The snoop engine and the fill installer each hold two lines. A fill
       install that must evict still waits while the probe queue has no room
       for its line event, as the event rule requires.
   * - Protocol model run time
     - ``make model`` allows each model five minutes. On the shared machine
       (load average 30 to 45 on 8 cores) ``lsu_pipe.m`` passed in 232 s,
       but ``l1_mesi.m``, with its snoop engine and outside core, was cut off
       in its liveness proof in both runs, after a search of 153 s and 169 s
       that found no error. Run without the limit beside the other model, it
       found no error and proved liveness in 770 s (274 s of CPU). Under the
       same load the model as it was before took 328 s, also past the limit.
       It has not been timed on a quiet machine since the extension.
   * - Split load arbitration
     - The upper half of a split load goes ahead of a woken replay, because the
       two halves must take consecutive slots of one pipe. The replay goes in the
       next slot, still ahead of core issue.
   * - ``top_isolation_s3``
     - With thread 1 running a stream of 75 % stores on L1 hits (``+STORE_SHARE=75``),
       thread 0 keeps 50.9 % of its solo throughput (2.945 and 1.498 loads and
       stores per cycle), against the 85 % that the isolation runs are held to.
       Thread 0's solo stream already completes 0.98 stores per cycle, and both
       threads together complete 1.0 store per cycle in the shared window, the
       limit of the one store-kind alloc lane and the one store-address pipe that
       they share. Every store of thread 1 is therefore taken from thread 0.
       Meeting the figure would need more store bandwidth or a priority between
       the threads, which the specification does not give.
   * - ``dir_snoop`` and a pending UPGRADE
     - The case sends a snoop while an UPGRADE of the line is outstanding, but
       the L2 model answered the UPGRADEs of the run with DATA, and the case
       does not check that the snoop met the UPGRADE in flight.
   * - Two snoops of one line in the snoop engine
     - The L2 serializes the snoops of each line, so two snoops of one line
       never reach the engine together and the rule that the younger one waits
       is exercised by no test or model.
   * - Random runs and a flush in a violation cycle
     - The core model of the random test drives no transfer and no core flush
       of a thread in the cycle of its own violation, so no listed
       ``top_random`` line makes a core flush and a violation of one thread
       meet, and only ``dir_flush_rules`` (with ``+VIOL_TRANSFERS=1``) does.
       After the LQ and the SQ took the two kills apart we ran 18 random seeds
       with ``+VIOL_TRANSFERS=1`` at the three sizes, and all passed. The
       testbench does not count how often the two met in those runs.
