// Release of committed SQ stores into the store buffer.
module lk_sb_release #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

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

    epoch,
    ent_valid,
    ent_thread,
    ent_line,
    ent_epoch,
    ent_open,
    ent_locked,
    ent_banks,
    done,

    r1_valid,
    r1_thread,
    r1_kind,
    r1_amo_op,
    r1_aq,
    r1_rob,
    r1_size,
    r1_fence,
    r1_ordering,
    r1_epoch,
    r1_line_data,
    line_a,
    line_b,
    mask_a,
    mask_b,
    merge_a,
    merge_b,
    alloc_a,
    alloc_b,
    close,
    r1_hit,
    older,
    same_line
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SB_EPOCH_W = 2;
  localparam B = LK_SB_ENTRIES;
  localparam LW = LK_LINE_W;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam DATA_W = 8 * LK_LINE_BYTES;
  localparam CNT_W = LK_SB_IDX_W + 1;
  localparam [CNT_W-1:0] THREAD_MAX = LK_SB_THREAD_MAX;
  localparam ROOM_N = 6;  // amounts 0 to 5
  localparam ROOM_W = 3;

  input wire clk;
  input wire rst_n;

  // SQ RELEASE
  input wire sq_rel_valid;
  output reg [LK_THREADS-1:0] sq_rel_ready;
  output reg [LK_THREADS-1:0] sq_rel_pair_ready;
  input wire [LK_TID_W-1:0] sq_rel_thread;
  input wire [LK_KIND_W-1:0] sq_rel_kind;
  input wire [LK_AMO_OP_W-1:0] sq_rel_amo_op;
  input wire sq_rel_aq;
  input wire [LK_ROB_W-1:0] sq_rel_rob;
  input wire [LK_SIZE_W-1:0] sq_rel_size;
  input wire [WORD_W-1:0] sq_rel_word0;
  input wire [LK_WORD_BYTES-1:0] sq_rel_mask0;
  input wire [WORD_W-1:0] sq_rel_word1;
  input wire [LK_WORD_BYTES-1:0] sq_rel_mask1;
  input wire [LK_XLEN-1:0] sq_rel_data;

  // ENTRY STATE
  input wire [LK_THREADS*SB_EPOCH_W-1:0] epoch;  // current fence epoch per thread
  input wire [B-1:0] ent_valid;
  input wire [B-1:0] ent_thread;
  input wire [B*LW-1:0] ent_line;
  input wire [B*SB_EPOCH_W-1:0] ent_epoch;
  input wire [B-1:0] ent_open;
  input wire [B-1:0] ent_locked;  // lock requested or granted, write not sent
  input wire [B*LK_BANKS-1:0] ent_banks;  // doublewords with any byte
  input wire [B-1:0] done;

  // RELEASE BEING APPLIED
  output reg r1_valid;
  output reg [LK_TID_W-1:0] r1_thread;
  output reg [LK_KIND_W-1:0] r1_kind;
  output reg [LK_AMO_OP_W-1:0] r1_amo_op;
  output reg r1_aq;
  output reg [LK_ROB_W-1:0] r1_rob;
  output reg [LK_SIZE_W-1:0] r1_size;
  output wire r1_fence;
  output wire r1_ordering;
  output wire [SB_EPOCH_W-1:0] r1_epoch;
  output wire [DATA_W-1:0] r1_line_data;
  output wire [LW-1:0] line_a;
  output wire [LW-1:0] line_b;
  output wire [LK_LINE_BYTES-1:0] mask_a;
  output wire [LK_LINE_BYTES-1:0] mask_b;
  output wire [B-1:0] merge_a;
  output wire [B-1:0] merge_b;
  output wire [B-1:0] alloc_a;
  output wire [B-1:0] alloc_b;
  output wire [B-1:0] close;
  output wire [B-1:0] r1_hit;

  // MATRICES
  output wire [B*B-1:0] older;  // row e marks the entries older than e
  output wire [B*B-1:0] same_line;

  integer i;
  integer slot;
  genvar e;

  // Pairwise adder tree, to avoid a ripple of one adder per entry. B must be a power of two.
  function [CNT_W-1:0] count_ones;
    input [B-1:0] bits;
    reg [B*CNT_W-1:0] partial;
    integer width;
    integer index;
    begin
      partial = {B * CNT_W{1'b0}};
      for (index = 0; index < B; index = index + 1)
      partial[index*CNT_W+:CNT_W] = {{(CNT_W - 1) {1'b0}}, bits[index]};
      for (width = B >> 1; width > 0; width = width >> 1) begin
        for (index = 0; index < width; index = index + 1) begin
          partial[index*CNT_W+:CNT_W] = partial[2*index*CNT_W+:CNT_W] +
              partial[(2*index+1)*CNT_W+:CNT_W];
        end
      end
      count_ones = partial[CNT_W-1:0];
    end
  endfunction

  // RELEASE REGISTER
  reg [WORD_W-1:0] r1_word0;
  reg [LK_WORD_BYTES-1:0] r1_mask0;
  reg [WORD_W-1:0] r1_word1;
  reg [LK_WORD_BYTES-1:0] r1_mask1;
  reg [LK_XLEN-1:0] r1_data;

  reg r1_two_lines;  // compared when taken, to keep it off the drain pick

  wire release_fire = sq_rel_valid && sq_rel_ready[sq_rel_thread];
  wire in_split = (sq_rel_mask1 != {LK_WORD_BYTES{1'b0}}) &&
      (sq_rel_word1[WORD_W-1:3] != sq_rel_word0[WORD_W-1:3]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_valid <= 1'b0;
    else r1_valid <= release_fire;
  end

  always @(posedge clk) begin
    if (release_fire) begin
      r1_thread <= sq_rel_thread;
      r1_kind <= sq_rel_kind;
      r1_amo_op <= sq_rel_amo_op;
      r1_aq <= sq_rel_aq;
      r1_rob <= sq_rel_rob;
      r1_size <= sq_rel_size;
      r1_word0 <= sq_rel_word0;
      r1_mask0 <= sq_rel_mask0;
      r1_word1 <= sq_rel_word1;
      r1_mask1 <= sq_rel_mask1;
      r1_data <= sq_rel_data;
      r1_two_lines <= in_split;
    end
  end

  // RELEASE DECODE
  wire r1_store = (r1_kind == LK_KIND_STORE);
  wire r1_atomic = !r1_fence && !r1_store;
  wire [2:0] word_a = r1_word0[2:0];
  wire [2:0] word_b = r1_word1[2:0];
  wire [LK_LINE_BYTES-1:0] half_mask_a = {{(LK_LINE_BYTES - 8) {1'b0}}, r1_mask0} << (8 * word_a);
  wire [LK_LINE_BYTES-1:0] half_mask_b = {{(LK_LINE_BYTES - 8) {1'b0}}, r1_mask1} << (8 * word_b);
  wire update_a = r1_valid && !r1_fence;
  wire update_b = r1_valid && !r1_fence && r1_two_lines;

  assign r1_fence = (r1_kind == LK_KIND_FENCE);
  assign r1_ordering = r1_fence || (r1_atomic && r1_aq);
  assign line_a = r1_word0[WORD_W-1:LK_LINE_OFF_W-LK_WORD_OFF_W];
  assign line_b = r1_word1[WORD_W-1:LK_LINE_OFF_W-LK_WORD_OFF_W];
  assign mask_a = half_mask_a | (r1_two_lines ? {LK_LINE_BYTES{1'b0}} : half_mask_b);
  assign mask_b = half_mask_b;
  assign r1_line_data = {LK_WORDS_PER_LINE{r1_data}};
  assign r1_epoch = epoch[r1_thread*SB_EPOCH_W+:SB_EPOCH_W];

  // DOUBLEWORDS OF EACH LINE UPDATE
  // A locked entry has read every doubleword it had when it was picked, so it can take
  // bytes there and whole new doublewords, but not part of a new one.
  wire [LK_BANKS-1:0] unread_a;
  wire [LK_BANKS-1:0] unread_b;

  generate
    for (e = 0; e < LK_BANKS; e = e + 1) begin : g_word
      wire [7:0] bytes_a = mask_a[8*e+:8];
      wire [7:0] bytes_b = mask_b[8*e+:8];
      assign unread_a[e] = (|bytes_a) && !(&bytes_a);
      assign unread_b[e] = (|bytes_b) && !(&bytes_b);
    end
  endgenerate

  // LINE COMPARES
  // The lines of the incoming store are compared a cycle early, with the entries as they
  // will be when it sits in the release register. Only the allocation and the write done of
  // this cycle change an entry's line or valid, so the compare needs no other term. This
  // keeps the line compare off the merge, allocation and drain choice paths.
  wire [LW-1:0] in_line_a = sq_rel_word0[WORD_W-1:LK_LINE_OFF_W-LK_WORD_OFF_W];
  wire [LW-1:0] in_line_b = sq_rel_word1[WORD_W-1:LK_LINE_OFF_W-LK_WORD_OFF_W];
  wire a_to_a = (line_a == in_line_a);
  wire b_to_a = (line_b == in_line_a);
  wire a_to_b = (line_a == in_line_b);
  wire b_to_b = (line_b == in_line_b);
  reg [B-1:0] hit_a_q;
  reg [B-1:0] hit_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_a_q <= {B{1'b0}};
      hit_b_q <= {B{1'b0}};
    end else begin
      for (i = 0; i < B; i = i + 1) begin
        if (alloc_a[i]) begin
          hit_a_q[i] <= a_to_a;
          hit_b_q[i] <= a_to_b;
        end else if (alloc_b[i]) begin
          hit_a_q[i] <= b_to_a;
          hit_b_q[i] <= b_to_b;
        end else begin
          hit_a_q[i] <= ent_valid[i] && !done[i] && (ent_line[i*LW+:LW] == in_line_a);
          hit_b_q[i] <= ent_valid[i] && !done[i] && (ent_line[i*LW+:LW] == in_line_b);
        end
      end
    end
  end

  generate
    for (e = 0; e < B; e = e + 1) begin : g_compare
      wire mergeable = ent_open[e] && (ent_thread[e] == r1_thread) &&
          (ent_epoch[e*SB_EPOCH_W+:SB_EPOCH_W] == r1_epoch) && r1_store;
      wire [LK_BANKS-1:0] banks = ent_banks[e*LK_BANKS+:LK_BANKS];
      wire fits_a = !ent_locked[e] || !(|(unread_a & ~banks));
      wire fits_b = !ent_locked[e] || !(|(unread_b & ~banks));
      assign merge_a[e] = update_a && hit_a_q[e] && mergeable && fits_a;
      assign merge_b[e] = update_b && hit_b_q[e] && mergeable && fits_b;
      assign close[e] = (update_a && hit_a_q[e] && mergeable && !fits_a) ||
          (update_b && hit_b_q[e] && mergeable && !fits_b);
    end
  endgenerate

  assign r1_hit = ({B{update_a}} & hit_a_q) | ({B{update_b}} & hit_b_q);

  // FREE ENTRY PICKS
  // Line A takes the lowest free entry and line B the highest, so they never collide.
  // The release readies guarantee the entries.
  wire need_a = update_a && !(|merge_a);
  wire need_b = update_b && !(|merge_b);
  wire [B-1:0] free = ~ent_valid;
  wire [B-1:0] free_low = free & ~(free - 1'b1);
  reg [B-1:0] free_high;

  always @(*) begin
    free_high = {B{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (free[i]) free_high = {{(B - 1) {1'b0}}, 1'b1} << i;
    end
  end

  assign alloc_a = need_a ? free_low : {B{1'b0}};
  assign alloc_b = need_b ? free_high : {B{1'b0}};
  wire [B-1:0] alloc_we = alloc_a | alloc_b;

  // AGE AND LINE MATRICES
  reg [B-1:0] older_q[0:B-1];
  reg [B-1:0] same_line_q[0:B-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < B; i = i + 1) begin
        older_q[i] <= {B{1'b0}};
        same_line_q[i] <= {B{1'b0}};
      end
    end else begin
      for (i = 0; i < B; i = i + 1) begin
        if (alloc_a[i]) begin
          older_q[i] <= ent_valid;
          same_line_q[i] <= hit_a_q;
        end else if (alloc_b[i]) begin
          older_q[i] <= ent_valid | alloc_a;
          same_line_q[i] <= hit_b_q;
        end else begin
          older_q[i] <= older_q[i] & ~alloc_we;
          same_line_q[i] <= (same_line_q[i] & ~alloc_we) |
              (alloc_a & {B{hit_a_q[i]}}) | (alloc_b & {B{hit_b_q[i]}});
        end
      end
    end
  end

  generate
    for (e = 0; e < B; e = e + 1) begin : g_matrix
      assign older[e*B+:B] = older_q[e];
      assign same_line[e*B+:B] = same_line_q[e];
    end
  endgenerate

  // RELEASE READIES
  // Each thread's readies for the next cycle count the store being applied now and the one
  // taken now at their real need. The pair ready leaves room for two entries, which only a
  // store across two lines needs. The compares are made for every amount the two stores can
  // add (0 to 5 entries), and the late needs only pick among the results.
  wire [B-1:0] kept = ent_valid & ~done;
  wire [CNT_W-1:0] kept_free = count_ones(~kept);
  reg [B-1:0] kept_thread[0:LK_THREADS-1];
  reg [CNT_W-1:0] kept_count[0:LK_THREADS-1];

  always @(*) begin
    for (i = 0; i < LK_THREADS; i = i + 1) begin
      for (slot = 0; slot < B; slot = slot + 1) begin
        kept_thread[i][slot] = kept[slot] && (ent_thread[slot] == i[0]);
      end
      kept_count[i] = count_ones(kept_thread[i]);
    end
  end

  wire [1:0] r1_need = {1'b0, need_a} + {1'b0, need_b};
  wire [1:0] in_need = (release_fire && sq_rel_kind != LK_KIND_FENCE) ?
      (in_split ? 2'd2 : 2'd1) : 2'd0;

  // ROOM FOR EACH AMOUNT
  reg [ROOM_N-1:0] free_room;  // bit k set with more than k entries free
  reg [ROOM_N-1:0] thread_room[0:LK_THREADS-1];  // bit k set when k more stay under the cap
  integer amount;

  always @(*) begin
    for (amount = 0; amount < ROOM_N; amount = amount + 1) begin
      free_room[amount] = kept_free > amount[CNT_W-1:0];
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        thread_room[i][amount] = kept_count[i] + amount[CNT_W-1:0] < THREAD_MAX;
      end
    end
  end

  // LATE SELECT
  wire [ROOM_N-1:0] free_after_r1 = free_room >> r1_need;
  reg [ROOM_N-1:0] thread_after_r1;
  wire [ROOM_W-1:0] in_amount = {1'b0, in_need};
  reg [ROOM_W-1:0] in_add;
  reg [LK_THREADS-1:0] ready_d;
  reg [LK_THREADS-1:0] pair_ready_d;

  always @(*) begin
    for (i = 0; i < LK_THREADS; i = i + 1) begin
      thread_after_r1 = thread_room[i] >> ((r1_thread == i[LK_TID_W-1:0]) ? r1_need : 2'd0);
      in_add = (sq_rel_thread == i[LK_TID_W-1:0]) ? in_amount : {ROOM_W{1'b0}};
      ready_d[i] = free_after_r1[in_amount] && thread_after_r1[in_add];
      pair_ready_d[i] = free_after_r1[in_amount+1'b1] && thread_after_r1[in_add+1'b1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_rel_ready <= {LK_THREADS{1'b0}};
      sq_rel_pair_ready <= {LK_THREADS{1'b0}};
    end else begin
      sq_rel_ready <= ready_d;
      sq_rel_pair_ready <= pair_ready_d;
    end
  end

endmodule
