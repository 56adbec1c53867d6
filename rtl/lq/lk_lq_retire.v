// Commit pops, flush kills and the filter removal walk of the load queue.
module lk_lq_retire #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    cmt_valid,
    cmt_thread,
    cmt_kind,
    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,
    flt_walk_ready,

    alloc_we,
    alloc_index,
    alloc_thread,
    alloc_rob,
    alloc_kill,
    lane_kill,

    head_slot0,
    head_slot1,
    pop_count0,
    pop_count1,
    rollback_valid,
    rollback_slots,

    entry_live,
    entry_removing,
    entry_thread,
    entry_rob,
    entry_slot,
    entry_flt_ins,
    entry_flt_idx,

    kill_mask,
    pop_mask,
    walk_mask,

    rm_thread,
    rm_flt_valid,
    rm_flt_idx,
    lq_free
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
  localparam FIW = LK_FLT_IDX_W;
  localparam HALF_IDX_W = LK_FLT_HASHES * FIW;
  localparam L = LK_ALLOC_LANES;
  localparam RM_LANES = LK_CMT_LOADS_MAX + 2;

  input wire clk;
  input wire rst_n;

  input wire [LK_CMT_LANES-1:0] cmt_valid;
  input wire [LK_CMT_LANES*LK_TID_W-1:0] cmt_thread;
  input wire [LK_CMT_LANES*LK_KIND_W-1:0] cmt_kind;
  input wire [LK_THREADS-1:0] kill_valid;  // core flush per thread
  input wire [LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;  // violation per thread
  input wire [LK_ROB_W-1:0] viol_rob;
  input wire flt_walk_ready;

  input wire [L-1:0] alloc_we;
  input wire [L*IW-1:0] alloc_index;
  input wire [L*LK_TID_W-1:0] alloc_thread;
  input wire [L*LK_ROB_W-1:0] alloc_rob;
  output reg [L-1:0] alloc_kill;
  output reg [LK_THREADS*L-1:0] lane_kill;  // per thread, for its ring

  input wire [SLOT_W-1:0] head_slot0;  // ring head of each thread
  input wire [SLOT_W-1:0] head_slot1;
  output reg [1:0] pop_count0;
  output reg [1:0] pop_count1;
  output wire [LK_THREADS-1:0] rollback_valid;
  output wire [LK_THREADS*SLOT_W-1:0] rollback_slots;

  input wire [N-1:0] entry_live;
  input wire [N-1:0] entry_removing;
  input wire [N-1:0] entry_thread;
  input wire [N*LK_ROB_W-1:0] entry_rob;
  input wire [N*SLOT_W-1:0] entry_slot;
  input wire [2*N-1:0] entry_flt_ins;
  input wire [2*N*HALF_IDX_W-1:0] entry_flt_idx;

  output reg [N-1:0] kill_mask;
  output reg [N-1:0] pop_mask;
  output wire [N-1:0] walk_mask;

  output reg [RM_LANES-1:0] rm_thread;
  output reg [RM_LANES*2-1:0] rm_flt_valid;
  output reg [RM_LANES*2*HALF_IDX_W-1:0] rm_flt_idx;
  output reg [N-1:0] lq_free;

  integer entry;
  integer lane;
  integer t;

  reg [N*LK_ROB_W-1:0] prior_rob_q;  // the thread's next older load at allocation

  // FLUSH KILL
  // Each thread compares only its own entries and lanes against its own kill, so the kills of
  // both threads apply in one cycle.
  reg [LK_THREADS*N-1:0] thread_kill;
  reg [N-1:0] prior_killed;  // the kill also covers the load before the entry

  always @(*) begin
    kill_mask  = {N{1'b0}};
    alloc_kill = {L{1'b0}};
    for (t = 0; t < LK_THREADS; t = t + 1) begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        thread_kill[t*N+entry] = entry_live[entry] && entry_thread[entry] == t[LK_TID_W-1:0] &&
            lk_rob_killed(entry_rob[entry*LK_ROB_W+:LK_ROB_W], kill_valid[t], kill_rob,
                          viol_kill[t], viol_rob);
      end
      for (lane = 0; lane < L; lane = lane + 1) begin
        lane_kill[t*L+lane] = alloc_we[lane] &&
            alloc_thread[lane*LK_TID_W+:LK_TID_W] == t[LK_TID_W-1:0] && lk_rob_killed(
            alloc_rob[lane*LK_ROB_W+:LK_ROB_W], kill_valid[t], kill_rob, viol_kill[t], viol_rob);
      end
      kill_mask  = kill_mask | thread_kill[t*N+:N];
      alloc_kill = alloc_kill | lane_kill[t*L+:L];
    end
    for (entry = 0; entry < N; entry = entry + 1)
    prior_killed[entry] = lk_rob_killed(
      prior_rob_q[entry*LK_ROB_W+:LK_ROB_W],
      kill_valid[entry_thread[entry]],
      kill_rob,
      viol_kill[entry_thread[entry]],
      viol_rob
    );
  end

  // RING HEADS
  // Thread 0's three heads come first, oldest first. A live entry is head k of its thread when
  // its own ring slot lies k slots past the ring head. Every term is a register, and no ring
  // slot is read, because the read and its index decode were too deep ahead of the removal lanes.
  localparam HEADS = LK_THREADS * LK_CMT_LOADS_MAX;
  localparam SLOTS = LK_LQ_CAP;
  reg [HEADS*N-1:0] head_hot;
  reg [SLOT_W:0] head_at;
  integer head;
  integer head_thread;

  always @(*) begin
    for (head_thread = 0; head_thread < LK_THREADS; head_thread = head_thread + 1)
    for (head = 0; head < LK_CMT_LOADS_MAX; head = head + 1) begin
      head_at = {1'b0, (head_thread == 0) ? head_slot0 : head_slot1} + head[SLOT_W:0];
      if (head_at >= SLOTS[SLOT_W:0]) head_at = head_at - SLOTS[SLOT_W:0];
      for (entry = 0; entry < N; entry = entry + 1)
      head_hot[(head_thread*LK_CMT_LOADS_MAX+head)*N+entry] = entry_live[entry] &&
          entry_thread[entry] == head_thread[LK_TID_W-1:0] &&
          entry_slot[entry*SLOT_W+:SLOT_W] == head_at[SLOT_W-1:0];
    end
  end

  // TAIL ROLLBACK
  // A kill takes the youngest loads of its thread, so its oldest killed entry is the ring head
  // or the entry whose prior load survives. Each entry keeps that load's ROB id from its
  // allocation, which keeps the age matrix off the path from the kill to the ring tail.
  reg [LK_THREADS*LK_ROB_W-1:0] survivor_rob;  // youngest load left by the kill

  genvar thread;
  generate
    for (thread = 0; thread < LK_THREADS; thread = thread + 1) begin : g_rollback
      wire [N-1:0] oldest_killed_hot = thread_kill[thread*N+:N] &
          (head_hot[thread*LK_CMT_LOADS_MAX*N+:N] | ~prior_killed);
      reg [SLOT_W-1:0] rollback_slot;
      reg [LK_ROB_W-1:0] prior_rob;
      integer index;

      always @(*) begin
        rollback_slot = {SLOT_W{1'b0}};
        prior_rob = {LK_ROB_W{1'b0}};
        for (index = 0; index < N; index = index + 1)
        if (oldest_killed_hot[index]) begin
          rollback_slot = rollback_slot | entry_slot[index*SLOT_W+:SLOT_W];
          prior_rob = prior_rob | prior_rob_q[index*LK_ROB_W+:LK_ROB_W];
        end
        survivor_rob[thread*LK_ROB_W+:LK_ROB_W] = prior_rob;
      end

      assign rollback_valid[thread] = |thread_kill[thread*N+:N];
      assign rollback_slots[thread*SLOT_W+:SLOT_W] = rollback_slot;
    end
  endgenerate

  // PRIOR LOADS
  // Each thread remembers its youngest load in the ring. A lane's prior load is the last earlier
  // lane of its thread, or that load. The id is read only while the prior load is in the ring.
  reg [LK_THREADS*LK_ROB_W-1:0] last_rob_q;
  reg [LK_THREADS*LK_ROB_W-1:0] last_rob_d;
  reg [LK_THREADS*LK_ROB_W-1:0] lane_last;
  reg [L*LK_ROB_W-1:0] lane_prior_rob;
  reg [LK_TID_W-1:0] lane_thread;

  always @(*) begin
    lane_last  = last_rob_q;
    last_rob_d = last_rob_q;
    for (lane = 0; lane < L; lane = lane + 1) begin
      lane_thread = alloc_thread[lane*LK_TID_W+:LK_TID_W];
      lane_prior_rob[lane*LK_ROB_W+:LK_ROB_W] = lane_last[lane_thread*LK_ROB_W+:LK_ROB_W];
      if (alloc_we[lane])
        lane_last[lane_thread*LK_ROB_W+:LK_ROB_W] = alloc_rob[lane*LK_ROB_W+:LK_ROB_W];
      if (alloc_we[lane] && !alloc_kill[lane])
        last_rob_d[lane_thread*LK_ROB_W+:LK_ROB_W] = alloc_rob[lane*LK_ROB_W+:LK_ROB_W];
    end
    for (t = 0; t < LK_THREADS; t = t + 1)
    if (rollback_valid[t]) last_rob_d[t*LK_ROB_W+:LK_ROB_W] = survivor_rob[t*LK_ROB_W+:LK_ROB_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_rob_q <= {LK_THREADS * LK_ROB_W{1'b0}};
    else last_rob_q <= last_rob_d;
  end

  always @(posedge clk) begin
    for (entry = 0; entry < N; entry = entry + 1)
    for (lane = 0; lane < L; lane = lane + 1)
    if (alloc_we[lane] && alloc_index[lane*IW+:IW] == entry[IW-1:0])
      prior_rob_q[entry*LK_ROB_W+:LK_ROB_W] <= lane_prior_rob[lane*LK_ROB_W+:LK_ROB_W];
  end

  // COMMIT POPS
  // Removal lane r takes the r-th load lane of the cycle, which is one of the six ring heads.
  // The heads are decoded and read from ring and entry state, so the commit lanes only select
  // among them at the end.
  reg [1:0] ordinal0;
  reg [1:0] ordinal1;
  reg [1:0] removal;
  reg [LK_CMT_LOADS_MAX*HEADS-1:0] lane_head;  // removal lane r takes head h
  integer rank;

  always @(*) begin
    ordinal0  = 2'd0;
    ordinal1  = 2'd0;
    removal   = 2'd0;
    lane_head = {LK_CMT_LOADS_MAX * HEADS{1'b0}};
    for (lane = 0; lane < LK_CMT_LANES; lane = lane + 1) begin
      if (cmt_valid[lane] && cmt_kind[lane*LK_KIND_W+:LK_KIND_W] == LK_KIND_LOAD &&
          removal != 2'd3) begin
        for (rank = 0; rank < LK_CMT_LOADS_MAX; rank = rank + 1)
        for (head = 0; head < LK_CMT_LOADS_MAX; head = head + 1)
        if (removal == rank[1:0]) begin
          if (cmt_thread[lane*LK_TID_W+:LK_TID_W] == 1'b0 && ordinal0 == head[1:0])
            lane_head[rank*HEADS+head] = 1'b1;
          if (cmt_thread[lane*LK_TID_W+:LK_TID_W] == 1'b1 && ordinal1 == head[1:0])
            lane_head[rank*HEADS+LK_CMT_LOADS_MAX+head] = 1'b1;
        end
        if (cmt_thread[lane*LK_TID_W+:LK_TID_W] == 1'b0) ordinal0 = ordinal0 + 2'd1;
        else ordinal1 = ordinal1 + 2'd1;
        removal = removal + 2'd1;
      end
    end
    pop_count0 = ordinal0;
    pop_count1 = ordinal1;
    pop_mask   = {N{1'b0}};
    for (head = 0; head < LK_CMT_LOADS_MAX; head = head + 1) begin
      if (ordinal0 > head[1:0]) pop_mask = pop_mask | head_hot[head*N+:N];
      if (ordinal1 > head[1:0]) pop_mask = pop_mask | head_hot[(LK_CMT_LOADS_MAX+head)*N+:N];
    end
  end

  // REMOVAL WALK
  // Two removing entries per cycle, lowest first, picked from registers alone. The filter's ready
  // reaches every entry, so it gates only the masks and valids at the end. The prefix network is
  // written out because synthesis folded the lowest-bit picks into a chain across the queue.
  localparam WALK_LEVELS = $clog2(N);
  wire [N-1:0] below_any[0:WALK_LEVELS];
  wire [N-1:0] below_many[0:WALK_LEVELS];
  assign below_any[0]  = {entry_removing[N-2:0], 1'b0};
  assign below_many[0] = {N{1'b0}};
  genvar walk_level;
  generate
    for (walk_level = 0; walk_level < WALK_LEVELS; walk_level = walk_level + 1) begin : g_walk_prefix
      localparam SPAN = 1 << walk_level;
      assign below_any[walk_level+1] = below_any[walk_level] | (below_any[walk_level] << SPAN);
      assign below_many[walk_level+1] = below_many[walk_level] | (below_many[walk_level] << SPAN)
          | (below_any[walk_level] & (below_any[walk_level] << SPAN));
    end
  endgenerate

  wire [N-1:0] walk_first = entry_removing & ~below_any[WALK_LEVELS];
  wire [N-1:0] walk_second = entry_removing & below_any[WALK_LEVELS] & ~below_many[WALK_LEVELS];
  assign walk_mask = (walk_first | walk_second) & {N{flt_walk_ready}};

  // REMOVAL LANES
  // Reads of the heads and walk picks
  localparam READS = HEADS + 2;
  reg [READS-1:0] read_thread;
  reg [READS*2-1:0] read_flt_valid;
  reg [READS*2*HALF_IDX_W-1:0] read_flt_idx;
  reg [N-1:0] read_hot;
  integer read;
  wire [N-1:0] flt_ins0 = entry_flt_ins[N-1:0];
  wire [N-1:0] flt_ins1 = entry_flt_ins[2*N-1:N];
  wire [N*HALF_IDX_W-1:0] flt_idx0 = entry_flt_idx[N*HALF_IDX_W-1:0];
  wire [N*HALF_IDX_W-1:0] flt_idx1 = entry_flt_idx[2*N*HALF_IDX_W-1:N*HALF_IDX_W];

  always @(*) begin
    read_thread = {READS{1'b0}};
    read_flt_valid = {READS * 2{1'b0}};
    read_flt_idx = {READS * 2 * HALF_IDX_W{1'b0}};
    for (read = 0; read < READS; read = read + 1) begin
      if (read < HEADS) read_hot = head_hot[read*N+:N];
      else read_hot = (read == HEADS) ? walk_first : walk_second;
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (read_hot[entry]) begin
          read_thread[read] = read_thread[read] | entry_thread[entry];
          read_flt_valid[read*2] = read_flt_valid[read*2] | flt_ins0[entry];
          read_flt_valid[read*2+1] = read_flt_valid[read*2+1] | flt_ins1[entry];
          read_flt_idx[(read*2)*HALF_IDX_W+:HALF_IDX_W] =
              read_flt_idx[(read*2)*HALF_IDX_W+:HALF_IDX_W] |
              flt_idx0[entry*HALF_IDX_W+:HALF_IDX_W];
          read_flt_idx[(read*2+1)*HALF_IDX_W+:HALF_IDX_W] =
              read_flt_idx[(read*2+1)*HALF_IDX_W+:HALF_IDX_W] |
              flt_idx1[entry*HALF_IDX_W+:HALF_IDX_W];
        end
      end
    end
  end

  // Commit lanes pick their head, walk lanes their pick
  reg [RM_LANES-1:0] rm_thread_d;
  reg [RM_LANES*2-1:0] rm_flt_valid_d;
  reg [RM_LANES*2*HALF_IDX_W-1:0] rm_flt_idx_d;
  integer walk_read;

  always @(*) begin
    rm_thread_d = {RM_LANES{1'b0}};
    rm_flt_valid_d = {RM_LANES * 2{1'b0}};
    rm_flt_idx_d = {RM_LANES * 2 * HALF_IDX_W{1'b0}};
    for (lane = 0; lane < LK_CMT_LOADS_MAX; lane = lane + 1)
    for (read = 0; read < HEADS; read = read + 1)
    if (lane_head[lane*HEADS+read]) begin
      rm_thread_d[lane] = rm_thread_d[lane] | read_thread[read];
      rm_flt_valid_d[lane*2+:2] = rm_flt_valid_d[lane*2+:2] | read_flt_valid[read*2+:2];
      rm_flt_idx_d[lane*2*HALF_IDX_W+:2*HALF_IDX_W] =
          rm_flt_idx_d[lane*2*HALF_IDX_W+:2*HALF_IDX_W] |
          read_flt_idx[read*2*HALF_IDX_W+:2*HALF_IDX_W];
    end
    for (lane = LK_CMT_LOADS_MAX; lane < RM_LANES; lane = lane + 1) begin
      walk_read = lane - LK_CMT_LOADS_MAX + HEADS;
      rm_thread_d[lane] = read_thread[walk_read];
      rm_flt_valid_d[lane*2+:2] = read_flt_valid[walk_read*2+:2];
      rm_flt_idx_d[lane*2*HALF_IDX_W+:2*HALF_IDX_W] =
          read_flt_idx[walk_read*2*HALF_IDX_W+:2*HALF_IDX_W];
    end
  end

  // Walk lanes without the filter's ready
  localparam [RM_LANES-1:0] WALK_LANES = {2'b11, {LK_CMT_LOADS_MAX{1'b0}}};
  wire [  RM_LANES-1:0] lane_open = ~WALK_LANES | {RM_LANES{flt_walk_ready}};
  wire [RM_LANES*2-1:0] lane_open_flt;

  genvar open_lane;
  generate
    for (open_lane = 0; open_lane < RM_LANES; open_lane = open_lane + 1) begin : g_open
      assign lane_open_flt[open_lane*2+:2] = {2{lane_open[open_lane]}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rm_flt_valid <= {RM_LANES * 2{1'b0}};
      lq_free <= {N{1'b0}};
    end else begin
      rm_flt_valid <= rm_flt_valid_d & lane_open_flt;
      lq_free <= pop_mask | walk_mask;
    end
  end

  always @(posedge clk) begin
    rm_thread  <= rm_thread_d;
    rm_flt_idx <= rm_flt_idx_d;
  end

endmodule
