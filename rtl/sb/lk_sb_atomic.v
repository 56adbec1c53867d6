// Atomic unit of the store buffer, for LR, SC and AMOs on a locked line.
module lk_sb_atomic #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    pick,
    pick_index,
    ent_valid,
    ent_thread,
    ent_kind,
    ent_amo_op,
    ent_size,
    ent_aq,
    ent_rob,
    ent_line,
    ent_state,
    ent_mask,
    ent_data0,
    ent_atomic,
    ent_banks,

    rsp_we,
    dc_sb_lock_rsp_status,
    dc_sb_lock_rsp_data,
    done,
    resv_valid,
    resv_line,
    amo_send,

    amo_busy,
    amo_entry,
    amo_thread,
    amo_aq,
    amo_rob,
    amo_result,
    amo_value,
    amo_exec,
    amo_is_lr,
    amo_is_sc,
    amo_line_addr,
    amo_write,
    amo_data,
    amo_we
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SB_STATE_W = 3;
  localparam [SB_STATE_W-1:0] SB_AMOEXEC = 3'd7;
  localparam SB_RSP_W = 2;
  localparam [SB_RSP_W-1:0] SB_RSP_GRANT = 2'd0;

  localparam B = LK_SB_ENTRIES;
  localparam BW = LK_SB_IDX_W;
  localparam LW = LK_LINE_W;

  input wire clk;
  input wire rst_n;

  // DRAIN PICK AND ENTRY STATE
  input wire [B-1:0] pick;
  input wire [BW-1:0] pick_index;
  input wire [B-1:0] ent_valid;
  input wire [B-1:0] ent_thread;
  input wire [B*LK_KIND_W-1:0] ent_kind;
  input wire [B*LK_AMO_OP_W-1:0] ent_amo_op;
  input wire [B*LK_SIZE_W-1:0] ent_size;
  input wire [B-1:0] ent_aq;
  input wire [B*LK_ROB_W-1:0] ent_rob;
  input wire [B*LW-1:0] ent_line;
  input wire [B*SB_STATE_W-1:0] ent_state;
  input wire [B*LK_LINE_BYTES-1:0] ent_mask;
  input wire [B*LK_XLEN-1:0] ent_data0;  // doubleword 0 of each entry
  input wire [B-1:0] ent_atomic;
  input wire [B*LK_BANKS-1:0] ent_banks;

  // LOCK ANSWER, WRITE DONE AND RESERVATIONS
  input wire [B-1:0] rsp_we;
  input wire [SB_RSP_W-1:0] dc_sb_lock_rsp_status;
  input wire [8*LK_LINE_BYTES-1:0] dc_sb_lock_rsp_data;
  input wire [B-1:0] done;
  input wire [LK_THREADS-1:0] resv_valid;
  input wire [LK_THREADS*LW-1:0] resv_line;
  input wire amo_send;  // the ordered completion takes the result

  // ATOMIC STATE AND RESULT
  output wire amo_busy;
  output wire [BW-1:0] amo_entry;
  output wire [LK_TID_W-1:0] amo_thread;
  output wire amo_aq;
  output wire [LK_ROB_W-1:0] amo_rob;
  output wire amo_result;
  output wire [LK_XLEN-1:0] amo_value;
  output wire amo_exec;
  output wire amo_is_lr;
  output wire amo_is_sc;
  output wire [LW-1:0] amo_line_addr;
  output wire amo_write;
  output wire [LK_XLEN-1:0] amo_data;  // doubleword to write under the entry's mask
  output wire [B-1:0] amo_we;

  integer i;
  genvar e;

  // ATOMIC STATE
  // One atomic runs at a time. It keeps its op fields here, because its entry is freed
  // at the write done while the completion may still wait for the line searches.
  reg amo_busy_q;
  reg [BW-1:0] amo_entry_q;
  reg [LK_TID_W-1:0] amo_thread_q;
  reg [LK_ROB_W-1:0] amo_rob_q;
  reg amo_aq_q;
  reg [LK_XLEN-1:0] amo_loaded_q;
  reg [LK_XLEN-1:0] amo_loaded_ext_q;
  reg [LK_XLEN-1:0] amo_value_q;
  reg amo_result_q;

  reg [LK_TID_W-1:0] pick_atomic_thread;
  reg pick_atomic;
  reg pick_atomic_aq;
  reg [LK_ROB_W-1:0] pick_atomic_rob;

  always @(*) begin
    pick_atomic = 1'b0;
    pick_atomic_thread = {LK_TID_W{1'b0}};
    pick_atomic_aq = 1'b0;
    pick_atomic_rob = {LK_ROB_W{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (pick[i] && ent_atomic[i]) begin
        pick_atomic = 1'b1;
        pick_atomic_thread = pick_atomic_thread | ent_thread[i];
        pick_atomic_aq = pick_atomic_aq | ent_aq[i];
        pick_atomic_rob = pick_atomic_rob | ent_rob[i*LK_ROB_W+:LK_ROB_W];
      end
    end
  end

  // OP FIELDS
  // The fields are taken from the entry in the cycle after the pick, before any lock answer
  // can come, so the operand select and the ALU never sit behind the entry muxes. The release
  // writes rs2 into every doubleword of the line and an atomic takes no merge, so until its
  // grant fills the other bytes, doubleword 0 holds the operand in place.
  reg amo_load_q;
  reg [LK_KIND_W-1:0] amo_kind_q;
  reg [LK_AMO_OP_W-1:0] amo_op_q;
  reg amo_word_q;
  reg amo_zero_q;  // WORD operands of MINU and MAXU are zero-extended
  reg [LK_BANKS-1:0] amo_banks_q;
  reg amo_upper_q;
  reg [LK_XLEN-1:0] amo_operand_q;  // rs2, extended
  reg [LW-1:0] amo_line_q;

  // WORD operand extension
  function [LK_XLEN-1:0] extend;
    input [LK_XLEN-1:0] doubleword;
    input word;
    input zero;
    input upper;
    reg [31:0] half;
    begin
      half = upper ? doubleword[63:32] : doubleword[31:0];
      if (!word) extend = doubleword;
      else if (zero) extend = {32'b0, half};
      else extend = {{32{half[31]}}, half};
    end
  endfunction

  // An SC writes rs2 as a SWAP would, so one ALU path gives every stored doubleword.
  wire [LK_KIND_W-1:0] entry_kind = ent_kind[amo_entry_q*LK_KIND_W+:LK_KIND_W];
  wire [LK_AMO_OP_W-1:0] entry_op = (entry_kind == LK_KIND_SC) ? LK_AMO_SWAP :
      ent_amo_op[amo_entry_q*LK_AMO_OP_W+:LK_AMO_OP_W];
  wire entry_word = (ent_size[amo_entry_q*LK_SIZE_W+:LK_SIZE_W] == LK_SIZE_WORD);
  wire entry_zero = (entry_op == LK_AMO_MINU) || (entry_op == LK_AMO_MAXU);
  wire [LK_BANKS-1:0] entry_banks = ent_banks[amo_entry_q*LK_BANKS+:LK_BANKS];
  wire [LK_LINE_BYTES-1:0] entry_mask = ent_mask[amo_entry_q*LK_LINE_BYTES+:LK_LINE_BYTES];
  reg entry_upper;

  always @(*) begin
    entry_upper = 1'b0;
    for (i = 0; i < LK_BANKS; i = i + 1) begin
      if (entry_banks[i]) entry_upper = entry_upper | entry_mask[i*8+4];
    end
  end

  always @(posedge clk) begin
    if (amo_load_q) begin
      amo_op_q <= entry_op;
      amo_word_q <= entry_word;
      amo_zero_q <= entry_zero;
      amo_banks_q <= entry_banks;
      amo_upper_q <= entry_upper;
      amo_operand_q <= extend(
          ent_data0[amo_entry_q*LK_XLEN+:LK_XLEN], entry_word, entry_zero, entry_upper
      );
      amo_line_q <= ent_line[amo_entry_q*LW+:LW];
    end
  end

  // LOADED VALUE
  reg [LK_XLEN-1:0] amo_rsp_word;

  always @(*) begin
    amo_rsp_word = {LK_XLEN{1'b0}};
    for (i = 0; i < LK_BANKS; i = i + 1) begin
      if (amo_banks_q[i]) amo_rsp_word = amo_rsp_word | dc_sb_lock_rsp_data[i*LK_XLEN+:LK_XLEN];
    end
  end

  wire amo_grant = amo_busy_q && rsp_we[amo_entry_q] && (dc_sb_lock_rsp_status == SB_RSP_GRANT);

  // AMOEXEC
  // AMOEXEC takes two cycles. The result is registered in the first and written into the
  // entry in the second, because the 64-bit ALU fills most of a cycle on its own.
  wire [LK_XLEN-1:0] amo_stored;
  wire [LK_XLEN-1:0] amo_old_value;
  reg amo_calc_q;
  reg amo_write_q;
  reg [LK_XLEN-1:0] amo_stored_q;
  wire amo_in_exec = amo_busy_q && ent_valid[amo_entry_q] &&
      (ent_state[amo_entry_q*SB_STATE_W+:SB_STATE_W] == SB_AMOEXEC);

  assign amo_line_addr = amo_line_q;
  assign amo_exec = amo_in_exec && !amo_calc_q;

  lk_sb_amo #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_amo (
      .op    (amo_op_q),
      .word  (amo_word_q),
      .upper (amo_upper_q),
      .loaded(amo_loaded_q),
      .a     (amo_loaded_ext_q),
      .b     (amo_operand_q),
      .stored(amo_stored),
      .value (amo_old_value)
  );

  wire amo_sc_success = resv_valid[amo_thread_q] && (resv_line[amo_thread_q*LW+:LW] == amo_line_q);

  assign amo_is_lr = (amo_kind_q == LK_KIND_LR);
  assign amo_is_sc = (amo_kind_q == LK_KIND_SC);
  assign amo_write = amo_write_q;
  assign amo_data  = amo_stored_q;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_amo_we
      assign amo_we[e] = amo_in_exec && amo_calc_q && (amo_entry_q == e);
    end
  endgenerate

  // STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_busy_q <= 1'b0;
      amo_result_q <= 1'b0;
      amo_entry_q <= {BW{1'b0}};
      amo_thread_q <= {LK_TID_W{1'b0}};
      amo_aq_q <= 1'b0;
      amo_load_q <= 1'b0;
      amo_kind_q <= LK_KIND_STORE;
      amo_calc_q <= 1'b0;
      amo_write_q <= 1'b0;
    end else begin
      amo_calc_q <= amo_exec;
      if (amo_exec) amo_write_q <= (amo_kind_q == LK_KIND_AMO) || (amo_is_sc && amo_sc_success);
      amo_load_q <= pick_atomic;
      if (amo_load_q) amo_kind_q <= entry_kind;
      if (pick_atomic) begin
        amo_busy_q <= 1'b1;
        amo_entry_q <= pick_index;
        amo_thread_q <= pick_atomic_thread;
        amo_aq_q <= pick_atomic_aq;
      end
      if (amo_busy_q && done[amo_entry_q]) amo_result_q <= 1'b1;
      if (amo_send) begin
        amo_busy_q   <= 1'b0;
        amo_result_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_atomic) amo_rob_q <= pick_atomic_rob;
    if (amo_grant) begin
      amo_loaded_q <= amo_rsp_word;
      amo_loaded_ext_q <= extend(amo_rsp_word, amo_word_q, amo_zero_q, amo_upper_q);
    end
    if (amo_exec) begin
      amo_stored_q <= amo_stored;
      if (amo_is_sc) amo_value_q <= {{(LK_XLEN - 1) {1'b0}}, !amo_sc_success};
      else amo_value_q <= amo_old_value;
    end
  end

  assign amo_busy = amo_busy_q;
  assign amo_entry = amo_entry_q;
  assign amo_thread = amo_thread_q;
  assign amo_aq = amo_aq_q;
  assign amo_rob = amo_rob_q;
  assign amo_result = amo_result_q;
  assign amo_value = amo_value_q;

endmodule
