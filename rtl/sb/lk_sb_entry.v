// One store buffer line entry with its drain state.
module lk_sb_entry #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    alloc_we,
    alloc_thread,
    alloc_kind,
    alloc_amo_op,
    alloc_size,
    alloc_aq,
    alloc_rob,
    alloc_line,
    alloc_epoch,
    alloc_mask,
    alloc_data,

    merge_we,
    merge_rob,
    merge_mask,
    merge_data,
    close,

    pick,
    rsp_we,
    rsp_status,
    rsp_data,
    reopen_ok,
    own_sent,
    own_done_valid,
    own_done_line,
    amo_we,
    amo_write,
    amo_data,
    banks,
    wr_sent,
    done,

    valid,
    thread,
    kind,
    amo_op,
    size,
    aq,
    rob,
    line,
    epoch,
    open,
    state,
    mask,
    data,
    no_write
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // DRAIN STATES AND LOCK ANSWERS
  // Keep these equal to their copies in lk_sb.
  localparam SB_EPOCH_W = 2;
  localparam SB_STATE_W = 3;
  localparam [SB_STATE_W-1:0] SB_IDLE = 3'd0;
  localparam [SB_STATE_W-1:0] SB_LOCKREQ = 3'd1;
  localparam [SB_STATE_W-1:0] SB_OWNREQ = 3'd2;
  localparam [SB_STATE_W-1:0] SB_OWNWAIT = 3'd3;
  localparam [SB_STATE_W-1:0] SB_BACKOFF = 3'd4;
  localparam [SB_STATE_W-1:0] SB_WRREADY = 3'd5;
  localparam [SB_STATE_W-1:0] SB_WRWAIT = 3'd6;
  localparam [SB_STATE_W-1:0] SB_AMOEXEC = 3'd7;
  localparam SB_RSP_W = 2;
  localparam [SB_RSP_W-1:0] SB_RSP_GRANT = 2'd0;
  localparam [SB_RSP_W-1:0] SB_RSP_NOTOWN = 2'd1;
  localparam SB_RETRY_W = 3;
  localparam [SB_RETRY_W-1:0] SB_RETRY_CYCLES = 3'd7;

  input wire clk;
  input wire rst_n;

  input wire alloc_we;
  input wire [LK_TID_W-1:0] alloc_thread;
  input wire [LK_KIND_W-1:0] alloc_kind;
  input wire [LK_AMO_OP_W-1:0] alloc_amo_op;
  input wire [LK_SIZE_W-1:0] alloc_size;
  input wire alloc_aq;
  input wire [LK_ROB_W-1:0] alloc_rob;
  input wire [LK_LINE_W-1:0] alloc_line;
  input wire [SB_EPOCH_W-1:0] alloc_epoch;
  input wire [LK_LINE_BYTES-1:0] alloc_mask;
  input wire [8*LK_LINE_BYTES-1:0] alloc_data;

  input wire merge_we;
  input wire [LK_ROB_W-1:0] merge_rob;
  input wire [LK_LINE_BYTES-1:0] merge_mask;
  input wire [8*LK_LINE_BYTES-1:0] merge_data;
  input wire close;

  input wire pick;
  input wire rsp_we;
  input wire [SB_RSP_W-1:0] rsp_status;
  input wire [8*LK_LINE_BYTES-1:0] rsp_data;
  input wire reopen_ok;
  input wire own_sent;
  input wire own_done_valid;
  input wire [LK_LINE_W-1:0] own_done_line;
  input wire amo_we;
  input wire amo_write;
  input wire [LK_XLEN-1:0] amo_data;
  input wire [LK_BANKS-1:0] banks;  // doublewords with any byte of the mask
  input wire wr_sent;
  input wire done;

  output reg valid;
  output reg [LK_TID_W-1:0] thread;
  output reg [LK_KIND_W-1:0] kind;
  output reg [LK_AMO_OP_W-1:0] amo_op;
  output reg [LK_SIZE_W-1:0] size;
  output reg aq;
  output reg [LK_ROB_W-1:0] rob;
  output reg [LK_LINE_W-1:0] line;
  output reg [SB_EPOCH_W-1:0] epoch;
  output reg open;
  output reg [SB_STATE_W-1:0] state;
  output reg [LK_LINE_BYTES-1:0] mask;
  output reg [8*LK_LINE_BYTES-1:0] data;
  output reg no_write;

  reg [SB_RETRY_W-1:0] retry;
  wire atomic = (kind != LK_KIND_STORE);
  wire own_done_hit = own_done_valid && (own_done_line == line);

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      open <= 1'b0;
      state <= SB_IDLE;
      retry <= {SB_RETRY_W{1'b0}};
      no_write <= 1'b0;
    end else if (alloc_we) begin
      valid <= 1'b1;
      open <= (alloc_kind == LK_KIND_STORE);
      state <= SB_IDLE;
      retry <= {SB_RETRY_W{1'b0}};
      no_write <= 1'b0;
    end else if (valid) begin
      if (done) begin
        valid <= 1'b0;
        open  <= 1'b0;
      end
      if (close || wr_sent) open <= 1'b0;
      if (rsp_we && rsp_status != SB_RSP_GRANT && reopen_ok && !atomic) open <= 1'b1;
      if (amo_we) no_write <= !amo_write;

      case (state)
        SB_IDLE: if (pick) state <= SB_LOCKREQ;
        SB_LOCKREQ:
        if (rsp_we) begin
          case (rsp_status)
            SB_RSP_GRANT:  state <= atomic ? SB_AMOEXEC : SB_WRREADY;
            SB_RSP_NOTOWN: state <= SB_OWNREQ;
            default: begin
              state <= SB_BACKOFF;
              retry <= SB_RETRY_CYCLES;
            end
          endcase
        end
        SB_OWNREQ: if (own_sent) state <= SB_OWNWAIT;
        SB_OWNWAIT: if (own_done_hit) state <= SB_IDLE;
        SB_BACKOFF: begin
          retry <= retry - 1'b1;
          if (retry == {{(SB_RETRY_W - 1) {1'b0}}, 1'b1}) state <= SB_IDLE;
        end
        SB_AMOEXEC: if (amo_we) state <= SB_WRREADY;
        SB_WRREADY: if (wr_sent) state <= SB_WRWAIT;
        default: ;
      endcase
    end
  end

  // FIELDS
  // A merge overwrites the older bytes. The lock answer fills the bytes the entry does
  // not write, so the write can carry whole doublewords. A merge can come in the cycle of
  // the answer, and its bytes win.
  wire fill = rsp_we && (rsp_status == SB_RSP_GRANT) && (state == SB_LOCKREQ);
  integer b;

  always @(posedge clk) begin
    if (alloc_we) begin
      thread <= alloc_thread;
      kind <= alloc_kind;
      amo_op <= alloc_amo_op;
      size <= alloc_size;
      aq <= alloc_aq;
      rob <= alloc_rob;
      line <= alloc_line;
      epoch <= alloc_epoch;
      mask <= alloc_mask;
      data <= alloc_data;
    end else if (amo_we) begin
      for (b = 0; b < LK_BANKS; b = b + 1) begin
        if (amo_write && banks[b]) data[LK_XLEN*b+:LK_XLEN] <= amo_data;
      end
    end else begin
      if (merge_we) begin
        rob  <= merge_rob;
        mask <= mask | merge_mask;
      end
      for (b = 0; b < LK_LINE_BYTES; b = b + 1) begin
        if (merge_we && merge_mask[b]) data[8*b+:8] <= merge_data[8*b+:8];
        else if (fill && !mask[b]) data[8*b+:8] <= rsp_data[8*b+:8];
      end
    end
  end

endmodule
