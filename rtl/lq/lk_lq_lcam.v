// Line CAM of the load queue, judged against snapshots taken at the line events.
module lk_lq_lcam #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    lsnap_valid,
    lsnap_thread,
    lsnap_pipe_valid,
    lsnap_pipe_lq,
    lsnap_pipe_half,
    s4_valid,
    s4_lq,
    s4_epoch,
    s4_half,
    s4_exec,

    lcam_valid,
    lcam_hot,
    lcam_line,

    alloc_hot,
    entry_live,
    entry_thread,
    entry_epoch,
    entry_ordered,
    entry_split,
    entry_exec,
    entry_addressed,
    entry_word,
    entry_rob,
    entry_pc,
    older,

    lcam_hit,
    lcam_ld_rob,
    lcam_ld_pc
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam SLOTS = LK_PROBE_QUEUE;
  localparam PIPE_LOADS = 2 * LK_LD_PIPES;  // stages 3 and 4 of each pipe

  input wire clk;
  input wire rst_n;

  input wire [SLOTS-1:0] lsnap_valid;  // capture into this slot
  input wire [SLOTS*LK_TID_W-1:0] lsnap_thread;
  input wire [PIPE_LOADS-1:0] lsnap_pipe_valid;
  input wire [PIPE_LOADS*IW-1:0] lsnap_pipe_lq;
  input wire [PIPE_LOADS-1:0] lsnap_pipe_half;
  input wire [LK_LD_PIPES-1:0] s4_valid;
  input wire [LK_LD_PIPES*IW-1:0] s4_lq;
  input wire [LK_LD_PIPES-1:0] s4_epoch;
  input wire [LK_LD_PIPES-1:0] s4_half;
  input wire [LK_LD_PIPES-1:0] s4_exec;

  input wire lcam_valid;
  input wire [SLOTS-1:0] lcam_hot;  // searched slot, one-hot
  input wire [LK_LINE_W-1:0] lcam_line;

  input wire [N-1:0] alloc_hot;
  input wire [N-1:0] entry_live;
  input wire [N-1:0] entry_thread;
  input wire [N-1:0] entry_epoch;
  input wire [N-1:0] entry_ordered;
  input wire [N-1:0] entry_split;
  input wire [2*N-1:0] entry_exec;
  input wire [2*N-1:0] entry_addressed;
  input wire [2*N*WORD_W-1:0] entry_word;
  input wire [N*LK_ROB_W-1:0] entry_rob;
  input wire [N*LK_PC_W-1:0] entry_pc;
  input wire [N*N-1:0] older;

  output reg lcam_hit;
  output reg [LK_ROB_W-1:0] lcam_ld_rob;
  output reg [LK_PC_W-1:0] lcam_ld_pc;

  // SNAPSHOT SLOTS
  reg [2*N-1:0] read_q[0:SLOTS-1];
  reg [2*N-1:0] unread_q[0:SLOTS-1];
  reg [N-1:0] ordered_q[0:SLOTS-1];
  reg [SLOTS-1:0] fresh_q;  // captured in the previous cycle

  integer thread;
  integer entry;
  integer load;
  integer slot;
  integer pipe;

  // Stage 4 halves that take no data
  // A half named in stage 3 at an event learns its outcome one cycle later. A stage 4 half
  // without data is left out of its own cycle's capture and moved to the unread set of the slots
  // captured in the cycle before. A failed upper half of a split discards the lower half too.
  reg [2*N-1:0] no_data;

  always @(*) begin
    no_data = {2 * N{1'b0}};
    for (pipe = 0; pipe < LK_LD_PIPES; pipe = pipe + 1)
    for (entry = 0; entry < N; entry = entry + 1)
    if (s4_valid[pipe] && !s4_exec[pipe] && s4_lq[pipe*IW+:IW] == entry[IW-1:0] &&
        s4_epoch[pipe] == entry_epoch[entry]) begin
      if (s4_half[pipe]) no_data[N+entry] = 1'b1;
      no_data[entry] = 1'b1;
    end
  end

  // Lower halves of split loads
  // A lower half keeps its executed bit while its load replays for the upper half, so the bit
  // counts only with the upper half executed or in stage 4 now. A lower half in stage 3 learns
  // the load's outcome two cycles after the event, too late for the correction, so it counts as
  // both read and not read.
  reg [N-1:0] upper_s4;
  reg [N-1:0] lower_s3;

  always @(*) begin
    upper_s4 = {N{1'b0}};
    lower_s3 = {N{1'b0}};
    for (load = 0; load < PIPE_LOADS; load = load + 1)
    for (entry = 0; entry < N; entry = entry + 1)
    if (lsnap_pipe_valid[load] && lsnap_pipe_lq[load*IW+:IW] == entry[IW-1:0]) begin
      if (load >= LK_LD_PIPES && lsnap_pipe_half[load]) upper_s4[entry] = 1'b1;
      if (load < LK_LD_PIPES && !lsnap_pipe_half[load]) lower_s3[entry] = entry_split[entry];
    end
  end

  wire [N-1:0] lower_kept = ~entry_split | entry_exec[2*N-1:N] | upper_s4;

  // Sets of the event cycle, per thread
  // One event can snapshot both threads, so the sets of each thread are formed every cycle. A
  // load in stage 2 in the event cycle is never named by the pipes. It lands in the unread set,
  // and its stage 3 replays on the pending search.
  reg [N-1:0] mine;
  reg [2*N-1:0] read_thread;
  reg [LK_THREADS*2*N-1:0] read_now;
  reg [LK_THREADS*2*N-1:0] unread_now;
  reg [LK_THREADS*N-1:0] ordered_now;

  always @(*) begin
    for (thread = 0; thread < LK_THREADS; thread = thread + 1) begin
      for (entry = 0; entry < N; entry = entry + 1)
      mine[entry] = entry_live[entry] && entry_thread[entry] == thread[LK_TID_W-1:0];
      read_thread = entry_exec & {mine, mine & lower_kept};
      for (load = 0; load < PIPE_LOADS; load = load + 1)
      for (entry = 0; entry < N; entry = entry + 1)
      if (lsnap_pipe_valid[load] && lsnap_pipe_lq[load*IW+:IW] == entry[IW-1:0]) begin
        if (lsnap_pipe_half[load]) read_thread[N+entry] = mine[entry];
        else read_thread[entry] = mine[entry];
      end
      read_thread = read_thread & ~no_data;
      read_now[thread*2*N+:2*N] = read_thread;
      unread_now[thread*2*N+:2*N] = ({mine, mine} & ~read_thread) | {{N{1'b0}}, mine & lower_s3};
      ordered_now[thread*N+:N] = mine & entry_ordered;
    end
  end

  // A reallocated entry leaves every slot, so a slot never speaks for a later load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        read_q[slot] <= {2 * N{1'b0}};
        unread_q[slot] <= {2 * N{1'b0}};
        ordered_q[slot] <= {N{1'b0}};
      end
    end else begin
      fresh_q <= lsnap_valid;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (lsnap_valid[slot]) begin
          read_q[slot] <= read_now[lsnap_thread[slot*LK_TID_W+:LK_TID_W]*2*N+:2*N] &
              ~{alloc_hot, alloc_hot};
          unread_q[slot] <= unread_now[lsnap_thread[slot*LK_TID_W+:LK_TID_W]*2*N+:2*N] &
              ~{alloc_hot, alloc_hot};
          ordered_q[slot] <= ordered_now[lsnap_thread[slot*LK_TID_W+:LK_TID_W]*N+:N] & ~alloc_hot;
        end else if (fresh_q[slot]) begin
          read_q[slot] <= read_q[slot] & ~no_data & ~{alloc_hot, alloc_hot};
          unread_q[slot] <= (unread_q[slot] | (read_q[slot] & no_data)) & ~{alloc_hot, alloc_hot};
          ordered_q[slot] <= ordered_q[slot] & ~alloc_hot;
        end else begin
          read_q[slot] <= read_q[slot] & ~{alloc_hot, alloc_hot};
          unread_q[slot] <= unread_q[slot] & ~{alloc_hot, alloc_hot};
          ordered_q[slot] <= ordered_q[slot] & ~alloc_hot;
        end
      end
    end
  end

  // LINE COMPARE
  // A half whose PA is not yet in the entry may lie on the line, so it counts as on it for the
  // unread test. Its stage 3 replays on the pending search if it does, and the younger load must
  // then be named.
  reg [2*N-1:0] search_read;
  reg [2*N-1:0] search_unread;
  reg [  N-1:0] search_ordered;
  reg [2*N-1:0] half_on_line;
  reg [  N-1:0] read_on_line;
  reg [  N-1:0] unread_on_line;

  always @(*) begin
    search_read = {2 * N{1'b0}};
    search_unread = {2 * N{1'b0}};
    search_ordered = {N{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (lcam_hot[slot]) begin
        search_read = search_read | read_q[slot];
        search_unread = search_unread | unread_q[slot];
        search_ordered = search_ordered | ordered_q[slot];
      end
    end
    for (entry = 0; entry < 2 * N; entry = entry + 1)
    half_on_line[entry] = entry_word[entry*WORD_W+LK_WORD_OFF_W+:LK_LINE_W] == lcam_line;
    read_on_line = entry_live &
        ((search_read[N-1:0] & half_on_line[N-1:0]) |
         (search_read[2*N-1:N] & entry_split & half_on_line[2*N-1:N]));
    unread_on_line = entry_live &
        ((search_unread[N-1:0] & (half_on_line[N-1:0] | ~entry_addressed[N-1:0])) |
         (search_unread[2*N-1:N] & entry_split &
          (half_on_line[2*N-1:N] | ~entry_addressed[2*N-1:N])));
  end

  // SEARCH
  reg [N-1:0] match;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1)
    match[entry] = lcam_valid && read_on_line[entry] &&
        (search_ordered[entry] || |(unread_on_line & older[entry*N+:N]));
  end

  wire [N-1:0] oldest_hot;
  wire [IW-1:0] oldest_index_unused;
  wire any_match;

  lk_age_oldest #(
      .ENTRIES(N),
      .INDEX_W(IW),
      .ENCODE (0)
  ) u_oldest (
      .candidates  (match),
      .older       (older),
      .oldest_hot  (oldest_hot),
      .oldest_index(oldest_index_unused),
      .any         (any_match)
  );

  reg [LK_ROB_W-1:0] oldest_rob;
  reg [ LK_PC_W-1:0] oldest_pc;

  always @(*) begin
    oldest_rob = {LK_ROB_W{1'b0}};
    oldest_pc  = {LK_PC_W{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (oldest_hot[entry]) begin
        oldest_rob = oldest_rob | entry_rob[entry*LK_ROB_W+:LK_ROB_W];
        oldest_pc  = oldest_pc | entry_pc[entry*LK_PC_W+:LK_PC_W];
      end
    end
  end

  // RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lcam_hit <= 1'b0;
    else lcam_hit <= any_match;
  end

  always @(posedge clk) begin
    lcam_ld_rob <= oldest_rob;
    lcam_ld_pc  <= oldest_pc;
  end

endmodule
