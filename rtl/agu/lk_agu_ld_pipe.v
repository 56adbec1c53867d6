// One load pipe, stages 1 to 4.
module lk_agu_ld_pipe #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    own_upper,
    own_rei,
    rei_valid,
    rei_thread,
    rei_rob,
    rei_lq,
    rei_epoch,
    rei_va,
    rei_size,
    rei_signed,
    rei_split,

    ld_valid,
    ld_thread,
    ld_lq,
    ld_base,
    ld_offset,
    ld_size,
    ld_signed,
    ld_ready,
    lq_epoch,
    lq_rob,

    kill_valid,
    kill_rob,

    s1_split_lower,
    s1_early,
    s1_quota,
    count_early,
    count_quota,

    dc_ld_valid_s1,
    dc_ld_index_s1,

    tlb_lookup_valid_s2,
    tlb_lookup_thread_s2,
    tlb_lookup_va_s2,
    tlb_pa_s2,
    tlb_hit_s2,
    tlb_miss_s2,
    tlb_fault_s2,
    tlb_cause_s2,

    fwd_ld_valid_s2,
    fwd_ld_thread_s2,
    fwd_ld_rob_s2,
    fwd_ld_word_s2,
    fwd_ld_mask_s2,
    fwd_ld_frame_s3,

    dc_ld_valid_s2,
    dc_ld_thread_s2,
    dc_ld_pa_s2,
    dc_ld_xlat_s2,
    dc_ld_hit_s3,

    agu_s2_valid,
    agu_s2_lq,
    agu_s2_epoch,
    agu_s2_half,
    agu_s2_word,
    agu_s2_mask,
    agu_s2_va,
    agu_s2_size,
    agu_s2_signed,
    agu_s2_split,

    agu_flt_valid_s3,
    agu_flt_thread_s3,
    agu_flt_lq_s3,
    agu_flt_epoch_s3,
    agu_flt_half_s3,
    agu_flt_line_s3,
    dis_probe_replay_s3,
    dis_probe_slot_s3,

    valid_s4,
    thread_s4,
    rob_s4,
    lq_s4,
    epoch_s4,
    va_s4,
    addr_s4,
    size_s4,
    signed_s4,
    split_s4,
    half_s4,
    hit_s4,
    miss_s4,
    fault_s4,
    cause_s4,
    probe_s4,
    probe_slot_s4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam IW = LK_LQ_IDX_W;
  localparam T = LK_THREADS;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam INDEX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);

  input wire clk;
  input wire rst_n;

  // SLOT OWNER AND RE-ISSUE REGISTER
  input wire own_upper;
  input wire own_rei;
  input wire rei_valid;
  input wire [LK_TID_W-1:0] rei_thread;
  input wire [LK_ROB_W-1:0] rei_rob;
  input wire [IW-1:0] rei_lq;
  input wire rei_epoch;
  input wire [LK_VA_W-1:0] rei_va;
  input wire [LK_SIZE_W-1:0] rei_size;
  input wire rei_signed;
  input wire rei_split;

  // CORE ISSUE
  input wire ld_valid;
  input wire [LK_TID_W-1:0] ld_thread;
  input wire [IW-1:0] ld_lq;
  input wire [LK_XLEN-1:0] ld_base;
  input wire [LK_OFFSET_W-1:0] ld_offset;
  input wire [LK_SIZE_W-1:0] ld_size;
  input wire ld_signed;
  input wire [T-1:0] ld_ready;
  input wire [LQ_ENTRIES-1:0] lq_epoch;
  input wire [LQ_ENTRIES*LK_ROB_W-1:0] lq_rob;

  // KILL
  input wire [T-1:0] kill_valid;
  input wire [T*LK_ROB_W-1:0] kill_rob;

  // STAGE 1 STATUS AND OCCUPANCY
  output wire s1_split_lower;
  output reg [T-1:0] s1_early;  // load in stage 1
  output reg [T*2-1:0] s1_quota;  // stage 1 halves that can take an MSHR
  output reg [T*2-1:0] count_early;  // loads in stages 2 and 3
  output reg [T*2-1:0] count_quota;  // stage 2 and 3 halves that can still take an MSHR

  // STAGE 1 PORTS
  output wire dc_ld_valid_s1;
  output wire [INDEX_W-1:0] dc_ld_index_s1;

  // STAGE 2 PORTS
  output wire tlb_lookup_valid_s2;
  output wire [LK_TID_W-1:0] tlb_lookup_thread_s2;
  output wire [LK_XLEN-1:0] tlb_lookup_va_s2;
  input wire [LK_PA_W-1:0] tlb_pa_s2;
  input wire tlb_hit_s2;
  input wire tlb_miss_s2;
  input wire tlb_fault_s2;
  input wire [LK_CAUSE_W-1:0] tlb_cause_s2;

  output wire fwd_ld_valid_s2;
  output wire [LK_TID_W-1:0] fwd_ld_thread_s2;
  output wire [LK_ROB_W-1:0] fwd_ld_rob_s2;
  output wire [INDEX_W-1:0] fwd_ld_word_s2;
  output wire [LK_WORD_BYTES-1:0] fwd_ld_mask_s2;
  output wire [LK_PPN_W-1:0] fwd_ld_frame_s3;

  output wire dc_ld_valid_s2;
  output wire [LK_TID_W-1:0] dc_ld_thread_s2;
  output wire [LK_PA_W-1:0] dc_ld_pa_s2;
  output wire dc_ld_xlat_s2;

  output wire agu_s2_valid;
  output wire [IW-1:0] agu_s2_lq;
  output wire agu_s2_epoch;
  output wire agu_s2_half;
  output wire [WORD_W-1:0] agu_s2_word;
  output wire [LK_WORD_BYTES-1:0] agu_s2_mask;
  output wire [LK_VA_W-1:0] agu_s2_va;
  output wire [LK_SIZE_W-1:0] agu_s2_size;
  output wire agu_s2_signed;
  output wire agu_s2_split;

  // STAGE 3 PORTS
  input wire dc_ld_hit_s3;
  output wire agu_flt_valid_s3;
  output wire [LK_TID_W-1:0] agu_flt_thread_s3;
  output wire [IW-1:0] agu_flt_lq_s3;
  output wire agu_flt_epoch_s3;
  output wire agu_flt_half_s3;
  output wire [LK_LINE_W-1:0] agu_flt_line_s3;
  input wire dis_probe_replay_s3;
  input wire [SLOT_W-1:0] dis_probe_slot_s3;

  // STAGE 4 REGISTERS
  output reg valid_s4;
  output reg [LK_TID_W-1:0] thread_s4;
  output reg [LK_ROB_W-1:0] rob_s4;
  output reg [IW-1:0] lq_s4;
  output reg epoch_s4;
  output reg [LK_XLEN-1:0] va_s4;
  output reg [LK_WORD_OFF_W-1:0] addr_s4;
  output reg [LK_SIZE_W-1:0] size_s4;
  output reg signed_s4;
  output reg split_s4;
  output reg half_s4;
  output reg hit_s4;
  output reg miss_s4;
  output reg fault_s4;
  output reg [LK_CAUSE_W-1:0] cause_s4;
  output reg probe_s4;
  output reg [SLOT_W-1:0] probe_slot_s4;

  integer thread;

  // STAGE REGISTERS
  reg valid_s2;
  reg [LK_TID_W-1:0] thread_s2;
  reg [LK_ROB_W-1:0] rob_s2;
  reg [IW-1:0] lq_s2;
  reg epoch_s2;
  reg [LK_XLEN-1:0] va_s2;
  reg [LK_WORD_OFF_W-1:0] addr_s2;
  reg [LK_SIZE_W-1:0] size_s2;
  reg signed_s2;
  reg split_s2;
  reg half_s2;
  reg [LK_WORD_BYTES-1:0] mask_s2;

  reg valid_s3;
  reg [LK_TID_W-1:0] thread_s3;
  reg [LK_ROB_W-1:0] rob_s3;
  reg [IW-1:0] lq_s3;
  reg epoch_s3;
  reg [LK_XLEN-1:0] va_s3;
  reg [LK_WORD_OFF_W-1:0] addr_s3;
  reg [LK_SIZE_W-1:0] size_s3;
  reg signed_s3;
  reg split_s3;
  reg half_s3;
  reg hit_s3;
  reg miss_s3;
  reg fault_s3;
  reg [LK_CAUSE_W-1:0] cause_s3;
  reg [LK_LINE_W-1:0] line_s3;

  // CORE ADDRESS
  wire [LK_XLEN-1:0] core_va;

  lk_agu_va_add u_va_add (
      .base  (ld_base),
      .offset(ld_offset),
      .va    (core_va)
  );

  // STAGE 1 SOURCE
  // The upper half of a split takes the lower half's fields from stage 2 and
  // steps its address to the next doubleword.
  wire core_accept = ld_valid && ld_ready[ld_thread];
  wire [LK_XLEN-1:0] rei_va_full = {{(LK_XLEN - LK_VA_W) {rei_va[LK_VA_W-1]}}, rei_va};
  wire [LK_XLEN-1:0] upper_va = {va_s2[LK_XLEN-1:LK_WORD_OFF_W] + 1'b1, {LK_WORD_OFF_W{1'b0}}};

  // ENTRY READ
  // The entry is read by a loop over the entries, so that an index beyond the
  // queue cannot read past the vector.
  reg [LK_ROB_W-1:0] core_rob;
  reg core_epoch;
  integer entry;

  always @(*) begin
    core_rob   = {LK_ROB_W{1'b0}};
    core_epoch = 1'b0;
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      if (ld_lq == entry[IW-1:0]) begin
        core_rob   = lq_rob[entry*LK_ROB_W+:LK_ROB_W];
        core_epoch = lq_epoch[entry];
      end
    end
  end

  reg valid_s1;
  reg [LK_TID_W-1:0] thread_s1;
  reg [LK_ROB_W-1:0] rob_s1;
  reg [IW-1:0] lq_s1;
  reg epoch_s1;
  reg [LK_XLEN-1:0] va_s1;
  reg [LK_WORD_OFF_W-1:0] addr_s1;
  reg [LK_SIZE_W-1:0] size_s1;
  reg signed_s1;
  reg split_s1;
  reg half_s1;

  always @(*) begin
    if (own_upper) begin
      valid_s1 = valid_s2 && split_s2 && !half_s2;
      thread_s1 = thread_s2;
      rob_s1 = rob_s2;
      lq_s1 = lq_s2;
      epoch_s1 = epoch_s2;
      va_s1 = upper_va;
      addr_s1 = addr_s2;
      size_s1 = size_s2;
      signed_s1 = signed_s2;
      split_s1 = 1'b1;
      half_s1 = 1'b1;
    end else if (own_rei) begin
      valid_s1 = rei_valid;
      thread_s1 = rei_thread;
      rob_s1 = rei_rob;
      lq_s1 = rei_lq;
      epoch_s1 = rei_epoch;
      va_s1 = rei_va_full;
      addr_s1 = rei_va[LK_WORD_OFF_W-1:0];
      size_s1 = rei_size;
      signed_s1 = rei_signed;
      split_s1 = rei_split;
      half_s1 = 1'b0;
    end else begin
      valid_s1 = core_accept;
      thread_s1 = ld_thread;
      rob_s1 = core_rob;
      lq_s1 = ld_lq;
      epoch_s1 = core_epoch;
      va_s1 = core_va;
      addr_s1 = core_va[LK_WORD_OFF_W-1:0];
      size_s1 = ld_size;
      signed_s1 = ld_signed;
      split_s1 = ({1'b0, core_va[LK_WORD_OFF_W-1:0]} + (4'd1 << ld_size)) > 4'd8;
      half_s1 = 1'b0;
    end
  end

  // STAGE 1 MASK AND KILL
  wire [3:0] bytes_s1 = 4'd1 << size_s1;
  wire [2*LK_WORD_BYTES-1:0] byte_ones = 16'h00ff >> (4'd8 - bytes_s1);
  wire [2*LK_WORD_BYTES-1:0] window_mask = byte_ones << addr_s1;
  wire [LK_WORD_BYTES-1:0] mask_s1 = half_s1 ? window_mask[2*LK_WORD_BYTES-1:LK_WORD_BYTES] :
      window_mask[LK_WORD_BYTES-1:0];
  wire kill_s1 = kill_valid[thread_s1] && lk_rob_at_or_after(
      rob_s1, kill_rob[thread_s1*LK_ROB_W+:LK_ROB_W]
  );

  assign s1_split_lower = valid_s1 && split_s1 && !half_s1;
  assign dc_ld_valid_s1 = valid_s1;
  assign dc_ld_index_s1 = va_s1[LK_PAGE_OFF_W-1:LK_WORD_OFF_W];

  // STAGE 2
  wire kill_s2 = kill_valid[thread_s2] && lk_rob_at_or_after(
      rob_s2, kill_rob[thread_s2*LK_ROB_W+:LK_ROB_W]
  );

  assign tlb_lookup_valid_s2 = valid_s2;
  assign tlb_lookup_thread_s2 = thread_s2;
  assign tlb_lookup_va_s2 = va_s2;

  assign fwd_ld_valid_s2 = valid_s2;
  assign fwd_ld_thread_s2 = thread_s2;
  assign fwd_ld_rob_s2 = rob_s2;
  assign fwd_ld_word_s2 = va_s2[LK_PAGE_OFF_W-1:LK_WORD_OFF_W];
  assign fwd_ld_mask_s2 = mask_s2;

  assign dc_ld_valid_s2 = valid_s2;
  assign dc_ld_thread_s2 = thread_s2;
  assign dc_ld_pa_s2 = tlb_pa_s2;
  assign dc_ld_xlat_s2 = tlb_hit_s2;

  assign agu_s2_valid = valid_s2 && tlb_hit_s2;
  assign agu_s2_lq = lq_s2;
  assign agu_s2_epoch = epoch_s2;
  assign agu_s2_half = half_s2;
  assign agu_s2_word = tlb_pa_s2[LK_PA_W-1:LK_WORD_OFF_W];
  assign agu_s2_mask = mask_s2;
  assign agu_s2_va = va_s2[LK_VA_W-1:0];
  assign agu_s2_size = size_s2;
  assign agu_s2_signed = signed_s2;
  assign agu_s2_split = split_s2;

  // STAGE 3
  wire kill_s3 = kill_valid[thread_s3] && lk_rob_at_or_after(
      rob_s3, kill_rob[thread_s3*LK_ROB_W+:LK_ROB_W]
  );

  assign fwd_ld_frame_s3 = line_s3[LK_LINE_W-1:LK_PAGE_OFF_W-LK_LINE_OFF_W];
  assign agu_flt_valid_s3 = valid_s3 && hit_s3;
  assign agu_flt_thread_s3 = thread_s3;
  assign agu_flt_lq_s3 = lq_s3;
  assign agu_flt_epoch_s3 = epoch_s3;
  assign agu_flt_half_s3 = half_s3;
  assign agu_flt_line_s3 = line_s3;

  // VALID BITS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !kill_s1;
      valid_s3 <= valid_s2 && !kill_s2;
      valid_s4 <= valid_s3 && !kill_s3;
    end
  end

  // STAGE FIELDS
  always @(posedge clk) begin
    thread_s2 <= thread_s1;
    rob_s2 <= rob_s1;
    lq_s2 <= lq_s1;
    epoch_s2 <= epoch_s1;
    va_s2 <= va_s1;
    addr_s2 <= addr_s1;
    size_s2 <= size_s1;
    signed_s2 <= signed_s1;
    split_s2 <= split_s1;
    half_s2 <= half_s1;
    mask_s2 <= mask_s1;

    thread_s3 <= thread_s2;
    rob_s3 <= rob_s2;
    lq_s3 <= lq_s2;
    epoch_s3 <= epoch_s2;
    va_s3 <= va_s2;
    addr_s3 <= addr_s2;
    size_s3 <= size_s2;
    signed_s3 <= signed_s2;
    split_s3 <= split_s2;
    half_s3 <= half_s2;
    hit_s3 <= tlb_hit_s2;
    miss_s3 <= tlb_miss_s2;
    fault_s3 <= tlb_fault_s2;
    cause_s3 <= tlb_cause_s2;
    line_s3 <= tlb_pa_s2[LK_PA_W-1:LK_LINE_OFF_W];

    thread_s4 <= thread_s3;
    rob_s4 <= rob_s3;
    lq_s4 <= lq_s3;
    epoch_s4 <= epoch_s3;
    va_s4 <= va_s3;
    addr_s4 <= addr_s3;
    size_s4 <= size_s3;
    signed_s4 <= signed_s3;
    split_s4 <= split_s3;
    half_s4 <= half_s3;
    hit_s4 <= hit_s3;
    miss_s4 <= miss_s3;
    fault_s4 <= fault_s3;
    cause_s4 <= cause_s3;
    probe_s4 <= dis_probe_replay_s3 && hit_s3;
    probe_slot_s4 <= dis_probe_slot_s3;
  end

  // OCCUPANCY
  // A split load counts once, so its upper half counts only in stage 3, where
  // the lower half has already left. Stage 1 is counted apart because it holds
  // this cycle's core issue.
  always @(*) begin
    s1_early = {T{1'b0}};
    count_early = {T * 2{1'b0}};
    for (thread = 0; thread < T; thread = thread + 1) begin
      s1_early[thread] = valid_s1 && !half_s1 && thread_s1 == thread[LK_TID_W-1:0];
      count_early[thread*2+:2] = {1'b0, valid_s2 && !half_s2 && thread_s2 == thread[LK_TID_W-1:0]} +
          {1'b0, valid_s3 && thread_s3 == thread[LK_TID_W-1:0]};
    end
  end

  // MSHR CANDIDATES
  // Each half can take an MSHR. A stage 1 lower half also counts its upper
  // half, which takes the next slot without a ready. A half without a
  // translation is still counted, because the L1 counts a pipe 0 tag miss
  // against pipe 1's quota either way.
  always @(*) begin
    s1_quota = {T * 2{1'b0}};
    count_quota = {T * 2{1'b0}};
    for (thread = 0; thread < T; thread = thread + 1) begin
      s1_quota[thread*2+:2] = {1'b0, valid_s1 && thread_s1 == thread[LK_TID_W-1:0]} +
          {1'b0, s1_split_lower && thread_s1 == thread[LK_TID_W-1:0]};
      count_quota[thread*2+:2] = {1'b0, valid_s2 && thread_s2 == thread[LK_TID_W-1:0]} +
          {1'b0, valid_s3 && !dc_ld_hit_s3 && thread_s3 == thread[LK_TID_W-1:0]};
    end
  end

endmodule
