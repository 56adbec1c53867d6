// One store queue entry with its op fields, address and data state.
module lk_sq_entry #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    alloc_we,
    alloc_kill,
    alloc_thread,
    alloc_kind,
    alloc_amo_op,
    alloc_aq,
    alloc_rob,

    kill,
    commit_we,
    release_we,

    s1_we,
    s1_va,
    s1_size,
    page_we,
    page_va,
    s2_we,
    s2_half,
    s2_miss,
    s2_fault,
    s2_frame,
    walk_done,
    rei_take,

    std_we,
    std_data,

    valid,
    linger,
    thread,
    kind,
    amo_op,
    aq,
    rob,
    committed,
    va,
    size,
    mask0,
    mask1,
    offv,
    pav0,
    pav1,
    frame0,
    frame1,
    walk_wait,
    rei,
    in_pass,
    exc,
    datav,
    data,
    leave_ok
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire alloc_we;
  input wire alloc_kill;  // the same cycle's kill takes the new op
  input wire [LK_TID_W-1:0] alloc_thread;
  input wire [LK_KIND_W-1:0] alloc_kind;
  input wire [LK_AMO_OP_W-1:0] alloc_amo_op;
  input wire alloc_aq;
  input wire [LK_ROB_W-1:0] alloc_rob;

  input wire kill;
  input wire commit_we;
  input wire release_we;

  input wire s1_we;
  // Only the page offset of the S1 VA is taken here. Its page number comes on page_va in the
  // next cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_VA_W-1:0] s1_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LK_SIZE_W-1:0] s1_size;
  input wire page_we;
  input wire [LK_VA_W-LK_PAGE_OFF_W-1:0] page_va;
  input wire s2_we;
  input wire s2_half;
  input wire s2_miss;
  input wire s2_fault;
  input wire [LK_PPN_W-1:0] s2_frame;
  input wire [LK_THREADS-1:0] walk_done;
  input wire rei_take;

  input wire std_we;
  input wire [LK_XLEN-1:0] std_data;

  output reg valid;
  output reg linger;
  output reg [LK_TID_W-1:0] thread;
  output reg [LK_KIND_W-1:0] kind;
  output reg [LK_AMO_OP_W-1:0] amo_op;
  output reg aq;
  output reg [LK_ROB_W-1:0] rob;
  output reg committed;
  output reg [LK_VA_W-1:0] va;
  output reg [LK_SIZE_W-1:0] size;
  output reg [LK_WORD_BYTES-1:0] mask0;
  output wire [LK_WORD_BYTES-1:0] mask1;
  output reg offv;
  output reg pav0;
  output reg pav1;
  output reg [LK_PPN_W-1:0] frame0;
  output reg [LK_PPN_W-1:0] frame1;
  output reg walk_wait;
  output reg rei;
  output reg in_pass;  // between S1 and the S2 of the last half
  output reg exc;
  output reg datav;
  output reg [LK_XLEN-1:0] data;
  output wire leave_ok;

  // S1 MASKS
  reg  [  LK_WORD_BYTES-1:0] size_mask;
  wire [2*LK_WORD_BYTES-1:0] window_mask;
  wire                       walk_match;

  always @(*) begin
    case (s1_size)
      LK_SIZE_BYTE: size_mask = 8'h01;
      LK_SIZE_HALF: size_mask = 8'h03;
      LK_SIZE_WORD: size_mask = 8'h0f;
      default:      size_mask = 8'hff;
    endcase
  end

  assign window_mask = {8'h00, size_mask} << s1_va[LK_WORD_OFF_W-1:0];
  assign walk_match  = walk_done[thread];

  // CONTROL STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid     <= 1'b0;
      linger    <= 1'b0;
      thread    <= {LK_TID_W{1'b0}};
      kind      <= LK_KIND_STORE;
      aq        <= 1'b0;
      rob       <= {LK_ROB_W{1'b0}};
      committed <= 1'b0;
      offv      <= 1'b0;
      pav0      <= 1'b0;
      pav1      <= 1'b0;
      walk_wait <= 1'b0;
      rei       <= 1'b0;
      in_pass   <= 1'b0;
      exc       <= 1'b0;
      datav     <= 1'b0;
    end else begin
      linger <= release_we;

      // Allocation
      // A killed allocation still writes the fields and clears the state, and only its valid
      // bit stays clear, so the late kill reaches one flop per entry.
      if (alloc_we) begin
        valid     <= !alloc_kill;
        thread    <= alloc_thread;
        kind      <= alloc_kind;
        aq        <= alloc_aq;
        rob       <= alloc_rob;
        committed <= 1'b0;
        offv      <= 1'b0;
        pav0      <= 1'b0;
        pav1      <= 1'b0;
        walk_wait <= 1'b0;
        rei       <= 1'b0;
        in_pass   <= 1'b0;
        exc       <= 1'b0;
        datav     <= 1'b0;
      end else begin
        if (kill || release_we) valid <= 1'b0;
        if (commit_we) committed <= 1'b1;

        // Address state
        if (s1_we) begin
          offv      <= 1'b1;
          pav0      <= 1'b0;
          pav1      <= ~|window_mask[2*LK_WORD_BYTES-1:LK_WORD_BYTES];
          walk_wait <= 1'b0;
          rei       <= 1'b0;
          in_pass   <= 1'b1;
        end else begin
          if (s2_we && (s2_half || ~|mask1)) in_pass <= 1'b0;

          if (s2_we && s2_fault) exc <= 1'b1;
          if (s2_we && !s2_fault && !s2_miss) begin
            if (s2_half) pav1 <= 1'b1;
            else pav0 <= 1'b1;
          end

          // A miss waits for a walk that ends after it, because the TLB ends one for
          // every miss in a later cycle. A pulse in the cycle of a miss belongs to an
          // older walk. The latest miss of a split store decides.
          if (s2_we && !s2_fault && s2_miss) begin
            walk_wait <= 1'b1;
            rei       <= 1'b0;
          end else if (walk_wait && walk_match) begin
            walk_wait <= 1'b0;
            rei       <= 1'b1;
          end else if (rei_take) begin
            rei <= 1'b0;
          end
        end

        if (std_we) datav <= 1'b1;
      end
    end
  end

  // DATAPATH FIELDS
  // An access of at most eight bytes never reaches the last byte of the two-word window, so
  // that mask bit is not stored.
  reg [LK_WORD_BYTES-2:0] mask1_low;

  assign mask1 = {1'b0, mask1_low};

  always @(posedge clk) begin
    if (alloc_we) amo_op <= alloc_amo_op;
    if (page_we) va[LK_VA_W-1:LK_PAGE_OFF_W] <= page_va;
    if (s1_we) begin
      va[LK_PAGE_OFF_W-1:0] <= s1_va[LK_PAGE_OFF_W-1:0];
      size <= s1_size;
      mask0 <= window_mask[LK_WORD_BYTES-1:0];
      mask1_low <= window_mask[2*LK_WORD_BYTES-2:LK_WORD_BYTES];
    end
    if (s2_we && !s2_fault && !s2_miss) begin
      if (s2_half) frame1 <= s2_frame;
      else frame0 <= s2_frame;
    end
    if (std_we) data <= std_data;
  end

  // RELEASE CONDITION
  assign leave_ok = valid && committed && !exc &&
      ((kind == LK_KIND_FENCE) ||
       (offv && pav0 && pav1 && ((kind == LK_KIND_LR) || datav)));

endmodule
