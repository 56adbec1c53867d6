// Program-order ring of one thread's store queue entries.
module lk_sq_ring #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    push,
    push_write,
    push_index,
    push_onehot,
    commit,
    pop,
    rollback,
    rollback_count,

    head_onehot,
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
  input wire push_write;  // push before the kill, writes its slot
  input wire [LK_SQ_IDX_W-1:0] push_index;
  input wire [SQ_ENTRIES-1:0] push_onehot;  // push_index decoded
  input wire commit;
  input wire pop;
  input wire rollback;
  input wire [LK_SQ_CNT_W-1:0] rollback_count;

  output reg [SQ_ENTRIES-1:0] head_onehot;  // entry in the head slot
  output wire [LK_SQ_IDX_W-1:0] commit_index;
  output wire [LK_SQ_CNT_W-1:0] count;
  output reg [LK_SQ_CNT_W-1:0] committed_count;

  reg  [LK_SQ_IDX_W-1:0] slot_q       [0:SLOTS-1];
  reg  [      PTR_W-1:0] head_q;
  reg  [      PTR_W-1:0] commit_q;
  reg  [      PTR_W-1:0] tail_q;
  reg  [LK_SQ_CNT_W-1:0] count_q;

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

  // The rollback arrives in the cycle after its kill, counted from the registered kill mask,
  // which keeps the ROB compares off the tail. Until then the killed slots are left out of the
  // count, and a push of that cycle already lands on the rolled-back tail.
  assign rolled_count = rollback ? rollback_count : {LK_SQ_CNT_W{1'b0}};
  assign tail_back = {{(SUM_W - PTR_W) {1'b0}}, tail_q} + SLOTS_WIDE - {1'b0, rolled_count};
  assign tail_rolled = (tail_back >= SLOTS_WIDE) ?
      tail_back[PTR_W-1:0] - SLOTS_WIDE[PTR_W-1:0] : tail_back[PTR_W-1:0];

  // SLOT READS
  wire [PTR_W-1:0] head_after = next_slot(head_q);
  reg [LK_SQ_IDX_W-1:0] head_read;
  reg [LK_SQ_IDX_W-1:0] after_read;
  reg [LK_SQ_IDX_W-1:0] commit_read;
  integer slot;

  always @(*) begin
    head_read   = {LK_SQ_IDX_W{1'b0}};
    after_read  = {LK_SQ_IDX_W{1'b0}};
    commit_read = {LK_SQ_IDX_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (head_q == slot[PTR_W-1:0]) head_read = head_read | slot_q[slot];
      if (head_after == slot[PTR_W-1:0]) after_read = after_read | slot_q[slot];
      if (commit_q == slot[PTR_W-1:0]) commit_read = commit_read | slot_q[slot];
    end
  end

  assign commit_index = commit_read;

  // HEAD ENTRY
  // The head entry is kept decoded in a register, so the release offer starts from flops. The
  // slot write and the head select take the push before its kill, since a killed push lands only
  // beyond the tail or in the head of an empty ring, where nothing reads it.
  reg [SQ_ENTRIES-1:0] head_read_onehot;
  reg [SQ_ENTRIES-1:0] after_read_onehot;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      head_read_onehot[entry]  = head_read == entry[LK_SQ_IDX_W-1:0];
      after_read_onehot[entry] = after_read == entry[LK_SQ_IDX_W-1:0];
    end
  end

  wire [SQ_ENTRIES-1:0] stay_onehot = (push_write && tail_rolled == head_q) ? push_onehot :
      head_read_onehot;
  wire [SQ_ENTRIES-1:0] after_onehot = (push_write && tail_rolled == head_after) ? push_onehot :
      after_read_onehot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_onehot <= {SQ_ENTRIES{1'b0}};
    else head_onehot <= pop ? after_onehot : stay_onehot;
  end

  // POINTERS AND COUNTS
  assign count = count_q - rolled_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q          <= {PTR_W{1'b0}};
      commit_q        <= {PTR_W{1'b0}};
      tail_q          <= {PTR_W{1'b0}};
      count_q         <= {LK_SQ_CNT_W{1'b0}};
      committed_count <= {LK_SQ_CNT_W{1'b0}};
    end else begin
      if (pop) head_q <= next_slot(head_q);
      if (commit) commit_q <= next_slot(commit_q);
      if (push) tail_q <= next_slot(tail_rolled);
      else tail_q <= tail_rolled;
      count_q <= count + {{(LK_SQ_CNT_W - 1) {1'b0}}, push} - {{(LK_SQ_CNT_W - 1) {1'b0}}, pop};
      committed_count <= committed_count + {{(LK_SQ_CNT_W - 1) {1'b0}}, commit} -
          {{(LK_SQ_CNT_W - 1) {1'b0}}, pop};
    end
  end

  // SLOTS
  genvar write_slot;

  generate
    for (write_slot = 0; write_slot < SLOTS; write_slot = write_slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (push_write && (tail_rolled == write_slot)) slot_q[write_slot] <= push_index;
      end
    end
  endgenerate

endmodule
