// Counting Bloom filter of one thread.
module lk_dis_filter #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    ins_valid,
    ins_idx,
    rm_valid,
    rm_idx,
    rm_slot_count,

    probe_idx,
    probe_any,

    flt_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam C = FLT_COUNTERS;
  localparam FIW = LK_FLT_IDX_W;
  localparam HALF_IDX_W = LK_FLT_HASHES * FIW;
  localparam P = LK_LD_PIPES;
  localparam RM_HALVES = 2 * (LK_CMT_LOADS_MAX + 2);
  localparam PROBES = 2;  // store probe, line probe
  localparam CW = LK_FLT_CNT_W;
  localparam INC_W = 3;  // up to 4 increments
  localparam DEC_W = 5;  // up to 20 decrements
  localparam SLOTS = RM_HALVES * LK_FLT_HASHES;
  localparam NET_W = 6;
  localparam RES_W = $clog2(2 * LQ_ENTRIES + 1);

  input wire clk;
  input wire rst_n;

  input wire [P-1:0] ins_valid;
  input wire [P*HALF_IDX_W-1:0] ins_idx;
  input wire [RM_HALVES-1:0] rm_valid;
  input wire [RM_HALVES*HALF_IDX_W-1:0] rm_idx;
  input wire [SLOTS*DEC_W-1:0] rm_slot_count;  // per slot, the valid slots naming its counter

  input wire [PROBES*HALF_IDX_W-1:0] probe_idx;
  output reg [PROBES-1:0] probe_any;

  output reg flt_mode;

  integer source;
  integer plane;
  integer hash;
  integer pending;

  // COUNTER PLANES
  // Plane b holds bit b of every counter.
  reg [C-1:0] count_q[0:CW-1];
  reg [RES_W-1:0] resident_q;

  // INSERTS
  // Inserts are registered and counted one cycle later, so that the counter
  // update starts from flops. Probes meanwhile match the registered inserts.
  reg [P-1:0] ins_valid_q;
  reg [P*HALF_IDX_W-1:0] ins_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ins_valid_q <= {P{1'b0}};
    else ins_valid_q <= ins_valid;
  end

  always @(posedge clk) ins_idx_q <= ins_idx;

  // PER-COUNTER INCREMENTS
  reg [C-1:0] inc_sum[0:INC_W-1];
  reg [C-1:0] carry;
  reg [C-1:0] next_carry;
  reg [C-1:0] hot;

  always @(*) begin
    for (plane = 0; plane < INC_W; plane = plane + 1) inc_sum[plane] = {C{1'b0}};
    carry = {C{1'b0}};
    next_carry = {C{1'b0}};
    hot = {C{1'b0}};

    for (source = 0; source < P; source = source + 1) begin
      for (hash = 0; hash < LK_FLT_HASHES; hash = hash + 1) begin
        hot = {C{1'b0}};
        hot[ins_idx_q[(source*LK_FLT_HASHES+hash)*FIW+:FIW]] = ins_valid_q[source];
        carry = hot;
        for (plane = 0; plane < INC_W; plane = plane + 1) begin
          next_carry = inc_sum[plane] & carry;
          inc_sum[plane] = inc_sum[plane] ^ carry;
          carry = next_carry;
        end
      end
    end
  end

  // PER-COUNTER DECREMENTS
  // Every slot that names a counter carries the count of valid slots with that index, so the
  // counter takes it from any of them. The counts are registered a cycle ahead to keep the
  // compares and adder trees off the path into the counters and the mode.
  reg [C-1:0] dec_sum[0:DEC_W-1];
  reg [C-1:0] slot_hot;
  integer slot;

  always @(*) begin
    for (plane = 0; plane < DEC_W; plane = plane + 1) dec_sum[plane] = {C{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_hot = {C{1'b0}};
      slot_hot[rm_idx[slot*FIW+:FIW]] = 1'b1;
      for (plane = 0; plane < DEC_W; plane = plane + 1)
      dec_sum[plane] = dec_sum[plane] | (slot_hot & {C{rm_slot_count[slot*DEC_W+plane]}});
    end
  end

  // NET COUNT
  // net = count + increments - decrements
  reg [C-1:0] sum[0:NET_W-1];
  reg [C-1:0] net[0:NET_W-1];
  reg [C-1:0] sum_carry;
  reg [C-1:0] sum_next_carry;
  reg [C-1:0] borrow;
  reg [C-1:0] next_borrow;
  reg [C-1:0] left;
  reg [C-1:0] right;
  reg [C-1:0] over;
  // The borrow out marks a count that would go below zero. Only the bound
  // checker reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [C-1:0] under;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    sum_carry = {C{1'b0}};
    sum_next_carry = {C{1'b0}};
    for (plane = 0; plane < NET_W; plane = plane + 1) begin
      left = (plane < CW) ? count_q[plane] : {C{1'b0}};
      right = (plane < INC_W) ? inc_sum[plane] : {C{1'b0}};
      sum[plane] = left ^ right ^ sum_carry;
      sum_next_carry = (left & right) | (sum_carry & (left ^ right));
      sum_carry = sum_next_carry;
    end

    borrow = {C{1'b0}};
    next_borrow = {C{1'b0}};
    for (plane = 0; plane < NET_W; plane = plane + 1) begin
      left = sum[plane];
      right = (plane < DEC_W) ? dec_sum[plane] : {C{1'b0}};
      net[plane] = left ^ right ^ borrow;
      next_borrow = (~left & right) | (~(left ^ right) & borrow);
      borrow = next_borrow;
    end
    under = borrow;
  end

  // SATURATION
  // Decided from the sum and the decrement count rather than the net count, to
  // keep the subtraction off the mode path. The sum is at most 11, so a
  // counter passes 7 only with a sum of 8 to 11 and at most 3 decrements.
  reg [C-1:0] dec_none;
  reg [C-1:0] dec_one_max;
  reg [C-1:0] dec_two_max;
  reg [C-1:0] dec_three_max;

  always @(*) begin
    dec_three_max = {C{1'b1}};
    for (plane = 2; plane < DEC_W; plane = plane + 1)
    dec_three_max = dec_three_max & ~dec_sum[plane];
    dec_two_max = dec_three_max & ~(dec_sum[1] & dec_sum[0]);
    dec_one_max = dec_three_max & ~dec_sum[1];
    dec_none = dec_one_max & ~dec_sum[0];
    over = (sum[CW] & dec_none) |
        (sum[CW] & (sum[2] | sum[1] | sum[0]) & dec_one_max) |
        (sum[CW] & (sum[2] | sum[1]) & dec_two_max) |
        (sum[CW] & (sum[2] | (sum[1] & sum[0])) & dec_three_max);
  end

  // RESIDENT HALVES
  reg [RES_W-1:0] ins_count;
  reg [RES_W-1:0] rm_count;

  always @(*) begin
    ins_count = {RES_W{1'b0}};
    rm_count  = {RES_W{1'b0}};
    for (source = 0; source < P; source = source + 1)
    ins_count = ins_count + {{(RES_W - 1) {1'b0}}, ins_valid_q[source]};
    for (source = 0; source < RM_HALVES; source = source + 1)
    rm_count = rm_count + {{(RES_W - 1) {1'b0}}, rm_valid[source]};
  end

  // MODE AND UPDATE
  // A counter that would pass its maximum makes every probe of the thread search
  // until no half of the thread is resident. The counters hold meanwhile and
  // restart from this cycle's inserts.
  wire saturate = |over;
  wire drained = (resident_q == {RES_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (plane = 0; plane < CW; plane = plane + 1) count_q[plane] <= {C{1'b0}};
      resident_q <= {RES_W{1'b0}};
      flt_mode   <= 1'b0;
    end else begin
      resident_q <= resident_q + ins_count - rm_count;
      if (!flt_mode) begin
        for (plane = 0; plane < CW; plane = plane + 1) count_q[plane] <= net[plane];
        flt_mode <= saturate;
      end else if (drained) begin
        for (plane = 0; plane < CW; plane = plane + 1) count_q[plane] <= inc_sum[plane];
        flt_mode <= 1'b0;
      end
    end
  end

  // PROBES
  reg [C-1:0] nonzero;
  reg [LK_FLT_HASHES-1:0] present;
  reg [FIW-1:0] index;

  always @(*) begin
    nonzero = {C{1'b0}};
    present = {LK_FLT_HASHES{1'b0}};
    index   = {FIW{1'b0}};
    for (plane = 0; plane < CW; plane = plane + 1) nonzero = nonzero | count_q[plane];
    for (source = 0; source < PROBES; source = source + 1) begin
      for (hash = 0; hash < LK_FLT_HASHES; hash = hash + 1) begin
        index = probe_idx[source*HALF_IDX_W+hash*FIW+:FIW];
        present[hash] = nonzero[index];
        for (pending = 0; pending < P * LK_FLT_HASHES; pending = pending + 1)
        if (ins_valid_q[pending/LK_FLT_HASHES] && ins_idx_q[pending*FIW+:FIW] == index)
          present[hash] = 1'b1;
      end
      probe_any[source] = &present;
    end
  end

endmodule
