// Removal slot counts of one thread's filter.
module lk_dis_rm_count #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    rm_valid,
    rm_idx,

    rm_slot_count_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FIW = LK_FLT_IDX_W;
  localparam HALF_IDX_W = LK_FLT_HASHES * FIW;
  localparam RM_HALVES = 2 * (LK_CMT_LOADS_MAX + 2);
  localparam DEC_W = 5;  // up to 20 decrements
  localparam SLOTS = RM_HALVES * LK_FLT_HASHES;
  localparam TREE = 32;  // adder tree leaves, at least SLOTS

  input wire clk;
  input wire rst_n;

  input wire [RM_HALVES-1:0] rm_valid;
  input wire [RM_HALVES*HALF_IDX_W-1:0] rm_idx;

  output reg [SLOTS*DEC_W-1:0] rm_slot_count_q;

  // SLOT COUNTS
  // Each slot counts the valid slots that name its counter, itself included, and an invalid
  // slot counts zero.
  reg [FIW-1:0] slot_idx[0:SLOTS-1];
  reg [SLOTS-1:0] slot_valid;
  reg [SLOTS-1:0] slot_same;
  reg [DEC_W-1:0] tree[0:2*TREE-2];
  reg [SLOTS*DEC_W-1:0] rm_slot_count;
  integer slot;
  integer other;
  integer node;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_idx[slot]   = rm_idx[slot*FIW+:FIW];
      slot_valid[slot] = rm_valid[slot/LK_FLT_HASHES];
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (other = 0; other < SLOTS; other = other + 1)
      slot_same[other] = slot_valid[slot] && slot_valid[other] && slot_idx[other] == slot_idx[slot];

      // Balanced adder tree, leaves first and the root last
      for (node = 0; node < TREE; node = node + 1)
      tree[TREE-1+node] = (node < SLOTS) ? {{(DEC_W - 1) {1'b0}}, slot_same[node]} : {DEC_W{1'b0}};
      for (node = TREE - 2; node >= 0; node = node - 1)
      tree[node] = tree[2*node+1] + tree[2*node+2];
      rm_slot_count[slot*DEC_W+:DEC_W] = tree[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rm_slot_count_q <= {SLOTS * DEC_W{1'b0}};
    else rm_slot_count_q <= rm_slot_count;
  end

endmodule
