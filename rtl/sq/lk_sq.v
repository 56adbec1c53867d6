// Store queue with its entries, per-thread order rings and release to the store buffer.
module lk_sq #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    alloc_valid,
    alloc_thread,
    alloc_kind,
    alloc_amo_op,
    alloc_aq,
    alloc_rob,
    alloc_sq_we,
    alloc_sq,

    sta_s1_valid,
    sta_s1_sq,
    sta_s1_va,
    sta_s1_size,
    sta_s2_valid,
    sta_s2_sq,
    sta_s2_half,
    sta_s2_miss,
    sta_s2_fault,
    sta_s2_frame,
    walk_done,
    sq_rei_valid,
    sq_rei_ready,
    sq_rei_thread,
    sq_rei_sq,
    sq_rei_va,
    sq_rei_size,

    std_valid,
    std_thread,
    std_sq,
    std_data,
    sq_std_ready,
    sq_wake_std_valid,
    sq_wake_std_thread,
    sq_wake_std_rob,

    cmt_valid,
    cmt_thread,
    cmt_rob,
    cmt_kind,

    sq_rel_valid,
    sq_rel_ready,
    sq_rel_pair_ready,
    sq_rel_thread,
    sq_rel_kind,
    sq_rel_amo_op,
    sq_rel_aq,
    sq_rel_rob,
    sq_rel_size,
    sq_rel_word0,
    sq_rel_mask0,
    sq_rel_word1,
    sq_rel_mask1,
    sq_rel_data,

    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,
    sq_free,

    sb_drain_valid,
    sb_drain_thread,
    sb_drain_rob,
    sq_wake_drain_valid,
    sq_wake_drain_thread,
    sq_wake_drain_rob,
    sq_order_busy,

    sq_fwd_valid,
    sq_fwd_thread,
    sq_fwd_kind,
    sq_fwd_rob,
    sq_fwd_committed,
    sq_fwd_offv,
    sq_fwd_word,
    sq_fwd_lane,
    sq_fwd_mask0,
    sq_fwd_mask1,
    sq_fwd_pav0,
    sq_fwd_pav1,
    sq_fwd_frame0,
    sq_fwd_frame1,
    sq_fwd_datav,
    sq_fwd_data,
    sq_fwd_younger
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam N = SQ_ENTRIES;
  localparam IW = LK_SQ_IDX_W;
  localparam WORD_IDX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam PA_WORD_W = LK_PA_W - LK_WORD_OFF_W;

  input wire clk;
  input wire rst_n;

  // ALLOCATION
  input wire [LK_ALLOC_LANES-1:0] alloc_valid;
  input wire [LK_ALLOC_LANES*LK_TID_W-1:0] alloc_thread;
  input wire [LK_ALLOC_LANES*LK_KIND_W-1:0] alloc_kind;
  input wire [LK_ALLOC_LANES*LK_AMO_OP_W-1:0] alloc_amo_op;
  input wire [LK_ALLOC_LANES-1:0] alloc_aq;
  input wire [LK_ALLOC_LANES*LK_ROB_W-1:0] alloc_rob;
  input wire [LK_ALLOC_LANES-1:0] alloc_sq_we;
  input wire [LK_ALLOC_LANES*IW-1:0] alloc_sq;

  // STORE-ADDRESS PIPE
  input wire sta_s1_valid;
  input wire [IW-1:0] sta_s1_sq;
  input wire [LK_VA_W-1:0] sta_s1_va;
  input wire [LK_SIZE_W-1:0] sta_s1_size;
  input wire sta_s2_valid;
  input wire [IW-1:0] sta_s2_sq;
  input wire sta_s2_half;
  input wire sta_s2_miss;
  input wire sta_s2_fault;
  input wire [LK_PPN_W-1:0] sta_s2_frame;
  input wire [LK_THREADS-1:0] walk_done;  // per thread, the TLB ended a walk
  output wire sq_rei_valid;
  input wire sq_rei_ready;
  output wire [LK_TID_W-1:0] sq_rei_thread;
  output wire [IW-1:0] sq_rei_sq;
  output wire [LK_VA_W-1:0] sq_rei_va;
  output wire [LK_SIZE_W-1:0] sq_rei_size;

  // STORE-DATA PIPE
  input wire std_valid;
  input wire [LK_TID_W-1:0] std_thread;
  input wire [IW-1:0] std_sq;
  input wire [LK_XLEN-1:0] std_data;
  output reg [LK_THREADS-1:0] sq_std_ready;
  output reg sq_wake_std_valid;
  output reg [LK_TID_W-1:0] sq_wake_std_thread;
  output reg [LK_ROB_W-1:0] sq_wake_std_rob;

  // COMMIT
  input wire [LK_CMT_LANES-1:0] cmt_valid;
  input wire [LK_CMT_LANES*LK_TID_W-1:0] cmt_thread;
  // The commit ROB id is compared with the entry only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_CMT_LANES*LK_ROB_W-1:0] cmt_rob;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LK_CMT_LANES*LK_KIND_W-1:0] cmt_kind;

  // RELEASE
  output wire sq_rel_valid;
  input wire [LK_THREADS-1:0] sq_rel_ready;  // per thread, room for one entry
  input wire [LK_THREADS-1:0] sq_rel_pair_ready;  // per thread, room for two
  output wire [LK_TID_W-1:0] sq_rel_thread;
  output wire [LK_KIND_W-1:0] sq_rel_kind;
  output wire [LK_AMO_OP_W-1:0] sq_rel_amo_op;
  output wire sq_rel_aq;
  output wire [LK_ROB_W-1:0] sq_rel_rob;
  output wire [LK_SIZE_W-1:0] sq_rel_size;
  output wire [PA_WORD_W-1:0] sq_rel_word0;
  output wire [LK_WORD_BYTES-1:0] sq_rel_mask0;
  output wire [PA_WORD_W-1:0] sq_rel_word1;
  output wire [LK_WORD_BYTES-1:0] sq_rel_mask1;
  output wire [LK_XLEN-1:0] sq_rel_data;

  // FLUSH AND FREE
  input wire [LK_THREADS-1:0] kill_valid;  // core flush per thread
  input wire [LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;  // violation per thread
  input wire [LK_ROB_W-1:0] viol_rob;
  output reg [N-1:0] sq_free;

  // EVENTS
  input wire sb_drain_valid;
  input wire [LK_TID_W-1:0] sb_drain_thread;
  input wire [LK_ROB_W-1:0] sb_drain_rob;
  output reg sq_wake_drain_valid;
  output reg [LK_TID_W-1:0] sq_wake_drain_thread;
  output reg [LK_ROB_W-1:0] sq_wake_drain_rob;
  output wire [LK_THREADS-1:0] sq_order_busy;

  // FORWARDING EXPORT
  output wire [N-1:0] sq_fwd_valid;
  output wire [N*LK_TID_W-1:0] sq_fwd_thread;
  output wire [N*LK_KIND_W-1:0] sq_fwd_kind;
  output wire [N*LK_ROB_W-1:0] sq_fwd_rob;
  output wire [N-1:0] sq_fwd_committed;
  output wire [N-1:0] sq_fwd_offv;
  output wire [N*WORD_IDX_W-1:0] sq_fwd_word;
  output wire [N*LK_WORD_OFF_W-1:0] sq_fwd_lane;
  output wire [N*LK_WORD_BYTES-1:0] sq_fwd_mask0;
  output wire [N*LK_WORD_BYTES-1:0] sq_fwd_mask1;
  output wire [N-1:0] sq_fwd_pav0;
  output wire [N-1:0] sq_fwd_pav1;
  output wire [N*LK_PPN_W-1:0] sq_fwd_frame0;
  output wire [N*LK_PPN_W-1:0] sq_fwd_frame1;
  output wire [N-1:0] sq_fwd_datav;
  output wire [N*LK_XLEN-1:0] sq_fwd_data;
  output wire [N*N-1:0] sq_fwd_younger;

  // ENTRY STATE
  wire [N-1:0] valid;
  wire [N-1:0] linger;
  wire [LK_TID_W-1:0] thread[0:N-1];
  wire [LK_KIND_W-1:0] kind[0:N-1];
  wire [LK_AMO_OP_W-1:0] amo_op[0:N-1];
  wire [N-1:0] aq;
  wire [LK_ROB_W-1:0] rob[0:N-1];
  wire [N-1:0] committed;
  // Walk wait, exception and ring counts are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] walk_wait;
  wire [N-1:0] exc;
  wire [LK_SQ_CNT_W-1:0] ring_count[0:LK_THREADS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LK_VA_W-1:0] va[0:N-1];
  wire [LK_SIZE_W-1:0] size[0:N-1];
  wire [LK_WORD_BYTES-1:0] mask0[0:N-1];
  wire [LK_WORD_BYTES-1:0] mask1[0:N-1];
  wire [N-1:0] offv;
  wire [N-1:0] pav0;
  wire [N-1:0] pav1;
  wire [LK_PPN_W-1:0] frame0[0:N-1];
  wire [LK_PPN_W-1:0] frame1[0:N-1];
  wire [N-1:0] rei;
  wire [N-1:0] in_pass;
  wire [N-1:0] datav;
  wire [LK_XLEN-1:0] data[0:N-1];
  wire [N-1:0] leave_ok;
  wire [N-1:0] two_lines;
  wire [N*LK_AMO_OP_W-1:0] entry_amo_op;
  wire [N*LK_SIZE_W-1:0] entry_size;
  wire [N*LK_VA_W-1:0] entry_va;
  wire [N*LK_PAGE_OFF_W-1:0] entry_offset;
  wire [N*N-1:0] younger;

  // ENTRY STROBES
  wire [N-1:0] alloc_we_entry;
  wire [N-1:0] kill;
  wire [N-1:0] commit_we_entry;
  wire [N-1:0] release_we_entry;
  wire [N-1:0] s1_we_entry;
  wire [N-1:0] s2_we_entry;
  wire [N-1:0] rei_take_entry;
  wire [N-1:0] std_we_entry;

  integer lane;
  integer entry;
  integer thread_index;
  genvar index;

  // ALLOCATION LANE
  // The fields are an AND-OR of the lanes, because at most one lane writes the SQ. Each lane is
  // checked against its thread's kill before the write enables arrive.
  reg [LK_ALLOC_LANES-1:0] alloc_lane_we;
  reg [LK_ALLOC_LANES-1:0] alloc_lane_killed;
  reg alloc_any;
  reg [IW-1:0] alloc_index;
  reg [LK_TID_W-1:0] alloc_lane_thread;
  reg [LK_KIND_W-1:0] alloc_lane_kind;
  reg [LK_AMO_OP_W-1:0] alloc_lane_amo_op;
  reg alloc_lane_aq;
  reg [LK_ROB_W-1:0] alloc_lane_rob;
  reg [LK_TID_W-1:0] lane_thread;
  reg alloc_killed;
  wire alloc_do;

  always @(*) begin
    alloc_any = 1'b0;
    alloc_killed = 1'b0;
    alloc_index = {IW{1'b0}};
    alloc_lane_thread = {LK_TID_W{1'b0}};
    alloc_lane_kind = {LK_KIND_W{1'b0}};
    alloc_lane_amo_op = {LK_AMO_OP_W{1'b0}};
    alloc_lane_aq = 1'b0;
    alloc_lane_rob = {LK_ROB_W{1'b0}};
    for (lane = 0; lane < LK_ALLOC_LANES; lane = lane + 1) begin
      lane_thread = alloc_thread[lane*LK_TID_W+:LK_TID_W];
      alloc_lane_we[lane] = alloc_valid[lane] && alloc_sq_we[lane];
      alloc_lane_killed[lane] = lk_rob_killed(
        alloc_rob[lane*LK_ROB_W+:LK_ROB_W],
        kill_valid[lane_thread],
        kill_rob,
        viol_kill[lane_thread],
        viol_rob
      );
      alloc_any = alloc_any | alloc_lane_we[lane];
      alloc_killed = alloc_killed | (alloc_lane_we[lane] & alloc_lane_killed[lane]);
      alloc_index = alloc_index | ({IW{alloc_lane_we[lane]}} & alloc_sq[lane*IW+:IW]);
      alloc_lane_thread = alloc_lane_thread | ({LK_TID_W{alloc_lane_we[lane]}} & lane_thread);
      alloc_lane_kind = alloc_lane_kind |
          ({LK_KIND_W{alloc_lane_we[lane]}} & alloc_kind[lane*LK_KIND_W+:LK_KIND_W]);
      alloc_lane_amo_op = alloc_lane_amo_op |
          ({LK_AMO_OP_W{alloc_lane_we[lane]}} & alloc_amo_op[lane*LK_AMO_OP_W+:LK_AMO_OP_W]);
      alloc_lane_aq = alloc_lane_aq | (alloc_lane_we[lane] & alloc_aq[lane]);
      alloc_lane_rob = alloc_lane_rob |
          ({LK_ROB_W{alloc_lane_we[lane]}} & alloc_rob[lane*LK_ROB_W+:LK_ROB_W]);
    end
  end

  assign alloc_do = alloc_any && !alloc_killed;

  // Each lane's index is decoded before its write enable selects it.
  reg [N-1:0] alloc_onehot;

  always @(*) begin
    alloc_onehot = {N{1'b0}};
    for (lane = 0; lane < LK_ALLOC_LANES; lane = lane + 1) begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (alloc_lane_we[lane] && alloc_sq[lane*IW+:IW] == entry[IW-1:0])
          alloc_onehot[entry] = 1'b1;
      end
    end
  end

  // COMMIT LANE
  reg commit_any;
  reg [LK_TID_W-1:0] commit_thread;
  wire [IW-1:0] commit_index;

  always @(*) begin
    commit_any = 1'b0;
    commit_thread = {LK_TID_W{1'b0}};
    for (lane = LK_CMT_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (cmt_valid[lane] && (cmt_kind[lane*LK_KIND_W+:LK_KIND_W] != LK_KIND_LOAD)) begin
        commit_any = 1'b1;
        commit_thread = cmt_thread[lane*LK_TID_W+:LK_TID_W];
      end
    end
  end

  // FLUSH KILL
  // Both threads can be killed in one cycle, each from its own ROB id.
  reg [LK_SQ_CNT_W-1:0] kill_count[0:LK_THREADS-1];

  generate
    for (index = 0; index < N; index = index + 1) begin : g_kill
      assign kill[index] = valid[index] && !committed[index] && lk_rob_killed(
          rob[index], kill_valid[thread[index]], kill_rob, viol_kill[thread[index]], viol_rob
      );
    end
  endgenerate

  // The kill mask is registered and counted in the next cycle, when the ring rolls back its
  // tail. A killed entry keeps its thread until it is handed out again, two cycles after the
  // kill at the earliest.
  reg [N-1:0] kill_q;
  reg [LK_THREADS-1:0] kill_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q       <= {N{1'b0}};
      kill_valid_q <= {LK_THREADS{1'b0}};
    end else begin
      kill_q       <= kill;
      kill_valid_q <= kill_valid | viol_kill;
    end
  end

  // One population count per thread over a fixed mask keeps the sum a balanced tree.
  always @(*) begin
    for (thread_index = 0; thread_index < LK_THREADS; thread_index = thread_index + 1) begin
      kill_count[thread_index] = {LK_SQ_CNT_W{1'b0}};
      for (entry = 0; entry < N; entry = entry + 1) begin
        kill_count[thread_index] = kill_count[thread_index] +
            {{(LK_SQ_CNT_W - 1) {1'b0}}, kill_q[entry] && (thread[entry] == thread_index[LK_TID_W-1:0])};
      end
    end
  end

  // RINGS
  wire [N-1:0] head_onehot[0:LK_THREADS-1];
  wire [IW-1:0] ring_commit_index[0:LK_THREADS-1];
  wire [LK_SQ_CNT_W-1:0] ring_committed[0:LK_THREADS-1];
  wire [LK_THREADS*N-1:0] head_onehot_flat;
  wire [LK_THREADS-1:0] head_ready;
  wire [LK_THREADS-1:0] ring_pop;
  wire release_thread;
  wire release_fire;
  wire [N-1:0] release_onehot;

  generate
    for (index = 0; index < LK_THREADS; index = index + 1) begin : g_ring
      lk_sq_ring #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_ring (
          .clk            (clk),
          .rst_n          (rst_n),
          .push           (alloc_do && (alloc_lane_thread == index)),
          .push_write     (alloc_any && (alloc_lane_thread == index)),
          .push_index     (alloc_index),
          .push_onehot    (alloc_onehot),
          .commit         (commit_any && (commit_thread == index)),
          .pop            (ring_pop[index]),
          .rollback       (kill_valid_q[index]),
          .rollback_count (kill_count[index]),
          .head_onehot    (head_onehot[index]),
          .commit_index   (ring_commit_index[index]),
          .count          (ring_count[index]),
          .committed_count(ring_committed[index])
      );

      assign head_ready[index] = (ring_committed[index] != {LK_SQ_CNT_W{1'b0}}) &&
          (|(head_onehot[index] & leave_ok));
      assign head_onehot_flat[index*N+:N] = head_onehot[index];
      assign ring_pop[index] = release_fire && (release_thread == index);
    end
  endgenerate

  assign commit_index = ring_commit_index[commit_thread];

  // PAGE NUMBER OF THE S1 VA
  // The page number is written into the entries from a register one cycle after S1, because
  // the high VA bits leave the address adder last. Only re-issue reads it, after the walk.
  reg [N-1:0] page_we_q;
  reg [LK_VA_W-LK_PAGE_OFF_W-1:0] page_va_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) page_we_q <= {N{1'b0}};
    else page_we_q <= s1_we_entry;
  end

  always @(posedge clk) begin
    if (sta_s1_valid) page_va_q <= sta_s1_va[LK_VA_W-1:LK_PAGE_OFF_W];
  end

  // RELEASE
  lk_sq_release #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .head_ready       (head_ready),
      .head_onehot      (head_onehot_flat),
      .two_lines        (two_lines),
      .entry_thread     (sq_fwd_thread),
      .entry_kind       (sq_fwd_kind),
      .entry_amo_op     (entry_amo_op),
      .entry_aq         (aq),
      .entry_rob        (sq_fwd_rob),
      .entry_size       (entry_size),
      .entry_offset     (entry_offset),
      .entry_frame0     (sq_fwd_frame0),
      .entry_frame1     (sq_fwd_frame1),
      .entry_mask0      (sq_fwd_mask0),
      .entry_mask1      (sq_fwd_mask1),
      .entry_data       (sq_fwd_data),
      .release_fire     (release_fire),
      .release_thread   (release_thread),
      .release_onehot   (release_onehot),
      .sq_rel_valid     (sq_rel_valid),
      .sq_rel_ready     (sq_rel_ready),
      .sq_rel_pair_ready(sq_rel_pair_ready),
      .sq_rel_thread    (sq_rel_thread),
      .sq_rel_kind      (sq_rel_kind),
      .sq_rel_amo_op    (sq_rel_amo_op),
      .sq_rel_aq        (sq_rel_aq),
      .sq_rel_rob       (sq_rel_rob),
      .sq_rel_size      (sq_rel_size),
      .sq_rel_word0     (sq_rel_word0),
      .sq_rel_mask0     (sq_rel_mask0),
      .sq_rel_word1     (sq_rel_word1),
      .sq_rel_mask1     (sq_rel_mask1),
      .sq_rel_data      (sq_rel_data)
  );

  // RE-ISSUE
  wire rei_load;
  wire [N-1:0] rei_grant;
  // The kill of the re-issue register is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rei_killed;
  /* verilator lint_on UNUSEDSIGNAL */

  lk_sq_reissue #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_reissue (
      .clk          (clk),
      .rst_n        (rst_n),
      .rei          (rei),
      .valid        (valid),
      .in_pass      (in_pass),
      .committed    (committed),
      .younger      (younger),
      .entry_thread (sq_fwd_thread),
      .entry_rob    (sq_fwd_rob),
      .entry_va     (entry_va),
      .entry_size   (entry_size),
      .kill_valid   (kill_valid),
      .kill_rob     (kill_rob),
      .viol_kill    (viol_kill),
      .viol_rob     (viol_rob),
      .rei_load     (rei_load),
      .rei_grant    (rei_grant),
      .rei_killed   (rei_killed),
      .sq_rei_valid (sq_rei_valid),
      .sq_rei_ready (sq_rei_ready),
      .sq_rei_thread(sq_rei_thread),
      .sq_rei_sq    (sq_rei_sq),
      .sq_rei_va    (sq_rei_va),
      .sq_rei_size  (sq_rei_size)
  );
  // STORE DATA
  wire std_accept;

  reg [LK_ROB_W-1:0] std_rob;

  assign std_accept = std_valid && sq_std_ready[std_thread];

  always @(*) begin
    std_rob = {LK_ROB_W{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (std_we_entry[entry]) std_rob = std_rob | rob[entry];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_std_ready <= {LK_THREADS{1'b0}};
      sq_wake_std_valid <= 1'b0;
      sq_wake_std_thread <= {LK_TID_W{1'b0}};
      sq_wake_std_rob <= {LK_ROB_W{1'b0}};
    end else begin
      sq_std_ready <= {LK_THREADS{1'b1}};
      sq_wake_std_valid <= |std_we_entry;
      sq_wake_std_thread <= std_thread;
      sq_wake_std_rob <= std_rob;
    end
  end

  // DRAIN EVENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_wake_drain_valid <= 1'b0;
      sq_wake_drain_thread <= {LK_TID_W{1'b0}};
      sq_wake_drain_rob <= {LK_ROB_W{1'b0}};
    end else begin
      sq_wake_drain_valid <= sb_drain_valid;
      sq_wake_drain_thread <= sb_drain_thread;
      sq_wake_drain_rob <= sb_drain_rob;
    end
  end

  // FREES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sq_free <= {N{1'b0}};
    else sq_free <= release_we_entry | kill | (alloc_killed ? alloc_onehot : {N{1'b0}});
  end

  // AGE MATRIX
  lk_sq_age #(
      .ENTRIES(N)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_we    (alloc_any),
      .alloc_onehot(alloc_onehot),
      .present     (valid | linger),
      .younger     (younger)
  );

  // ENTRIES
  generate
    for (index = 0; index < N; index = index + 1) begin : g_entry
      assign alloc_we_entry[index] = alloc_onehot[index];
      assign commit_we_entry[index] = commit_any && (commit_index == index);
      assign release_we_entry[index] = release_fire && release_onehot[index];
      assign s1_we_entry[index] = sta_s1_valid && (sta_s1_sq == index);
      assign s2_we_entry[index] = sta_s2_valid && (sta_s2_sq == index);
      assign rei_take_entry[index] = rei_load && rei_grant[index];
      assign std_we_entry[index] = std_accept && (std_sq == index) && valid[index] && !kill[index];

      lk_sq_entry #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_entry (
          .clk         (clk),
          .rst_n       (rst_n),
          .alloc_we    (alloc_we_entry[index]),
          .alloc_kill  (alloc_killed),
          .alloc_thread(alloc_lane_thread),
          .alloc_kind  (alloc_lane_kind),
          .alloc_amo_op(alloc_lane_amo_op),
          .alloc_aq    (alloc_lane_aq),
          .alloc_rob   (alloc_lane_rob),
          .kill        (kill[index]),
          .commit_we   (commit_we_entry[index]),
          .release_we  (release_we_entry[index]),
          .s1_we       (s1_we_entry[index]),
          .s1_va       (sta_s1_va),
          .s1_size     (sta_s1_size),
          .page_we     (page_we_q[index]),
          .page_va     (page_va_q),
          .s2_we       (s2_we_entry[index]),
          .s2_half     (sta_s2_half),
          .s2_miss     (sta_s2_miss),
          .s2_fault    (sta_s2_fault),
          .s2_frame    (sta_s2_frame),
          .walk_done   (walk_done),
          .rei_take    (rei_take_entry[index]),
          .std_we      (std_we_entry[index]),
          .std_data    (std_data),
          .valid       (valid[index]),
          .linger      (linger[index]),
          .thread      (thread[index]),
          .kind        (kind[index]),
          .amo_op      (amo_op[index]),
          .aq          (aq[index]),
          .rob         (rob[index]),
          .committed   (committed[index]),
          .va          (va[index]),
          .size        (size[index]),
          .mask0       (mask0[index]),
          .mask1       (mask1[index]),
          .offv        (offv[index]),
          .pav0        (pav0[index]),
          .pav1        (pav1[index]),
          .frame0      (frame0[index]),
          .frame1      (frame1[index]),
          .walk_wait   (walk_wait[index]),
          .rei         (rei[index]),
          .in_pass     (in_pass[index]),
          .exc         (exc[index]),
          .datav       (datav[index]),
          .data        (data[index]),
          .leave_ok    (leave_ok[index])
      );

      // A store whose halves fall in two lines takes two store buffer entries.
      assign two_lines[index] = offv[index] && (mask1[index] != {LK_WORD_BYTES{1'b0}}) &&
          ((&va[index][LK_LINE_OFF_W-1:LK_WORD_OFF_W]) || (frame0[index] != frame1[index]));

      assign entry_amo_op[index*LK_AMO_OP_W+:LK_AMO_OP_W] = amo_op[index];
      assign entry_size[index*LK_SIZE_W+:LK_SIZE_W] = size[index];
      assign entry_va[index*LK_VA_W+:LK_VA_W] = va[index];
      assign entry_offset[index*LK_PAGE_OFF_W+:LK_PAGE_OFF_W] = va[index][LK_PAGE_OFF_W-1:0];

      // Forwarding export
      assign sq_fwd_valid[index] = valid[index] || linger[index];
      assign sq_fwd_thread[index*LK_TID_W+:LK_TID_W] = thread[index];
      assign sq_fwd_kind[index*LK_KIND_W+:LK_KIND_W] = kind[index];
      assign sq_fwd_rob[index*LK_ROB_W+:LK_ROB_W] = rob[index];
      assign sq_fwd_committed[index] = committed[index];
      assign sq_fwd_offv[index] = offv[index];
      assign sq_fwd_word[index*WORD_IDX_W+:WORD_IDX_W] = va[index][LK_PAGE_OFF_W-1:LK_WORD_OFF_W];
      assign sq_fwd_lane[index*LK_WORD_OFF_W+:LK_WORD_OFF_W] = va[index][LK_WORD_OFF_W-1:0];
      assign sq_fwd_mask0[index*LK_WORD_BYTES+:LK_WORD_BYTES] = mask0[index];
      assign sq_fwd_mask1[index*LK_WORD_BYTES+:LK_WORD_BYTES] = mask1[index];
      assign sq_fwd_pav0[index] = pav0[index];
      assign sq_fwd_pav1[index] = pav1[index];
      assign sq_fwd_frame0[index*LK_PPN_W+:LK_PPN_W] = frame0[index];
      assign sq_fwd_frame1[index*LK_PPN_W+:LK_PPN_W] = frame1[index];
      assign sq_fwd_datav[index] = datav[index];
      assign sq_fwd_data[index*LK_XLEN+:LK_XLEN] = data[index];
    end
  endgenerate

  assign sq_fwd_younger = younger;

  // ORDERING OPS
  reg [LK_THREADS-1:0] order_busy;

  always @(*) begin
    order_busy = {LK_THREADS{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      if ((valid[entry] || linger[entry]) &&
          ((kind[entry] == LK_KIND_FENCE) ||
           (aq[entry] && (kind[entry] == LK_KIND_LR || kind[entry] == LK_KIND_SC ||
                          kind[entry] == LK_KIND_AMO))))
        order_busy[thread[entry]] = 1'b1;
    end
  end

  assign sq_order_busy = order_busy;

endmodule
