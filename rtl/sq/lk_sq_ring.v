// Program-order ring of one thread's store queue entries.
module lk_sq_ring #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    push,
    push_index,
    commit,
    pop,
    rollback,
    rollback_count,

    head_index,
    commit_index,
    count,
    committed_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = LK_SQ_CAP;
  localparam PTR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam SUM_W = LK_SQ_CNT_W + 1;
  localparam integer LAST_SLOT_INT = SLOTS - 1;
  localparam integer SLOTS_INT = SLOTS;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_INT[PTR_W-1:0];
  localparam [SUM_W-1:0] SLOTS_WIDE = SLOTS_INT[SUM_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire push;
  input wire [LK_SQ_IDX_W-1:0] push_index;
  input wire commit;
  input wire pop;
  input wire rollback;
  input wire [LK_SQ_CNT_W-1:0] rollback_count;

  output wire [LK_SQ_IDX_W-1:0] head_index;
  output wire [LK_SQ_IDX_W-1:0] commit_index;
  output reg [LK_SQ_CNT_W-1:0] count;
  output reg [LK_SQ_CNT_W-1:0] committed_count;

  reg  [LK_SQ_IDX_W-1:0] slot_q       [0:SLOTS-1];
  reg  [      PTR_W-1:0] head_q;
  reg  [      PTR_W-1:0] commit_q;
  reg  [      PTR_W-1:0] tail_q;

  // POINTER ARITHMETIC
  wire [      SUM_W-1:0] tail_back;
  wire [      PTR_W-1:0] tail_rolled;
  wire [LK_SQ_CNT_W-1:0] rolled_count;

  function automatic [PTR_W-1:0] next_slot;
    input [PTR_W-1:0] slot;
    begin
      if (slot == LAST_SLOT) next_slot = {PTR_W{1'b0}};
      else next_slot = slot + 1'b1;
    end
  endfunction

  assign rolled_count = rollback ? rollback_count : {LK_SQ_CNT_W{1'b0}};
  assign tail_back = {{(SUM_W - PTR_W) {1'b0}}, tail_q} + SLOTS_WIDE - {1'b0, rolled_count};
  assign tail_rolled = (tail_back >= SLOTS_WIDE) ?
      tail_back[PTR_W-1:0] - SLOTS_WIDE[PTR_W-1:0] : tail_back[PTR_W-1:0];

  // SLOT READS
  reg [LK_SQ_IDX_W-1:0] head_read;
  reg [LK_SQ_IDX_W-1:0] commit_read;
  integer slot;

  always @(*) begin
    head_read   = {LK_SQ_IDX_W{1'b0}};
    commit_read = {LK_SQ_IDX_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (head_q == slot[PTR_W-1:0]) head_read = head_read | slot_q[slot];
      if (commit_q == slot[PTR_W-1:0]) commit_read = commit_read | slot_q[slot];
    end
  end

  assign head_index   = head_read;
  assign commit_index = commit_read;

  // POINTERS AND COUNTS
  // A push and a rollback of one thread never meet, because an alloc lane of a killed
  // thread is always younger than the kill and is killed instead of pushed. Keeping the
  // push at the old tail takes the population count off the slot write path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q          <= {PTR_W{1'b0}};
      commit_q        <= {PTR_W{1'b0}};
      tail_q          <= {PTR_W{1'b0}};
      count           <= {LK_SQ_CNT_W{1'b0}};
      committed_count <= {LK_SQ_CNT_W{1'b0}};
    end else begin
      if (pop) head_q <= next_slot(head_q);
      if (commit) commit_q <= next_slot(commit_q);
      if (push) tail_q <= next_slot(tail_q);
      else tail_q <= tail_rolled;
      count <= count + {{(LK_SQ_CNT_W - 1) {1'b0}}, push} -
          {{(LK_SQ_CNT_W - 1) {1'b0}}, pop} - rolled_count;
      committed_count <= committed_count + {{(LK_SQ_CNT_W - 1) {1'b0}}, commit} -
          {{(LK_SQ_CNT_W - 1) {1'b0}}, pop};
    end
  end

  // SLOTS
  genvar write_slot;

  generate
    for (write_slot = 0; write_slot < SLOTS; write_slot = write_slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (push && (tail_q == write_slot)) slot_q[write_slot] <= push_index;
      end
    end
  endgenerate

endmodule
