// Load queue entry storage and per-entry state updates.
module lk_lq_entries #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    alloc_we,
    alloc_index,
    alloc_kill,
    alloc_slot,
    alloc_thread,
    alloc_kind,
    alloc_aq,
    alloc_rob,
    alloc_pc,
    alloc_sq_we,

    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,
    ord_valid,
    ord_thread,
    ord_rob,

    kill_mask,
    pop_mask,
    walk_mask,
    take_mask,

    s2_valid,
    s2_lq,
    s2_epoch,
    s2_half,
    s2_word,
    s2_mask,
    s2_va,
    s2_size,
    s2_signed,
    s2_split,

    s3_flt_valid,
    s3_flt_lq,
    s3_flt_epoch,
    s3_flt_half,
    s3_flt_idx,

    s4_valid,
    s4_lq,
    s4_epoch,
    s4_half,
    s4_exec,
    s4_fwd_sq,
    s4_fwd_rob,
    s4_fwd_sb,

    park_valid,
    park_lq,
    park_epoch,
    park_reason,
    park_event,

    wake_std_valid,
    wake_std_thread,
    wake_std_rob,
    wake_drain_valid,
    wake_drain_thread,
    wake_drain_rob,
    wake_fill_valid,
    wake_fill_mshr,

    entry_live,
    entry_removing,
    entry_thread,
    entry_epoch,
    entry_ordered,
    entry_split,
    entry_parked,
    entry_woken,
    entry_exec,
    entry_addressed,
    entry_fwd_sq,
    entry_fwd_sb,
    entry_flt_ins,
    entry_rob,
    entry_pc,
    entry_slot,
    entry_va,
    entry_size,
    entry_signed,
    entry_word,
    entry_mask,
    entry_fwd_rob,
    entry_flt_idx
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam SLOT_W = $clog2(LK_LQ_CAP + 1);
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam FIW = LK_FLT_IDX_W;
  localparam EVENT_W = LK_ROB_W;
  localparam L = LK_ALLOC_LANES;
  localparam P = LK_LD_PIPES;

  input wire clk;
  input wire rst_n;

  input wire [L-1:0] alloc_we;
  input wire [L*IW-1:0] alloc_index;
  input wire [L-1:0] alloc_kill;
  input wire [L*SLOT_W-1:0] alloc_slot;
  input wire [L*LK_TID_W-1:0] alloc_thread;
  input wire [L*LK_KIND_W-1:0] alloc_kind;
  input wire [L-1:0] alloc_aq;
  input wire [L*LK_ROB_W-1:0] alloc_rob;
  input wire [L*LK_PC_W-1:0] alloc_pc;
  input wire [L-1:0] alloc_sq_we;

  input wire [LK_THREADS-1:0] kill_valid;  // core flush per thread
  input wire [LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;  // violation per thread
  input wire [LK_ROB_W-1:0] viol_rob;
  input wire ord_valid;
  input wire [LK_TID_W-1:0] ord_thread;
  input wire [LK_ROB_W-1:0] ord_rob;

  input wire [N-1:0] kill_mask;
  input wire [N-1:0] pop_mask;
  input wire [N-1:0] walk_mask;
  input wire [N-1:0] take_mask;

  input wire [P-1:0] s2_valid;
  input wire [P*IW-1:0] s2_lq;
  input wire [P-1:0] s2_epoch;
  input wire [P-1:0] s2_half;
  input wire [P*WORD_W-1:0] s2_word;
  input wire [P*LK_WORD_BYTES-1:0] s2_mask;
  input wire [P*LK_VA_W-1:0] s2_va;
  input wire [P*LK_SIZE_W-1:0] s2_size;
  input wire [P-1:0] s2_signed;
  input wire [P-1:0] s2_split;

  input wire [P-1:0] s3_flt_valid;
  input wire [P*IW-1:0] s3_flt_lq;
  input wire [P-1:0] s3_flt_epoch;
  input wire [P-1:0] s3_flt_half;
  input wire [P*LK_FLT_HASHES*FIW-1:0] s3_flt_idx;

  input wire [P-1:0] s4_valid;
  input wire [P*IW-1:0] s4_lq;
  input wire [P-1:0] s4_epoch;
  input wire [P-1:0] s4_half;
  input wire [P-1:0] s4_exec;
  input wire [P-1:0] s4_fwd_sq;
  input wire [P*LK_ROB_W-1:0] s4_fwd_rob;
  input wire [P-1:0] s4_fwd_sb;

  input wire [P-1:0] park_valid;
  input wire [P*IW-1:0] park_lq;
  input wire [P-1:0] park_epoch;
  input wire [P*LK_REASON_W-1:0] park_reason;
  input wire [P*EVENT_W-1:0] park_event;

  input wire wake_std_valid;
  input wire [LK_TID_W-1:0] wake_std_thread;
  input wire [LK_ROB_W-1:0] wake_std_rob;
  input wire wake_drain_valid;
  input wire [LK_TID_W-1:0] wake_drain_thread;
  input wire [LK_ROB_W-1:0] wake_drain_rob;
  input wire wake_fill_valid;
  input wire [LK_MSHR_IDX_W-1:0] wake_fill_mshr;

  output wire [N-1:0] entry_live;
  output wire [N-1:0] entry_removing;
  output wire [N-1:0] entry_thread;
  output wire [N-1:0] entry_epoch;
  output wire [N-1:0] entry_ordered;  // after this cycle's completion
  output wire [N-1:0] entry_split;
  output wire [N-1:0] entry_parked;
  output wire [N-1:0] entry_woken;
  output wire [2*N-1:0] entry_exec;  // half 1 above half 0
  output wire [2*N-1:0] entry_addressed;
  output wire [2*N-1:0] entry_fwd_sq;
  output wire [2*N-1:0] entry_fwd_sb;
  output wire [2*N-1:0] entry_flt_ins;
  output wire [N*LK_ROB_W-1:0] entry_rob;
  output wire [N*LK_PC_W-1:0] entry_pc;
  output wire [N*SLOT_W-1:0] entry_slot;
  output wire [N*LK_VA_W-1:0] entry_va;
  output wire [N*LK_SIZE_W-1:0] entry_size;
  output wire [N-1:0] entry_signed;
  output wire [2*N*WORD_W-1:0] entry_word;
  output wire [2*N*LK_WORD_BYTES-1:0] entry_mask;
  output wire [2*N*LK_ROB_W-1:0] entry_fwd_rob;
  output wire [2*N*LK_FLT_HASHES*FIW-1:0] entry_flt_idx;

  // ORDERING LISTS
  // Each thread lists the ROB ids of its incomplete fences and acquires in program order. They
  // complete in that order, so a load is ordered exactly while its thread's list head is older
  // than the load. The SQ takes one store-kind op per cycle, so one lane at most pushes.
  localparam ORDER_SLOTS = LK_SQ_CAP + 1;
  localparam ORDER_IW = $clog2(ORDER_SLOTS);
  localparam ORDER_CW = $clog2(ORDER_SLOTS + 1);
  localparam ORDER_LAST_SLOT = ORDER_SLOTS - 1;
  localparam [ORDER_IW-1:0] ORDER_LAST = ORDER_LAST_SLOT[ORDER_IW-1:0];

  reg [L-1:0] lane_orders;
  reg [LK_THREADS-1:0] order_push;
  reg [LK_THREADS*LK_ROB_W-1:0] order_push_rob;
  reg [LK_KIND_W-1:0] order_kind;
  integer push_lane;
  integer push_thread;

  always @(*) begin
    order_push = {LK_THREADS{1'b0}};
    order_push_rob = {LK_THREADS * LK_ROB_W{1'b0}};
    for (push_lane = 0; push_lane < L; push_lane = push_lane + 1) begin
      order_kind = alloc_kind[push_lane*LK_KIND_W+:LK_KIND_W];
      lane_orders[push_lane] = alloc_sq_we[push_lane] && (order_kind == LK_KIND_FENCE ||
          (alloc_aq[push_lane] && (order_kind == LK_KIND_LR || order_kind == LK_KIND_SC ||
                                   order_kind == LK_KIND_AMO)));
      for (push_thread = 0; push_thread < LK_THREADS; push_thread = push_thread + 1) begin
        if (lane_orders[push_lane] &&
            alloc_thread[push_lane*LK_TID_W+:LK_TID_W] == push_thread[LK_TID_W-1:0] &&
            !lk_rob_killed(
                alloc_rob[push_lane*LK_ROB_W+:LK_ROB_W],
                kill_valid[push_thread],
                kill_rob,
                viol_kill[push_thread],
                viol_rob
            )) begin
          order_push[push_thread] = 1'b1;
          order_push_rob[push_thread*LK_ROB_W+:LK_ROB_W] = alloc_rob[push_lane*LK_ROB_W+:LK_ROB_W];
        end
      end
    end
  end

  wire [LK_THREADS-1:0] order_pop;
  wire [LK_THREADS-1:0] order_left;  // the list still holds an op after this cycle's completion
  wire [LK_THREADS-1:0] order_next_valid;
  wire [LK_THREADS*LK_ROB_W-1:0] order_next_rob;

  genvar order_thread;
  generate
    for (
        order_thread = 0; order_thread < LK_THREADS; order_thread = order_thread + 1
    ) begin : g_order
      localparam [LK_TID_W-1:0] THREAD = order_thread;

      reg [LK_ROB_W-1:0] op_rob_q[0:ORDER_SLOTS-1];
      reg [ORDER_IW-1:0] head_q;
      reg [ORDER_IW-1:0] tail_q;
      reg [ORDER_CW-1:0] count_q;

      wire [ORDER_IW-1:0] second = (head_q == ORDER_LAST) ? {ORDER_IW{1'b0}} :
          head_q + {{(ORDER_IW - 1) {1'b0}}, 1'b1};
      wire [ORDER_IW-1:0] tail_step = (tail_q == ORDER_LAST) ? {ORDER_IW{1'b0}} :
          tail_q + {{(ORDER_IW - 1) {1'b0}}, 1'b1};

      // The slots are read and written by decode, so no pointer value can leave the list.
      reg [LK_ROB_W-1:0] head_rob;
      reg [LK_ROB_W-1:0] next_rob;
      integer read_slot;

      always @(*) begin
        head_rob = {LK_ROB_W{1'b0}};
        next_rob = {LK_ROB_W{1'b0}};
        for (read_slot = 0; read_slot < ORDER_SLOTS; read_slot = read_slot + 1) begin
          if (head_q == read_slot[ORDER_IW-1:0]) head_rob = op_rob_q[read_slot];
          if (second == read_slot[ORDER_IW-1:0]) next_rob = op_rob_q[read_slot];
        end
      end

      wire pop = ord_valid && ord_thread == THREAD && count_q != {ORDER_CW{1'b0}} &&
          ord_rob == head_rob;

      // Kill
      // The killed ops are the youngest, so the tail moves back to the oldest of them.
      reg [ORDER_SLOTS-1:0] slot_killed;
      reg [ORDER_SLOTS*ORDER_CW-1:0] slot_offset;
      // The carry of the slot offset is dropped after the wrap.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [ORDER_CW:0] wrapped;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [ORDER_IW-1:0] cut_slot;
      reg [ORDER_CW-1:0] cut_count;  // ops left after the cut and this cycle's pop
      reg cut;
      integer slot;

      always @(*) begin
        for (slot = 0; slot < ORDER_SLOTS; slot = slot + 1) begin
          wrapped = {1'b0, slot[ORDER_CW-1:0]} + ORDER_SLOTS[ORDER_CW:0] -
              {{(ORDER_CW + 1 - ORDER_IW) {1'b0}}, head_q};
          if (slot[ORDER_IW-1:0] >= head_q)
            wrapped = {1'b0, slot[ORDER_CW-1:0]} - {{(ORDER_CW + 1 - ORDER_IW) {1'b0}}, head_q};
          slot_offset[slot*ORDER_CW+:ORDER_CW] = wrapped[ORDER_CW-1:0];
          slot_killed[slot] = wrapped[ORDER_CW-1:0] < count_q &&
              lk_rob_killed(op_rob_q[slot], kill_valid[order_thread], kill_rob,
                            viol_kill[order_thread], viol_rob);
        end
        // The pop is taken off every slot's offset before the kill picks one, so no subtract
        // follows the kill.
        cut = 1'b0;
        cut_slot = {ORDER_IW{1'b0}};
        cut_count = {ORDER_CW{1'b0}};
        for (slot = 0; slot < ORDER_SLOTS; slot = slot + 1) begin
          if (slot_killed[slot] && (slot[ORDER_IW-1:0] == head_q ||
                                    !slot_killed[(slot == 0) ? ORDER_SLOTS - 1 : slot - 1])) begin
            cut = 1'b1;
            cut_slot = cut_slot | slot[ORDER_IW-1:0];
            cut_count = cut_count | (slot_offset[slot*ORDER_CW+:ORDER_CW] -
                {{(ORDER_CW - 1) {1'b0}}, pop});
          end
        end
      end

      // Pointers
      // A completed op is never killed, so a pop and a kill can meet without overlapping.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q  <= {ORDER_IW{1'b0}};
          tail_q  <= {ORDER_IW{1'b0}};
          count_q <= {ORDER_CW{1'b0}};
        end else begin
          if (pop) head_q <= second;
          if (cut) begin
            tail_q  <= cut_slot;
            count_q <= cut_count;
          end else begin
            if (order_push[order_thread]) tail_q <= tail_step;
            count_q <= count_q + {{(ORDER_CW - 1) {1'b0}}, order_push[order_thread]} -
                {{(ORDER_CW - 1) {1'b0}}, pop};
          end
        end
      end

      integer write_slot;

      always @(posedge clk) begin
        for (write_slot = 0; write_slot < ORDER_SLOTS; write_slot = write_slot + 1)
        if (order_push[order_thread] && tail_q == write_slot[ORDER_IW-1:0])
          op_rob_q[write_slot] <= order_push_rob[order_thread*LK_ROB_W+:LK_ROB_W];
      end

      assign order_pop[order_thread] = pop;
      assign order_left[order_thread] = pop ? count_q > {{(ORDER_CW - 1) {1'b0}}, 1'b1} :
          count_q != {ORDER_CW{1'b0}};
      assign order_next_valid[order_thread] = count_q > {{(ORDER_CW - 1) {1'b0}}, 1'b1};
      assign order_next_rob[order_thread*LK_ROB_W+:LK_ROB_W] = next_rob;
    end
  endgenerate

  // ORDERING AT ALLOCATION
  // Every listed op is older than a new load. An earlier lane of the same cycle may add one.
  reg [L-1:0] lane_ordered;
  reg [LK_THREADS-1:0] fence_seen;
  integer lane;

  always @(*) begin
    fence_seen = order_left;
    for (lane = 0; lane < L; lane = lane + 1) begin
      lane_ordered[lane] = fence_seen[alloc_thread[lane*LK_TID_W+:LK_TID_W]];
      if (lane_orders[lane]) fence_seen[alloc_thread[lane*LK_TID_W+:LK_TID_W]] = 1'b1;
    end
  end

  // EVENTS OF THE LAST TWO CYCLES
  reg wake_std_valid_q;
  reg [LK_TID_W-1:0] wake_std_thread_q;
  reg [LK_ROB_W-1:0] wake_std_rob_q;
  reg wake_drain_valid_q;
  reg [LK_TID_W-1:0] wake_drain_thread_q;
  reg [LK_ROB_W-1:0] wake_drain_rob_q;
  reg wake_fill_valid_q;
  reg [LK_MSHR_IDX_W-1:0] wake_fill_mshr_q;
  reg wake_std_valid_q2;
  reg [LK_TID_W-1:0] wake_std_thread_q2;
  reg [LK_ROB_W-1:0] wake_std_rob_q2;
  reg wake_drain_valid_q2;
  reg [LK_TID_W-1:0] wake_drain_thread_q2;
  reg [LK_ROB_W-1:0] wake_drain_rob_q2;
  reg wake_fill_valid_q2;
  reg [LK_MSHR_IDX_W-1:0] wake_fill_mshr_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_std_valid_q    <= 1'b0;
      wake_drain_valid_q  <= 1'b0;
      wake_fill_valid_q   <= 1'b0;
      wake_std_valid_q2   <= 1'b0;
      wake_drain_valid_q2 <= 1'b0;
      wake_fill_valid_q2  <= 1'b0;
    end else begin
      wake_std_valid_q    <= wake_std_valid;
      wake_drain_valid_q  <= wake_drain_valid;
      wake_fill_valid_q   <= wake_fill_valid;
      wake_std_valid_q2   <= wake_std_valid_q;
      wake_drain_valid_q2 <= wake_drain_valid_q;
      wake_fill_valid_q2  <= wake_fill_valid_q;
    end
  end

  always @(posedge clk) begin
    wake_std_thread_q    <= wake_std_thread;
    wake_std_rob_q       <= wake_std_rob;
    wake_drain_thread_q  <= wake_drain_thread;
    wake_drain_rob_q     <= wake_drain_rob;
    wake_fill_mshr_q     <= wake_fill_mshr;
    wake_std_thread_q2   <= wake_std_thread_q;
    wake_std_rob_q2      <= wake_std_rob_q;
    wake_drain_thread_q2 <= wake_drain_thread_q;
    wake_drain_rob_q2    <= wake_drain_rob_q;
    wake_fill_mshr_q2    <= wake_fill_mshr_q;
  end

  function wakes;
    input [LK_REASON_W-1:0] reason;
    input [EVENT_W-1:0] event_id;
    input thread;
    input data_valid;
    input data_thread;
    input [LK_ROB_W-1:0] data_rob;
    input drain_valid;
    input drain_thread;
    input [LK_ROB_W-1:0] drain_rob;
    input fill_valid;
    input [LK_MSHR_IDX_W-1:0] fill_mshr;
    begin
      wakes = (data_valid && reason == LK_RPL_STDATA && data_thread == thread &&
               data_rob == event_id) ||
          (drain_valid && (reason == LK_RPL_PARTIAL || reason == LK_RPL_ATOMIC) &&
           drain_thread == thread && lk_rob_at_or_after(drain_rob, event_id)) ||
          (fill_valid && reason == LK_RPL_MISS && fill_mshr == event_id[LK_MSHR_IDX_W-1:0]);
    end
  endfunction

  // WAKE AT PARK
  // The wake of a parking load is judged per port and thread, ahead of the park valid, which
  // arrives late because the replay queue gates it with the kill of the same cycle. A split load
  // parks at its upper half's stage 4, two cycles after the stage 3 of its lower half, whose
  // reason and event win, so its park also takes the events of the cycle before last.
  reg [P*LK_THREADS-1:0] port_wakes;
  reg [P*LK_THREADS-1:0] port_split_wakes;
  integer wake_port;
  integer wake_thread;

  always @(*) begin
    for (wake_port = 0; wake_port < P; wake_port = wake_port + 1) begin
      for (wake_thread = 0; wake_thread < LK_THREADS; wake_thread = wake_thread + 1) begin
        port_wakes[wake_port*LK_THREADS+wake_thread] = wakes(
          park_reason[wake_port*LK_REASON_W+:LK_REASON_W],
          park_event[wake_port*EVENT_W+:EVENT_W],
          wake_thread[0],
          wake_std_valid,
          wake_std_thread,
          wake_std_rob,
          wake_drain_valid,
          wake_drain_thread,
          wake_drain_rob,
          wake_fill_valid,
          wake_fill_mshr
        ) || wakes(
          park_reason[wake_port*LK_REASON_W+:LK_REASON_W],
          park_event[wake_port*EVENT_W+:EVENT_W],
          wake_thread[0],
          wake_std_valid_q,
          wake_std_thread_q,
          wake_std_rob_q,
          wake_drain_valid_q,
          wake_drain_thread_q,
          wake_drain_rob_q,
          wake_fill_valid_q,
          wake_fill_mshr_q
        );
        port_split_wakes[wake_port*LK_THREADS+wake_thread] = wakes(
          park_reason[wake_port*LK_REASON_W+:LK_REASON_W],
          park_event[wake_port*EVENT_W+:EVENT_W],
          wake_thread[0],
          wake_std_valid_q2,
          wake_std_thread_q2,
          wake_std_rob_q2,
          wake_drain_valid_q2,
          wake_drain_thread_q2,
          wake_drain_rob_q2,
          wake_fill_valid_q2,
          wake_fill_mshr_q2
        );
      end
    end
  end

  // ENTRIES
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      reg live_q;
      reg removing_q;
      reg epoch_q;
      reg ordered_q;
      reg split_q;
      reg parked_q;
      reg woken_q;
      reg [1:0] exec_q;
      reg [1:0] addressed_q;  // stage 2 wrote the half's PA
      reg [1:0] fwd_sq_q;
      reg [1:0] fwd_sb_q;
      reg [1:0] flt_ins_q;
      reg thread_q;
      reg [LK_ROB_W-1:0] rob_q;
      reg [LK_PC_W-1:0] pc_q;
      reg [SLOT_W-1:0] slot_q;
      reg [LK_VA_W-1:0] va_q;
      reg [LK_SIZE_W-1:0] size_q;
      reg signed_q;
      reg [WORD_W-1:0] word_q[0:1];
      reg [LK_WORD_BYTES-1:0] mask_q[0:1];
      reg [LK_ROB_W-1:0] fwd_rob_q[0:1];
      reg [LK_FLT_HASHES*FIW-1:0] flt_idx_q[0:1];
      reg [LK_REASON_W-1:0] reason_q;
      reg [EVENT_W-1:0] event_q;

      // Port decode
      reg alloc_hit;
      reg alloc_hit_kill;
      reg alloc_hit_ordered;
      reg [LK_TID_W-1:0] alloc_hit_thread;
      reg [LK_ROB_W-1:0] alloc_hit_rob;
      reg [LK_PC_W-1:0] alloc_hit_pc;
      reg [SLOT_W-1:0] alloc_hit_slot;
      reg [P-1:0] s2_hit;
      reg [P-1:0] s3_hit;
      reg [P-1:0] s4_hit;
      reg [P-1:0] park_hit;
      reg park_wakes;
      integer port;

      always @(*) begin
        alloc_hit = 1'b0;
        alloc_hit_kill = 1'b0;
        alloc_hit_ordered = 1'b0;
        alloc_hit_thread = {LK_TID_W{1'b0}};
        alloc_hit_rob = {LK_ROB_W{1'b0}};
        alloc_hit_pc = {LK_PC_W{1'b0}};
        alloc_hit_slot = {SLOT_W{1'b0}};
        for (port = 0; port < L; port = port + 1) begin
          if (alloc_we[port] && alloc_index[port*IW+:IW] == entry) begin
            alloc_hit = 1'b1;
            alloc_hit_kill = alloc_kill[port];
            alloc_hit_ordered = lane_ordered[port];
            alloc_hit_thread = alloc_thread[port*LK_TID_W+:LK_TID_W];
            alloc_hit_rob = alloc_rob[port*LK_ROB_W+:LK_ROB_W];
            alloc_hit_pc = alloc_pc[port*LK_PC_W+:LK_PC_W];
            alloc_hit_slot = alloc_slot[port*SLOT_W+:SLOT_W];
          end
        end
        park_wakes = 1'b0;
        for (port = 0; port < P; port = port + 1) begin
          s2_hit[port] = s2_valid[port] && s2_lq[port*IW+:IW] == entry && live_q &&
              s2_epoch[port] == epoch_q;
          s3_hit[port] = s3_flt_valid[port] && s3_flt_lq[port*IW+:IW] == entry && live_q &&
              s3_flt_epoch[port] == epoch_q;
          s4_hit[port] = s4_valid[port] && s4_lq[port*IW+:IW] == entry && live_q &&
              s4_epoch[port] == epoch_q;
          park_hit[port] = park_valid[port] && park_lq[port*IW+:IW] == entry && live_q &&
              park_epoch[port] == epoch_q;
          if (park_hit[port])
            park_wakes = port_wakes[port*LK_THREADS+thread_q] ||
                (split_q && port_split_wakes[port*LK_THREADS+thread_q]);
        end
      end

      // Ordering after this cycle's completion
      // Once the list head completes, the load stays ordered only if the next op is older.
      wire next_older = lk_rob_older(order_next_rob[thread_q*LK_ROB_W+:LK_ROB_W], rob_q);
      wire ordered_now = ordered_q &&
          !(order_pop[thread_q] && !(order_next_valid[thread_q] && next_older));

      wire wake_now = parked_q && wakes(
          reason_q,
          event_q,
          thread_q,
          wake_std_valid,
          wake_std_thread,
          wake_std_rob,
          wake_drain_valid,
          wake_drain_thread,
          wake_drain_rob,
          wake_fill_valid,
          wake_fill_mshr
      );

      // Control state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= 1'b0;
          removing_q <= 1'b0;
          epoch_q <= 1'b0;
          ordered_q <= 1'b0;
          split_q <= 1'b0;
          parked_q <= 1'b0;
          woken_q <= 1'b0;
          exec_q <= 2'b00;
          addressed_q <= 2'b00;
          fwd_sq_q <= 2'b00;
          fwd_sb_q <= 2'b00;
          flt_ins_q <= 2'b00;
          thread_q <= 1'b0;
        end else if (alloc_hit) begin
          live_q <= !alloc_hit_kill;
          removing_q <= alloc_hit_kill;
          epoch_q <= !epoch_q;
          ordered_q <= alloc_hit_ordered;
          split_q <= 1'b0;
          parked_q <= 1'b0;
          woken_q <= 1'b0;
          exec_q <= 2'b00;
          addressed_q <= 2'b00;
          fwd_sq_q <= 2'b00;
          fwd_sb_q <= 2'b00;
          flt_ins_q <= 2'b00;
          thread_q <= alloc_hit_thread;
        end else begin
          if (kill_mask[entry]) begin
            live_q <= 1'b0;
            removing_q <= 1'b1;
          end else if (pop_mask[entry]) begin
            live_q <= 1'b0;
          end
          if (walk_mask[entry]) removing_q <= 1'b0;
          ordered_q <= ordered_now;

          // Park and wake
          // A kill or pop leaves both bits as they are. They count only while the entry is live.
          if (|park_hit) begin
            parked_q <= !park_wakes;
            woken_q  <= park_wakes;
          end else if (wake_now) begin
            parked_q <= 1'b0;
            woken_q  <= 1'b1;
          end else if (take_mask[entry]) begin
            woken_q <= 1'b0;
          end

          // Stage writes, one half each
          for (port = 0; port < P; port = port + 1) begin
            if (s2_hit[port] && !s2_half[port]) split_q <= s2_split[port];
            if (s2_hit[port]) addressed_q[s2_half[port]] <= 1'b1;
            if (s3_hit[port]) flt_ins_q[s3_flt_half[port]] <= 1'b1;
            if (s4_hit[port]) begin
              exec_q[s4_half[port]]   <= s4_exec[port];
              fwd_sq_q[s4_half[port]] <= s4_fwd_sq[port];
              fwd_sb_q[s4_half[port]] <= s4_fwd_sb[port];
            end
          end
        end
      end

      // Datapath fields
      always @(posedge clk) begin
        if (alloc_hit) begin
          rob_q  <= alloc_hit_rob;
          pc_q   <= alloc_hit_pc;
          slot_q <= alloc_hit_slot;
        end
        for (port = 0; port < P; port = port + 1) begin
          if (s2_hit[port]) begin
            word_q[s2_half[port]] <= s2_word[port*WORD_W+:WORD_W];
            mask_q[s2_half[port]] <= s2_mask[port*LK_WORD_BYTES+:LK_WORD_BYTES];
            if (!s2_half[port]) begin
              va_q <= s2_va[port*LK_VA_W+:LK_VA_W];
              size_q <= s2_size[port*LK_SIZE_W+:LK_SIZE_W];
              signed_q <= s2_signed[port];
            end
          end
          if (s3_hit[port])
            flt_idx_q[s3_flt_half[port]] <= s3_flt_idx[port*LK_FLT_HASHES*FIW+:LK_FLT_HASHES*FIW];
          if (s4_hit[port]) fwd_rob_q[s4_half[port]] <= s4_fwd_rob[port*LK_ROB_W+:LK_ROB_W];
          if (park_hit[port]) begin
            reason_q <= park_reason[port*LK_REASON_W+:LK_REASON_W];
            event_q  <= park_event[port*EVENT_W+:EVENT_W];
          end
        end
      end

      // Outputs
      assign entry_live[entry] = live_q;
      assign entry_removing[entry] = removing_q;
      assign entry_thread[entry] = thread_q;
      assign entry_epoch[entry] = epoch_q;
      assign entry_ordered[entry] = ordered_now;
      assign entry_split[entry] = split_q;
      assign entry_parked[entry] = parked_q && live_q;
      assign entry_woken[entry] = woken_q && live_q;
      assign entry_exec[entry] = exec_q[0];
      assign entry_exec[N+entry] = exec_q[1];
      assign entry_addressed[entry] = addressed_q[0];
      assign entry_addressed[N+entry] = addressed_q[1];
      assign entry_fwd_sq[entry] = fwd_sq_q[0];
      assign entry_fwd_sq[N+entry] = fwd_sq_q[1];
      assign entry_fwd_sb[entry] = fwd_sb_q[0];
      assign entry_fwd_sb[N+entry] = fwd_sb_q[1];
      assign entry_flt_ins[entry] = flt_ins_q[0];
      assign entry_flt_ins[N+entry] = flt_ins_q[1];
      assign entry_rob[entry*LK_ROB_W+:LK_ROB_W] = rob_q;
      assign entry_pc[entry*LK_PC_W+:LK_PC_W] = pc_q;
      assign entry_slot[entry*SLOT_W+:SLOT_W] = slot_q;
      assign entry_va[entry*LK_VA_W+:LK_VA_W] = va_q;
      assign entry_size[entry*LK_SIZE_W+:LK_SIZE_W] = size_q;
      assign entry_signed[entry] = signed_q;
      assign entry_word[entry*WORD_W+:WORD_W] = word_q[0];
      assign entry_word[(N+entry)*WORD_W+:WORD_W] = word_q[1];
      assign entry_mask[entry*LK_WORD_BYTES+:LK_WORD_BYTES] = mask_q[0];
      assign entry_mask[(N+entry)*LK_WORD_BYTES+:LK_WORD_BYTES] = mask_q[1];
      assign entry_fwd_rob[entry*LK_ROB_W+:LK_ROB_W] = fwd_rob_q[0];
      assign entry_fwd_rob[(N+entry)*LK_ROB_W+:LK_ROB_W] = fwd_rob_q[1];
      assign entry_flt_idx[entry*LK_FLT_HASHES*FIW+:LK_FLT_HASHES*FIW] = flt_idx_q[0];
      assign entry_flt_idx[(N+entry)*LK_FLT_HASHES*FIW+:LK_FLT_HASHES*FIW] = flt_idx_q[1];
    end
  endgenerate

endmodule
