// Store-address pipe, stages 1 to 5.
module lk_agu_sta #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    sta_valid,
    sta_thread,
    sta_sq,
    sta_base,
    sta_offset,
    sta_size,
    sta_ready,

    sq_rei_valid,
    sq_rei_thread,
    sq_rei_sq,
    sq_rei_va,
    sq_rei_size,
    sq_rei_ready,
    sq_fwd_kind,
    sq_fwd_rob,

    kill_valid,
    kill_rob,

    sta_s1_valid,
    sta_s1_sq,
    sta_s1_va,
    sta_s1_size,

    tlb_lookup_valid_s2,
    tlb_lookup_thread_s2,
    tlb_lookup_va_s2,
    tlb_lookup_read_s2,
    tlb_lookup_write_s2,
    tlb_pa_s2,
    tlb_hit_s2,
    tlb_miss_s2,
    tlb_fault_s2,
    tlb_cause_s2,

    sta_s2_valid,
    sta_s2_sq,
    sta_s2_half,
    sta_s2_miss,
    sta_s2_fault,
    sta_s2_frame,

    agu_sta_valid_s3,
    agu_sta_thread_s3,
    agu_sta_rob_s3,
    agu_sta_sq_s3,
    agu_sta_half_s3,
    agu_sta_word_s3,
    agu_sta_mask_s3,

    stc_valid,
    stc_thread,
    stc_sq,
    stc_rob,
    stc_except,
    stc_cause,
    stc_tval
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam JW = LK_SQ_IDX_W;
  localparam T = LK_THREADS;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;

  input wire clk;
  input wire rst_n;

  // CORE ISSUE
  input wire sta_valid;
  input wire [LK_TID_W-1:0] sta_thread;
  input wire [JW-1:0] sta_sq;
  input wire [LK_XLEN-1:0] sta_base;
  input wire [LK_OFFSET_W-1:0] sta_offset;
  input wire [LK_SIZE_W-1:0] sta_size;
  output reg [T-1:0] sta_ready;

  // STORE QUEUE
  input wire sq_rei_valid;
  input wire [LK_TID_W-1:0] sq_rei_thread;
  input wire [JW-1:0] sq_rei_sq;
  input wire [LK_VA_W-1:0] sq_rei_va;
  input wire [LK_SIZE_W-1:0] sq_rei_size;
  output wire sq_rei_ready;
  input wire [SQ_ENTRIES*LK_KIND_W-1:0] sq_fwd_kind;
  input wire [SQ_ENTRIES*LK_ROB_W-1:0] sq_fwd_rob;

  // KILL
  input wire [T-1:0] kill_valid;
  input wire [T*LK_ROB_W-1:0] kill_rob;

  // S1 WRITE
  output wire sta_s1_valid;
  output wire [JW-1:0] sta_s1_sq;
  output wire [LK_VA_W-1:0] sta_s1_va;
  output wire [LK_SIZE_W-1:0] sta_s1_size;

  // S2 LOOKUP AND WRITE
  output wire tlb_lookup_valid_s2;
  output wire [LK_TID_W-1:0] tlb_lookup_thread_s2;
  output wire [LK_XLEN-1:0] tlb_lookup_va_s2;
  output wire tlb_lookup_read_s2;
  output wire tlb_lookup_write_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_PA_W-1:0] tlb_pa_s2;  // byte offset unused
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tlb_hit_s2;
  input wire tlb_miss_s2;
  input wire tlb_fault_s2;
  input wire [LK_CAUSE_W-1:0] tlb_cause_s2;

  output wire sta_s2_valid;
  output wire [JW-1:0] sta_s2_sq;
  output wire sta_s2_half;
  output wire sta_s2_miss;
  output wire sta_s2_fault;
  output wire [LK_PPN_W-1:0] sta_s2_frame;

  // S3 STORE PROBE
  output wire agu_sta_valid_s3;
  output wire [LK_TID_W-1:0] agu_sta_thread_s3;
  output wire [LK_ROB_W-1:0] agu_sta_rob_s3;
  output wire [JW-1:0] agu_sta_sq_s3;
  output wire agu_sta_half_s3;
  output wire [WORD_W-1:0] agu_sta_word_s3;
  output wire [LK_WORD_BYTES-1:0] agu_sta_mask_s3;

  // S5 STORE COMPLETE
  output wire stc_valid;
  output wire [LK_TID_W-1:0] stc_thread;
  output wire [JW-1:0] stc_sq;
  output wire [LK_ROB_W-1:0] stc_rob;
  output wire stc_except;
  output wire [LK_CAUSE_W-1:0] stc_cause;
  output wire [LK_XLEN-1:0] stc_tval;

  // SLOT OWNERS
  reg own_upper_q;
  reg own_rei_q;
  reg rei_valid_q;
  reg [LK_TID_W-1:0] rei_thread_q;
  reg [JW-1:0] rei_sq_q;
  reg [LK_VA_W-1:0] rei_va_q;
  reg [LK_SIZE_W-1:0] rei_size_q;

  // STAGE REGISTERS
  reg valid_s2;
  reg [LK_TID_W-1:0] thread_s2;
  reg [LK_ROB_W-1:0] rob_s2;
  reg [JW-1:0] sq_s2;
  reg [LK_XLEN-1:0] va_s2;
  reg [LK_WORD_OFF_W-1:0] addr_s2;
  reg [LK_SIZE_W-1:0] size_s2;
  reg read_s2;
  reg write_s2;
  reg lr_s2;
  reg split_s2;
  reg half_s2;
  reg misaligned_s2;
  reg [LK_WORD_BYTES-1:0] mask_s2;

  reg valid_s3;
  reg [LK_TID_W-1:0] thread_s3;
  reg [LK_ROB_W-1:0] rob_s3;
  reg [JW-1:0] sq_s3;
  reg [LK_XLEN-1:0] va_s3;
  reg write_s3;
  reg split_s3;
  reg half_s3;
  reg hit_s3;
  reg miss_s3;
  reg fault_s3;
  reg [LK_CAUSE_W-1:0] cause_s3;
  reg [WORD_W-1:0] word_s3;
  reg [LK_WORD_BYTES-1:0] mask_s3;
  reg lower_miss_s3;
  reg lower_fault_s3;
  reg [LK_CAUSE_W-1:0] lower_cause_s3;
  reg [LK_XLEN-1:0] lower_va_s3;

  reg valid_s4;
  reg [LK_TID_W-1:0] thread_s4;
  reg [LK_ROB_W-1:0] rob_s4;
  reg [JW-1:0] sq_s4;
  reg [LK_XLEN-1:0] va_s4;
  reg split_s4;
  reg half_s4;
  reg miss_s4;
  reg fault_s4;
  reg [LK_CAUSE_W-1:0] cause_s4;
  reg lower_miss_s4;
  reg lower_fault_s4;
  reg [LK_CAUSE_W-1:0] lower_cause_s4;
  reg [LK_XLEN-1:0] lower_va_s4;

  reg valid_s5;
  reg [LK_TID_W-1:0] thread_s5;
  reg [LK_ROB_W-1:0] rob_s5;
  reg [JW-1:0] sq_s5;
  reg [LK_XLEN-1:0] va_s5;
  reg split_s5;
  reg half_s5;
  reg miss_s5;
  reg fault_s5;
  reg [LK_CAUSE_W-1:0] cause_s5;
  reg lower_miss_s5;
  reg lower_fault_s5;
  reg [LK_CAUSE_W-1:0] lower_cause_s5;
  reg [LK_XLEN-1:0] lower_va_s5;

  // CORE ADDRESS
  wire [LK_XLEN-1:0] core_va;

  lk_agu_va_add u_va_add (
      .base  (sta_base),
      .offset(sta_offset),
      .va    (core_va)
  );

  // S1 SOURCE
  wire core_accept = sta_valid && sta_ready[sta_thread];
  wire [LK_XLEN-1:0] rei_va_full = {{(LK_XLEN - LK_VA_W) {rei_va_q[LK_VA_W-1]}}, rei_va_q};
  wire [LK_XLEN-1:0] upper_va = {va_s2[LK_XLEN-1:LK_WORD_OFF_W] + 1'b1, {LK_WORD_OFF_W{1'b0}}};

  reg valid_s1;
  reg [LK_TID_W-1:0] thread_s1;
  reg [JW-1:0] sq_s1;
  reg [LK_XLEN-1:0] va_s1;
  reg [LK_WORD_OFF_W-1:0] addr_s1;
  reg [LK_SIZE_W-1:0] size_s1;
  reg half_s1;

  always @(*) begin
    if (own_upper_q) begin
      valid_s1 = valid_s2 && split_s2 && !half_s2;
      thread_s1 = thread_s2;
      sq_s1 = sq_s2;
      va_s1 = upper_va;
      addr_s1 = addr_s2;
      size_s1 = size_s2;
      half_s1 = 1'b1;
    end else if (own_rei_q) begin
      valid_s1 = rei_valid_q;
      thread_s1 = rei_thread_q;
      sq_s1 = rei_sq_q;
      va_s1 = rei_va_full;
      addr_s1 = rei_va_q[LK_WORD_OFF_W-1:0];
      size_s1 = rei_size_q;
      half_s1 = 1'b0;
    end else begin
      valid_s1 = core_accept;
      thread_s1 = sta_thread;
      sq_s1 = sta_sq;
      va_s1 = core_va;
      addr_s1 = core_va[LK_WORD_OFF_W-1:0];
      size_s1 = sta_size;
      half_s1 = 1'b0;
    end
  end

  // S1 OP KIND
  // The upper half takes its ROB id from stage 2 and is always a plain store.
  reg [LK_KIND_W-1:0] entry_kind;
  reg [LK_ROB_W-1:0] entry_rob;
  reg [LK_ROB_W-1:0] rei_rob;
  integer entry;

  always @(*) begin
    entry_kind = LK_KIND_STORE;
    entry_rob = {LK_ROB_W{1'b0}};
    rei_rob = {LK_ROB_W{1'b0}};
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      if (sq_s1 == entry[JW-1:0]) begin
        entry_kind = sq_fwd_kind[entry*LK_KIND_W+:LK_KIND_W];
        entry_rob  = sq_fwd_rob[entry*LK_ROB_W+:LK_ROB_W];
      end
      if (sq_rei_sq == entry[JW-1:0]) rei_rob = sq_fwd_rob[entry*LK_ROB_W+:LK_ROB_W];
    end
  end

  wire [LK_KIND_W-1:0] kind_s1 = own_upper_q ? LK_KIND_STORE : entry_kind;
  wire [LK_ROB_W-1:0] rob_s1 = own_upper_q ? rob_s2 : entry_rob;
  wire plain_s1 = kind_s1 == LK_KIND_STORE;
  wire lr_s1 = kind_s1 == LK_KIND_LR;
  wire read_s1 = lr_s1 || kind_s1 == LK_KIND_AMO;
  wire write_s1 = !lr_s1;

  wire [3:0] bytes_s1 = 4'd1 << size_s1;
  wire crosses_s1 = ({1'b0, addr_s1} + bytes_s1) > 4'd8;
  wire split_s1 = half_s1 || (plain_s1 && crosses_s1);
  wire misaligned_s1 = !plain_s1 && |(addr_s1 & (bytes_s1[LK_WORD_OFF_W-1:0] - 1'b1)) && !half_s1;

  wire [2*LK_WORD_BYTES-1:0] byte_ones = 16'h00ff >> (4'd8 - bytes_s1);
  wire [2*LK_WORD_BYTES-1:0] window_mask = byte_ones << addr_s1;
  wire [LK_WORD_BYTES-1:0] mask_s1 = half_s1 ? window_mask[2*LK_WORD_BYTES-1:LK_WORD_BYTES] :
      window_mask[LK_WORD_BYTES-1:0];

  wire kill_s1 = kill_valid[thread_s1] && lk_rob_at_or_after(
      rob_s1, kill_rob[thread_s1*LK_ROB_W+:LK_ROB_W]
  );
  wire split_lower_s1 = valid_s1 && split_s1 && !half_s1;

  assign sta_s1_valid = valid_s1 && !half_s1 && !kill_s1;
  assign sta_s1_sq = sq_s1;
  // The SQ write takes only lower halves, so the upper half's increment is
  // kept off this output.
  assign sta_s1_va = own_rei_q ? rei_va_q : core_va[LK_VA_W-1:0];
  assign sta_s1_size = size_s1;

  // SLOT OWNERS AND READY
  assign sq_rei_ready = !split_lower_s1;
  wire rei_take = sq_rei_valid && sq_rei_ready;
  wire rei_kill = kill_valid[sq_rei_thread] && lk_rob_at_or_after(
      rei_rob, kill_rob[sq_rei_thread*LK_ROB_W+:LK_ROB_W]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_upper_q <= 1'b0;
      own_rei_q   <= 1'b0;
      rei_valid_q <= 1'b0;
      sta_ready   <= {T{1'b0}};
    end else begin
      own_upper_q <= split_lower_s1;
      own_rei_q   <= rei_take;
      rei_valid_q <= rei_take && !rei_kill;
      sta_ready   <= {T{!split_lower_s1 && !rei_take}};
    end
  end

  always @(posedge clk) begin
    rei_thread_q <= sq_rei_thread;
    rei_sq_q <= sq_rei_sq;
    rei_va_q <= sq_rei_va;
    rei_size_q <= sq_rei_size;
  end

  // S2 LOOKUP
  // An upper half after a faulting lower half looks nothing up and writes
  // nothing, because the lower fault is the one reported.
  wire kill_s2 = kill_valid[thread_s2] && lk_rob_at_or_after(
      rob_s2, kill_rob[thread_s2*LK_ROB_W+:LK_ROB_W]
  );
  wire lower_fault_now = half_s2 && fault_s3;
  wire lower_miss_now = half_s2 && miss_s3;
  wire fault_s2 = misaligned_s2 || tlb_fault_s2;
  wire miss_s2 = !misaligned_s2 && tlb_miss_s2;
  wire hit_s2 = !misaligned_s2 && tlb_hit_s2;
  wire [LK_CAUSE_W-1:0] misaligned_cause = lr_s2 ? LK_CAUSE_LD_MISALIGN : LK_CAUSE_ST_MISALIGN;
  wire [LK_CAUSE_W-1:0] cause_s2 = misaligned_s2 ? misaligned_cause : tlb_cause_s2;

  assign tlb_lookup_valid_s2 = valid_s2 && !misaligned_s2 && !lower_fault_now;
  assign tlb_lookup_thread_s2 = thread_s2;
  assign tlb_lookup_va_s2 = va_s2;
  assign tlb_lookup_read_s2 = read_s2;
  assign tlb_lookup_write_s2 = write_s2;

  // S2 WRITE
  // After a lower-half miss an upper-half fault is written as a miss, so the
  // store walks again and the upper fault is raised after the lower half has
  // translated.
  assign sta_s2_valid = valid_s2 && !lower_fault_now;
  assign sta_s2_sq = sq_s2;
  assign sta_s2_half = half_s2;
  assign sta_s2_miss = miss_s2 || (lower_miss_now && fault_s2);
  assign sta_s2_fault = fault_s2 && !lower_miss_now;
  assign sta_s2_frame = tlb_pa_s2[LK_PA_W-1:LK_PAGE_OFF_W];

  // S3 STORE PROBE
  wire kill_s3 = kill_valid[thread_s3] && lk_rob_at_or_after(
      rob_s3, kill_rob[thread_s3*LK_ROB_W+:LK_ROB_W]
  );

  assign agu_sta_valid_s3 = valid_s3 && hit_s3 && write_s3;
  assign agu_sta_thread_s3 = thread_s3;
  assign agu_sta_rob_s3 = rob_s3;
  assign agu_sta_sq_s3 = sq_s3;
  assign agu_sta_half_s3 = half_s3;
  assign agu_sta_word_s3 = word_s3;
  assign agu_sta_mask_s3 = mask_s3;

  wire kill_s4 = kill_valid[thread_s4] && lk_rob_at_or_after(
      rob_s4, kill_rob[thread_s4*LK_ROB_W+:LK_ROB_W]
  );

  // S5 STORE COMPLETE
  wire final_s5 = valid_s5 && (!split_s5 || half_s5);
  wire lower_decides = split_s5 && (lower_fault_s5 || lower_miss_s5);

  assign stc_valid = final_s5 && !(lower_decides ? lower_miss_s5 : miss_s5);
  assign stc_thread = thread_s5;
  assign stc_sq = sq_s5;
  assign stc_rob = rob_s5;
  assign stc_except = lower_decides ? lower_fault_s5 : fault_s5;
  assign stc_cause = lower_decides ? lower_cause_s5 : cause_s5;
  assign stc_tval = lower_decides ? lower_va_s5 : va_s5;

  // VALID BITS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !kill_s1;
      valid_s3 <= valid_s2 && !kill_s2;
      valid_s4 <= valid_s3 && !kill_s3;
      valid_s5 <= valid_s4 && !kill_s4;
    end
  end

  // STAGE FIELDS
  always @(posedge clk) begin
    thread_s2 <= thread_s1;
    rob_s2 <= rob_s1;
    sq_s2 <= sq_s1;
    va_s2 <= va_s1;
    addr_s2 <= addr_s1;
    size_s2 <= size_s1;
    read_s2 <= read_s1;
    write_s2 <= write_s1;
    lr_s2 <= lr_s1;
    split_s2 <= split_s1;
    half_s2 <= half_s1;
    misaligned_s2 <= misaligned_s1;
    mask_s2 <= mask_s1;

    thread_s3 <= thread_s2;
    rob_s3 <= rob_s2;
    sq_s3 <= sq_s2;
    va_s3 <= va_s2;
    write_s3 <= write_s2;
    split_s3 <= split_s2;
    half_s3 <= half_s2;
    hit_s3 <= hit_s2 && !lower_fault_now;
    miss_s3 <= miss_s2 && !lower_fault_now;
    fault_s3 <= fault_s2 && !lower_fault_now;
    cause_s3 <= cause_s2;
    word_s3 <= tlb_pa_s2[LK_PA_W-1:LK_WORD_OFF_W];
    mask_s3 <= mask_s2;
    lower_miss_s3 <= miss_s3;
    lower_fault_s3 <= fault_s3;
    lower_cause_s3 <= cause_s3;
    lower_va_s3 <= va_s3;

    thread_s4 <= thread_s3;
    rob_s4 <= rob_s3;
    sq_s4 <= sq_s3;
    va_s4 <= va_s3;
    split_s4 <= split_s3;
    half_s4 <= half_s3;
    miss_s4 <= miss_s3;
    fault_s4 <= fault_s3;
    cause_s4 <= cause_s3;
    lower_miss_s4 <= lower_miss_s3;
    lower_fault_s4 <= lower_fault_s3;
    lower_cause_s4 <= lower_cause_s3;
    lower_va_s4 <= lower_va_s3;

    thread_s5 <= thread_s4;
    rob_s5 <= rob_s4;
    sq_s5 <= sq_s4;
    va_s5 <= va_s4;
    split_s5 <= split_s4;
    half_s5 <= half_s4;
    miss_s5 <= miss_s4;
    fault_s5 <= fault_s4;
    cause_s5 <= cause_s4;
    lower_miss_s5 <= lower_miss_s4;
    lower_fault_s5 <= lower_fault_s4;
    lower_cause_s5 <= lower_cause_s4;
    lower_va_s5 <= lower_va_s4;
  end

endmodule
