// Order ring of one thread's load queue entries, head oldest.
module lk_lq_ring #(
    parameter SLOTS   = 56,
    parameter INDEX_W = 7,
    parameter LANES   = 4,
    parameter POPS    = 3
) (
    clk,
    rst_n,
    push_valid,
    push_keep,
    push_entry,
    push_slot,
    pop_count,
    head_entry,
    rollback_valid,
    rollback_slot,
    head,
    tail,
    count
);

  localparam SLOT_W = $clog2(SLOTS + 1);

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] push_valid;  // lanes of this thread, in lane order
  input wire [LANES-1:0] push_keep;  // lane survives a flush of the same cycle
  input wire [LANES*INDEX_W-1:0] push_entry;
  output reg [LANES*SLOT_W-1:0] push_slot;
  input wire [1:0] pop_count;
  output wire [POPS*INDEX_W-1:0] head_entry;
  input wire rollback_valid;
  input wire [SLOT_W-1:0] rollback_slot;
  output wire [SLOT_W-1:0] head;
  output wire [SLOT_W-1:0] tail;
  output wire [SLOT_W-1:0] count;

  reg [INDEX_W-1:0] slot_entry_q[0:SLOTS-1];
  reg [ SLOT_W-1:0] head_q;
  reg [ SLOT_W-1:0] tail_q;
  reg [ SLOT_W-1:0] count_q;

  // Carry bits of the slot arithmetic are dropped after the wrap.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SLOT_W-1:0] advance;
    input [SLOT_W-1:0] slot;
    input [2:0] step;
    reg [SLOT_W+2:0] sum;
    reg [SLOT_W+2:0] wrapped;
    begin
      sum = {3'b000, slot} + {{SLOT_W{1'b0}}, step};
      wrapped = sum - SLOTS[SLOT_W+2:0];
      advance = (sum >= SLOTS[SLOT_W+2:0]) ? wrapped[SLOT_W-1:0] : sum[SLOT_W-1:0];
    end
  endfunction

  // PUSH SLOTS
  reg [2:0] pushed;
  reg [2:0] kept;
  integer lane;

  always @(*) begin
    pushed = 3'd0;
    kept = 3'd0;
    push_slot = {LANES * SLOT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (push_valid[lane]) begin
        push_slot[lane*SLOT_W+:SLOT_W] = advance(tail_q, pushed);
        pushed = pushed + 3'd1;
        if (push_keep[lane]) kept = kept + 3'd1;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // HEAD SLOTS
  reg [SLOT_W-1:0] head_slot;
  reg [INDEX_W-1:0] head_read;
  reg [POPS*INDEX_W-1:0] head_entry_d;
  integer pop;
  integer slot;

  always @(*) begin
    head_entry_d = {POPS * INDEX_W{1'b0}};
    for (pop = 0; pop < POPS; pop = pop + 1) begin
      head_slot = advance(head_q, pop[2:0]);
      head_read = {INDEX_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1)
      if (head_slot == slot[SLOT_W-1:0]) head_read = slot_entry_q[slot];
      head_entry_d[pop*INDEX_W+:INDEX_W] = head_read;
    end
  end

  assign head_entry = head_entry_d;

  // POINTERS
  wire [SLOT_W-1:0] head_d = advance(head_q, {1'b0, pop_count});
  wire [SLOT_W-1:0] tail_d = rollback_valid ? rollback_slot : advance(tail_q, kept);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W:0] used = (tail_d >= head_d) ? {1'b0, tail_d} - {1'b0, head_d} :
      {1'b0, tail_d} + SLOTS[SLOT_W:0] - {1'b0, head_d};

  // A flush always kills one entry or more, so after a rollback head equal to tail means empty.
  wire [SLOT_W+2:0] count_sum = {3'b000, count_q} + {{SLOT_W{1'b0}}, kept} -
      {{(SLOT_W + 1) {1'b0}}, pop_count};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] count_d = rollback_valid ? used[SLOT_W-1:0] : count_sum[SLOT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {SLOT_W{1'b0}};
      tail_q  <= {SLOT_W{1'b0}};
      count_q <= {SLOT_W{1'b0}};
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1)
    if (push_valid[lane])
      slot_entry_q[push_slot[lane*SLOT_W+:SLOT_W]] <= push_entry[lane*INDEX_W+:INDEX_W];
  end

  assign head  = head_q;
  assign tail  = tail_q;
  assign count = count_q;

endmodule
