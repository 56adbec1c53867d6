// Replay queue entries and their age matrix.
module lk_rpl_entries #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    ins_valid_s4,
    ins_thread_s4,
    ins_rob_s4,
    ins_lq_s4,
    ins_epoch_s4,
    ins_reason_s4,
    ins_event_s4,
    ins_va_s4,
    ins_size_s4,
    ins_signed_s4,
    ins_split_s4,

    rpl_park_valid,
    rpl_park_lq,
    rpl_park_epoch,
    rpl_park_reason,
    rpl_park_event,

    tlb_walk_done,
    dc_mshr_free,
    dc_mshr_count,
    sq_wake_std_valid,
    sq_wake_std_thread,
    sq_wake_std_rob,
    sq_wake_drain_valid,
    sq_wake_drain_thread,
    sq_wake_drain_rob,
    dis_probe_done,
    lq_epoch,

    kill_valid,
    kill_rob,
    core_kill,
    flush_rob,
    viol_kill,
    viol_rob,
    over_cap,

    load_mask,
    take_mask,

    entry_valid,
    entry_woken,
    entry_ready,
    entry_drop,
    entry_stale,
    entry_thread,
    entry_rob,
    entry_lq,
    entry_epoch,
    entry_reason,
    entry_va,
    entry_size,
    entry_signed,
    entry_split,
    older,
    ins_claim,
    ins_lost
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam N = LK_RPL_ENTRIES;
  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam IW = LK_LQ_IDX_W;
  localparam RW = LK_ROB_W;
  localparam CW = LK_RPL_IDX_W + 1;
  localparam PROBE_W = $clog2(LK_PROBE_QUEUE);

  input wire clk;
  input wire rst_n;

  input wire [P-1:0] ins_valid_s4;
  input wire [P*LK_TID_W-1:0] ins_thread_s4;
  input wire [P*RW-1:0] ins_rob_s4;
  input wire [P*IW-1:0] ins_lq_s4;
  input wire [P-1:0] ins_epoch_s4;
  input wire [P*LK_REASON_W-1:0] ins_reason_s4;
  input wire [P*RW-1:0] ins_event_s4;
  input wire [P*LK_VA_W-1:0] ins_va_s4;
  input wire [P*LK_SIZE_W-1:0] ins_size_s4;
  input wire [P-1:0] ins_signed_s4;
  input wire [P-1:0] ins_split_s4;

  output reg [P-1:0] rpl_park_valid;
  output wire [P*IW-1:0] rpl_park_lq;
  output wire [P-1:0] rpl_park_epoch;
  output wire [P*LK_REASON_W-1:0] rpl_park_reason;
  output wire [P*RW-1:0] rpl_park_event;

  input wire [T-1:0] tlb_walk_done;
  input wire [T-1:0] dc_mshr_free;
  input wire [T*LK_MSHR_IDX_W-1:0] dc_mshr_count;
  input wire sq_wake_std_valid;
  input wire [LK_TID_W-1:0] sq_wake_std_thread;
  input wire [RW-1:0] sq_wake_std_rob;
  input wire sq_wake_drain_valid;
  input wire [LK_TID_W-1:0] sq_wake_drain_thread;
  input wire [RW-1:0] sq_wake_drain_rob;
  input wire [LK_PROBE_QUEUE-1:0] dis_probe_done;
  input wire [LQ_ENTRIES-1:0] lq_epoch;

  input wire [T-1:0] kill_valid;
  input wire [T*RW-1:0] kill_rob;
  input wire [T-1:0] core_kill;
  input wire [RW-1:0] flush_rob;
  input wire [T-1:0] viol_kill;
  input wire [RW-1:0] viol_rob;
  input wire [T-1:0] over_cap;

  input wire [N-1:0] load_mask;
  input wire [N-1:0] take_mask;

  output reg [N-1:0] entry_valid;
  output reg [N-1:0] entry_woken;
  output wire [N-1:0] entry_ready;
  output reg [N-1:0] entry_drop;
  output reg [N-1:0] entry_stale;  // LQ entry in a new epoch
  output reg [N*LK_TID_W-1:0] entry_thread;
  output reg [N*RW-1:0] entry_rob;
  output reg [N*IW-1:0] entry_lq;
  output reg [N-1:0] entry_epoch;
  output reg [N*LK_REASON_W-1:0] entry_reason;
  output reg [N*LK_VA_W-1:0] entry_va;
  output reg [N*LK_SIZE_W-1:0] entry_size;
  output reg [N-1:0] entry_signed;
  output reg [N-1:0] entry_split;
  output reg [N*N-1:0] older;
  output reg [P-1:0] ins_claim;  // inserts unless killed this cycle
  output reg [P-1:0] ins_lost;

  reg [N-1:0] entry_issuing;
  reg [N*RW-1:0] entry_event;

  integer entry;
  integer other;
  integer pipe;
  integer thread;

  // REPLAY REASONS
  function is_wait;
    input [LK_REASON_W-1:0] reason;
    begin
      is_wait = (reason == LK_RPL_STDATA) || (reason == LK_RPL_PARTIAL) ||
          (reason == LK_RPL_ATOMIC);
    end
  endfunction

  // EVENTS OF THE TWO PREVIOUS CYCLES
  // An insert also matches those of the cycle before, because its stage 3 did not see them. A
  // split inserts from its upper half, two cycles after the stage 3 of its lower half, whose
  // reason wins, so it also matches those of the cycle before that.
  reg [T-1:0] walk_done_q;
  reg [T-1:0] mshr_free_q;
  reg std_valid_q;
  reg [LK_TID_W-1:0] std_thread_q;
  reg [RW-1:0] std_rob_q;
  reg drain_valid_q;
  reg [LK_TID_W-1:0] drain_thread_q;
  reg [RW-1:0] drain_rob_q;
  reg [LK_PROBE_QUEUE-1:0] probe_done_q;
  reg [T-1:0] walk_done_q2;
  reg [T-1:0] mshr_free_q2;
  reg std_valid_q2;
  reg [LK_TID_W-1:0] std_thread_q2;
  reg [RW-1:0] std_rob_q2;
  reg drain_valid_q2;
  reg [LK_TID_W-1:0] drain_thread_q2;
  reg [RW-1:0] drain_rob_q2;
  reg [LK_PROBE_QUEUE-1:0] probe_done_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done_q <= {T{1'b0}};
      mshr_free_q <= {T{1'b0}};
      std_valid_q <= 1'b0;
      std_thread_q <= {LK_TID_W{1'b0}};
      std_rob_q <= {RW{1'b0}};
      drain_valid_q <= 1'b0;
      drain_thread_q <= {LK_TID_W{1'b0}};
      drain_rob_q <= {RW{1'b0}};
      probe_done_q <= {LK_PROBE_QUEUE{1'b0}};
      walk_done_q2 <= {T{1'b0}};
      mshr_free_q2 <= {T{1'b0}};
      std_valid_q2 <= 1'b0;
      std_thread_q2 <= {LK_TID_W{1'b0}};
      std_rob_q2 <= {RW{1'b0}};
      drain_valid_q2 <= 1'b0;
      drain_thread_q2 <= {LK_TID_W{1'b0}};
      drain_rob_q2 <= {RW{1'b0}};
      probe_done_q2 <= {LK_PROBE_QUEUE{1'b0}};
    end else begin
      walk_done_q <= tlb_walk_done;
      mshr_free_q <= dc_mshr_free;
      std_valid_q <= sq_wake_std_valid;
      std_thread_q <= sq_wake_std_thread;
      std_rob_q <= sq_wake_std_rob;
      drain_valid_q <= sq_wake_drain_valid;
      drain_thread_q <= sq_wake_drain_thread;
      drain_rob_q <= sq_wake_drain_rob;
      probe_done_q <= dis_probe_done;
      walk_done_q2 <= walk_done_q;
      mshr_free_q2 <= mshr_free_q;
      std_valid_q2 <= std_valid_q;
      std_thread_q2 <= std_thread_q;
      std_rob_q2 <= std_rob_q;
      drain_valid_q2 <= drain_valid_q;
      drain_thread_q2 <= drain_thread_q;
      drain_rob_q2 <= drain_rob_q;
      probe_done_q2 <= probe_done_q;
    end
  end

  reg [T-1:0] mshr_none;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      mshr_none[thread] = (dc_mshr_count[thread*LK_MSHR_IDX_W+:LK_MSHR_IDX_W] == 0);
    end
  end

  // event match of one wait
  function event_hit;
    input [LK_TID_W-1:0] thread_id;
    input [LK_REASON_W-1:0] reason;
    input [RW-1:0] event_id;
    input [T-1:0] walk_done;
    input data_valid;
    input [LK_TID_W-1:0] data_thread;
    input [RW-1:0] data_rob;
    input drain_valid;
    input [LK_TID_W-1:0] drain_thread;
    input [RW-1:0] drain_rob;
    input [LK_PROBE_QUEUE-1:0] probe_done;
    begin
      case (reason)
        LK_RPL_BANK: event_hit = 1'b1;
        LK_RPL_TLB: event_hit = walk_done[thread_id];
        LK_RPL_STDATA:
        event_hit = data_valid && (data_thread == thread_id) && (data_rob == event_id);
        LK_RPL_PARTIAL, LK_RPL_ATOMIC:
        event_hit = drain_valid && (drain_thread == thread_id) &&
            lk_rob_at_or_after(drain_rob, event_id);
        LK_RPL_PROBE: event_hit = probe_done[event_id[PROBE_W-1:0]];
        default: event_hit = 1'b0;
      endcase
    end
  endfunction

  // KILL AND EPOCH
  // epoch vector padded to a power of two
  localparam EPOCH_SPAN = 1 << IW;

  reg [EPOCH_SPAN-1:0] epoch_span;
  reg [  LK_TID_W-1:0] owner;

  always @(*) begin
    epoch_span = {EPOCH_SPAN{1'b0}};
    epoch_span[LQ_ENTRIES-1:0] = lq_epoch;
  end

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      owner = entry_thread[entry*LK_TID_W+:LK_TID_W];
      entry_stale[entry] = entry_valid[entry] &&
          (epoch_span[entry_lq[entry*IW+:IW]] != entry_epoch[entry]);
      entry_drop[entry] = entry_stale[entry] || (entry_valid[entry] && kill_valid[owner] &&
          lk_rob_at_or_after(entry_rob[entry*RW+:RW], kill_rob[owner*RW+:RW]));
    end
  end

  assign entry_ready = entry_valid & entry_woken & ~entry_issuing;

  // WAIT COUNTS
  // The waits held at the start of the cycle and those claimed in it are
  // registered as two thresholds for the next cycle. An entry that leaves or
  // is dropped counts one cycle more, which can only park a wait that would
  // have found room.
  reg [T*CW-1:0] wait_count;
  reg [T-1:0] waits_full_q;  // four or more
  reg [T-1:0] waits_near_q;  // three or more

  always @(*) begin
    wait_count = {T * CW{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (entry_valid[entry] && is_wait(entry_reason[entry*LK_REASON_W+:LK_REASON_W])) begin
        if (entry_thread[entry*LK_TID_W]) wait_count[CW+:CW] = wait_count[CW+:CW] + 1'b1;
        else wait_count[0+:CW] = wait_count[0+:CW] + 1'b1;
      end
    end
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (ins_claim[pipe] && is_wait(ins_reason_s4[pipe*LK_REASON_W+:LK_REASON_W])) begin
        if (ins_thread_s4[pipe*LK_TID_W]) wait_count[CW+:CW] = wait_count[CW+:CW] + 1'b1;
        else wait_count[0+:CW] = wait_count[0+:CW] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waits_full_q <= {T{1'b0}};
      waits_near_q <= {T{1'b0}};
    end else begin
      for (thread = 0; thread < T; thread = thread + 1) begin
        waits_full_q[thread] <= (wait_count[thread*CW+:CW] >= LK_RPL_WAIT_MAX);
        waits_near_q[thread] <= (wait_count[thread*CW+:CW] >= LK_RPL_WAIT_MAX - 1);
      end
    end
  end

  // CLAIMS
  // The insert decision ignores the kill of the cycle, which only clears the
  // valid bit of the entry written. A killed load still counts in the wait cap
  // and takes its free entry, to keep the kill out of the entry writes, the age
  // matrix and the credits.
  reg earlier_wait;
  reg [LK_TID_W-1:0] claim_thread;
  reg [LK_REASON_W-1:0] claim_reason;

  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      claim_thread = ins_thread_s4[pipe*LK_TID_W+:LK_TID_W];
      claim_reason = ins_reason_s4[pipe*LK_REASON_W+:LK_REASON_W];
      earlier_wait = 1'b0;
      for (other = 0; other < pipe; other = other + 1) begin
        if (ins_claim[other] && (ins_thread_s4[other*LK_TID_W+:LK_TID_W] == claim_thread) && is_wait(
                ins_reason_s4[other*LK_REASON_W+:LK_REASON_W]
            ))
          earlier_wait = 1'b1;
      end
      // A thread above its cap parks every wait, so that the sibling never
      // waits on the core for the thread's excess entries.
      ins_claim[pipe] = ins_valid_s4[pipe] && (claim_reason != LK_RPL_MISS) &&
          !(is_wait(claim_reason) &&
            (waits_full_q[claim_thread] || (waits_near_q[claim_thread] && earlier_wait) ||
             over_cap[claim_thread]));
    end
  end

  // KILL, PARK AND WAKE AT INSERT
  reg [P-1:0] ins_killed;
  reg [P-1:0] ins_take;
  reg [P-1:0] ins_woken;
  reg [LK_TID_W-1:0] thread_in;
  reg [RW-1:0] rob_in;
  reg [LK_REASON_W-1:0] reason_in;
  reg [RW-1:0] event_in;
  reg split_in;

  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      thread_in = ins_thread_s4[pipe*LK_TID_W+:LK_TID_W];
      rob_in = ins_rob_s4[pipe*RW+:RW];
      reason_in = ins_reason_s4[pipe*LK_REASON_W+:LK_REASON_W];
      event_in = ins_event_s4[pipe*RW+:RW];
      split_in = ins_split_s4[pipe];

      // Both kill ids are compared, to keep the merge of the flush controller off the park outputs.
      ins_killed[pipe] =
          lk_rob_killed(rob_in, core_kill[thread_in], flush_rob, viol_kill[thread_in], viol_rob);
      rpl_park_valid[pipe] = ins_valid_s4[pipe] && !ins_killed[pipe] && !ins_claim[pipe];
      ins_take[pipe] = ins_claim[pipe] && !ins_killed[pipe];

      if (reason_in == LK_RPL_MSHR)
        ins_woken[pipe] = dc_mshr_free[thread_in] || mshr_free_q[thread_in] ||
            (split_in && mshr_free_q2[thread_in]) || mshr_none[thread_in];
      else
        ins_woken[pipe] = event_hit(
          thread_in,
          reason_in,
          event_in,
          tlb_walk_done,
          sq_wake_std_valid,
          sq_wake_std_thread,
          sq_wake_std_rob,
          sq_wake_drain_valid,
          sq_wake_drain_thread,
          sq_wake_drain_rob,
          dis_probe_done
        ) || event_hit(
          thread_in,
          reason_in,
          event_in,
          walk_done_q,
          std_valid_q,
          std_thread_q,
          std_rob_q,
          drain_valid_q,
          drain_thread_q,
          drain_rob_q,
          probe_done_q
        ) || (split_in && event_hit(
          thread_in,
          reason_in,
          event_in,
          walk_done_q2,
          std_valid_q2,
          std_thread_q2,
          std_rob_q2,
          drain_valid_q2,
          drain_thread_q2,
          drain_rob_q2,
          probe_done_q2
        ));
    end
  end

  assign rpl_park_lq = ins_lq_s4;
  assign rpl_park_epoch = ins_epoch_s4;
  assign rpl_park_reason = ins_reason_s4;
  assign rpl_park_event = ins_event_s4;

  // FREE SLOTS
  // Pipe 0 takes the lowest free entry, pipe 1 the next one, or the lowest
  // when pipe 0 claims none.
  reg [N-1:0] first_free;
  reg [N-1:0] second_free;
  reg found_first;
  reg found_second;
  reg [P*N-1:0] slot_hot;

  always @(*) begin
    first_free   = {N{1'b0}};
    second_free  = {N{1'b0}};
    found_first  = 1'b0;
    found_second = 1'b0;
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (!entry_valid[entry]) begin
        if (!found_first) begin
          first_free[entry] = 1'b1;
          found_first = 1'b1;
        end else if (!found_second) begin
          second_free[entry] = 1'b1;
          found_second = 1'b1;
        end
      end
    end

    slot_hot[0*N+:N] = ins_claim[0] ? first_free : {N{1'b0}};
    slot_hot[1*N+:N] = !ins_claim[1] ? {N{1'b0}} : ins_claim[0] ? second_free : first_free;
    ins_lost[0] = ins_claim[0] && !found_first;
    ins_lost[1] = ins_claim[1] && (ins_claim[0] ? !found_second : !found_first);
  end

  // MSHR WAKE
  // oldest waiter of the freeing thread
  reg  [N-1:0] mshr_waiting;
  wire [N-1:0] mshr_oldest;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      mshr_waiting[entry] = entry_valid[entry] && !entry_woken[entry] &&
          (entry_reason[entry*LK_REASON_W+:LK_REASON_W] == LK_RPL_MSHR);
    end
  end

  wire [LK_RPL_IDX_W-1:0] mshr_index_unused;
  wire mshr_any_unused;

  lk_age_oldest #(
      .ENTRIES(N),
      .INDEX_W(LK_RPL_IDX_W),
      .ENCODE (0)
  ) u_mshr_oldest (
      .candidates  (mshr_waiting),
      .older       (older),
      .oldest_hot  (mshr_oldest),
      .oldest_index(mshr_index_unused),
      .any         (mshr_any_unused)
  );

  reg [N-1:0] wake;
  reg [LK_TID_W-1:0] thread_of;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      thread_of = entry_thread[entry*LK_TID_W+:LK_TID_W];
      if (entry_reason[entry*LK_REASON_W+:LK_REASON_W] == LK_RPL_MSHR)
        wake[entry] = (mshr_oldest[entry] && dc_mshr_free[thread_of]) || mshr_none[thread_of];
      // Waits of a thread above its cap wake early and park on their next pass.
      else if (is_wait(entry_reason[entry*LK_REASON_W+:LK_REASON_W]) && over_cap[thread_of])
        wake[entry] = 1'b1;
      else
        wake[entry] = event_hit(
          thread_of,
          entry_reason[entry*LK_REASON_W+:LK_REASON_W],
          entry_event[entry*RW+:RW],
          tlb_walk_done,
          sq_wake_std_valid,
          sq_wake_std_thread,
          sq_wake_std_rob,
          sq_wake_drain_valid,
          sq_wake_drain_thread,
          sq_wake_drain_rob,
          dis_probe_done
        );
    end
  end

  // NEXT STATE
  reg [N-1:0] ins_hot_any;
  reg [N-1:0] ins_live;
  reg [N-1:0] next_valid;
  reg [N*LK_TID_W-1:0] next_thread;

  always @(*) begin
    ins_hot_any = {N{1'b0}};
    ins_live = {N{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      ins_hot_any = ins_hot_any | slot_hot[pipe*N+:N];
      if (ins_take[pipe]) ins_live = ins_live | slot_hot[pipe*N+:N];
    end
    next_valid = (entry_valid & ~entry_drop & ~take_mask) | ins_live;
    for (entry = 0; entry < N; entry = entry + 1) begin
      next_thread[entry*LK_TID_W+:LK_TID_W] = entry_thread[entry*LK_TID_W+:LK_TID_W];
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (slot_hot[pipe*N+entry])
          next_thread[entry*LK_TID_W+:LK_TID_W] = ins_thread_s4[pipe*LK_TID_W+:LK_TID_W];
      end
    end
  end

  // AGE MATRIX UPDATE
  // Every insert is compared with every held entry and with the other insert
  // before the free-slot pick is known, and the pick only steers the results.
  reg [P*N-1:0] held_older;  // held entry is older than the insert
  reg [P*N-1:0] insert_older;  // insert is older than the held entry
  reg [P*P-1:0] pair_older;  // insert of the first pipe is older than that of the second
  reg [N*N-1:0] older_d;
  reg [LK_TID_W-1:0] thread_a;
  reg [LK_TID_W-1:0] thread_b;
  integer first;

  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      thread_a = ins_thread_s4[pipe*LK_TID_W+:LK_TID_W];
      for (entry = 0; entry < N; entry = entry + 1) begin
        thread_b = entry_thread[entry*LK_TID_W+:LK_TID_W];
        held_older[pipe*N+entry] = (thread_a == thread_b) &&
            lk_rob_older(entry_rob[entry*RW+:RW], ins_rob_s4[pipe*RW+:RW]);
        insert_older[pipe*N+entry] = (thread_a == thread_b) &&
            lk_rob_older(ins_rob_s4[pipe*RW+:RW], entry_rob[entry*RW+:RW]);
      end
      for (first = 0; first < P; first = first + 1) begin
        pair_older[first*P+pipe] = (ins_thread_s4[first*LK_TID_W+:LK_TID_W] == thread_a) &&
            lk_rob_older(ins_rob_s4[first*RW+:RW], ins_rob_s4[pipe*RW+:RW]);
      end
    end
  end

  // row i marks the entries older than i
  always @(*) begin
    older_d = older;
    for (entry = 0; entry < N; entry = entry + 1) begin
      for (other = 0; other < N; other = other + 1) begin
        for (pipe = 0; pipe < P; pipe = pipe + 1) begin
          if (slot_hot[pipe*N+other]) older_d[entry*N+other] = insert_older[pipe*N+entry];
        end
        for (pipe = 0; pipe < P; pipe = pipe + 1) begin
          if (slot_hot[pipe*N+entry]) older_d[entry*N+other] = held_older[pipe*N+other];
        end
        for (pipe = 0; pipe < P; pipe = pipe + 1) begin
          for (first = 0; first < P; first = first + 1) begin
            if (slot_hot[pipe*N+entry] && slot_hot[first*N+other])
              older_d[entry*N+other] = (entry != other) && pair_older[first*P+pipe];
          end
        end
      end
    end
  end

  // ENTRY REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {N{1'b0}};
      entry_woken <= {N{1'b0}};
      entry_issuing <= {N{1'b0}};
      entry_thread <= {N * LK_TID_W{1'b0}};
      entry_rob <= {N * RW{1'b0}};
      entry_lq <= {N * IW{1'b0}};
      entry_epoch <= {N{1'b0}};
      entry_reason <= {N * LK_REASON_W{1'b0}};
      entry_event <= {N * RW{1'b0}};
      older <= {N * N{1'b0}};
    end else begin
      entry_valid <= next_valid;
      entry_thread <= next_thread;
      older <= older_d;
      for (entry = 0; entry < N; entry = entry + 1) begin
        entry_woken[entry]   <= entry_woken[entry] || wake[entry];
        entry_issuing[entry] <= entry_issuing[entry] || load_mask[entry];
        for (pipe = 0; pipe < P; pipe = pipe + 1) begin
          if (slot_hot[pipe*N+entry]) begin
            entry_woken[entry] <= ins_woken[pipe];
            entry_issuing[entry] <= 1'b0;
            entry_rob[entry*RW+:RW] <= ins_rob_s4[pipe*RW+:RW];
            entry_lq[entry*IW+:IW] <= ins_lq_s4[pipe*IW+:IW];
            entry_epoch[entry] <= ins_epoch_s4[pipe];
            entry_reason[entry*LK_REASON_W+:LK_REASON_W] <= ins_reason_s4[pipe*LK_REASON_W+:LK_REASON_W];
            entry_event[entry*RW+:RW] <= ins_event_s4[pipe*RW+:RW];
          end
        end
      end
    end
  end

  // ACCESS FIELDS
  always @(posedge clk) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (slot_hot[pipe*N+entry]) begin
          entry_va[entry*LK_VA_W+:LK_VA_W] <= ins_va_s4[pipe*LK_VA_W+:LK_VA_W];
          entry_size[entry*LK_SIZE_W+:LK_SIZE_W] <= ins_size_s4[pipe*LK_SIZE_W+:LK_SIZE_W];
          entry_signed[entry] <= ins_signed_s4[pipe];
          entry_split[entry] <= ins_split_s4[pipe];
        end
      end
    end
  end

endmodule
