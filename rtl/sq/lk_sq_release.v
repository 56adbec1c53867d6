// Store queue release select and the release port fields.
module lk_sq_release #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    head_ready,
    head_onehot,
    two_lines,
    entry_thread,
    entry_kind,
    entry_amo_op,
    entry_aq,
    entry_rob,
    entry_size,
    entry_offset,
    entry_frame0,
    entry_frame1,
    entry_mask0,
    entry_mask1,
    entry_data,

    release_fire,
    release_thread,
    release_onehot,

    sq_rel_valid,
    sq_rel_ready,
    sq_rel_pair_ready,
    sq_rel_thread,
    sq_rel_kind,
    sq_rel_amo_op,
    sq_rel_aq,
    sq_rel_rob,
    sq_rel_size,
    sq_rel_word0,
    sq_rel_mask0,
    sq_rel_word1,
    sq_rel_mask1,
    sq_rel_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = SQ_ENTRIES;
  localparam WORD_IDX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam PA_WORD_W = LK_PA_W - LK_WORD_OFF_W;

  input wire clk;
  input wire rst_n;

  // RING HEADS AND ENTRY FIELDS
  input wire [LK_THREADS-1:0] head_ready;  // per thread, the head may leave
  input wire [LK_THREADS*N-1:0] head_onehot;
  input wire [N-1:0] two_lines;  // store whose halves fall in two lines
  input wire [N*LK_TID_W-1:0] entry_thread;
  input wire [N*LK_KIND_W-1:0] entry_kind;
  input wire [N*LK_AMO_OP_W-1:0] entry_amo_op;
  input wire [N-1:0] entry_aq;
  input wire [N*LK_ROB_W-1:0] entry_rob;
  input wire [N*LK_SIZE_W-1:0] entry_size;
  input wire [N*LK_PAGE_OFF_W-1:0] entry_offset;
  input wire [N*LK_PPN_W-1:0] entry_frame0;
  input wire [N*LK_PPN_W-1:0] entry_frame1;
  input wire [N*LK_WORD_BYTES-1:0] entry_mask0;
  input wire [N*LK_WORD_BYTES-1:0] entry_mask1;
  input wire [N*LK_XLEN-1:0] entry_data;

  // RELEASE STROBES
  output wire release_fire;
  output wire release_thread;
  output wire [N-1:0] release_onehot;

  // RELEASE PORT
  output wire sq_rel_valid;
  input wire [LK_THREADS-1:0] sq_rel_ready;  // per thread, room for one entry
  input wire [LK_THREADS-1:0] sq_rel_pair_ready;  // per thread, room for two
  output wire [LK_TID_W-1:0] sq_rel_thread;
  output wire [LK_KIND_W-1:0] sq_rel_kind;
  output wire [LK_AMO_OP_W-1:0] sq_rel_amo_op;
  output wire sq_rel_aq;
  output wire [LK_ROB_W-1:0] sq_rel_rob;
  output wire [LK_SIZE_W-1:0] sq_rel_size;
  output wire [PA_WORD_W-1:0] sq_rel_word0;
  output wire [LK_WORD_BYTES-1:0] sq_rel_mask0;
  output wire [PA_WORD_W-1:0] sq_rel_word1;
  output wire [LK_WORD_BYTES-1:0] sq_rel_mask1;
  output wire [LK_XLEN-1:0] sq_rel_data;

  genvar index;

  // ENTRY FIELDS
  wire [LK_TID_W-1:0] thread[0:N-1];
  wire [LK_KIND_W-1:0] kind[0:N-1];
  wire [LK_AMO_OP_W-1:0] amo_op[0:N-1];
  wire [LK_ROB_W-1:0] rob[0:N-1];
  wire [LK_SIZE_W-1:0] size[0:N-1];
  wire [LK_PAGE_OFF_W-1:0] va[0:N-1];  // page offset only
  wire [LK_PPN_W-1:0] frame0[0:N-1];
  wire [LK_PPN_W-1:0] frame1[0:N-1];
  wire [LK_WORD_BYTES-1:0] mask0[0:N-1];
  wire [LK_WORD_BYTES-1:0] mask1[0:N-1];
  wire [LK_XLEN-1:0] data[0:N-1];
  wire [N-1:0] aq = entry_aq;

  generate
    for (index = 0; index < N; index = index + 1) begin : g_field
      assign thread[index] = entry_thread[index*LK_TID_W+:LK_TID_W];
      assign kind[index] = entry_kind[index*LK_KIND_W+:LK_KIND_W];
      assign amo_op[index] = entry_amo_op[index*LK_AMO_OP_W+:LK_AMO_OP_W];
      assign rob[index] = entry_rob[index*LK_ROB_W+:LK_ROB_W];
      assign size[index] = entry_size[index*LK_SIZE_W+:LK_SIZE_W];
      assign va[index] = entry_offset[index*LK_PAGE_OFF_W+:LK_PAGE_OFF_W];
      assign frame0[index] = entry_frame0[index*LK_PPN_W+:LK_PPN_W];
      assign frame1[index] = entry_frame1[index*LK_PPN_W+:LK_PPN_W];
      assign mask0[index] = entry_mask0[index*LK_WORD_BYTES+:LK_WORD_BYTES];
      assign mask1[index] = entry_mask1[index*LK_WORD_BYTES+:LK_WORD_BYTES];
      assign data[index] = entry_data[index*LK_XLEN+:LK_XLEN];
    end
  endgenerate

  // OFFERS
  wire [LK_THREADS-1:0] head_two_lines;
  wire [LK_THREADS-1:0] offer_ok;
  reg last_thread_q;

  generate
    for (index = 0; index < LK_THREADS; index = index + 1) begin : g_offer
      wire [N-1:0] onehot = head_onehot[index*N+:N];
      assign head_two_lines[index] = |(onehot & two_lines);
      assign offer_ok[index] = head_ready[index] && sq_rel_ready[index] &&
          (!head_two_lines[index] || sq_rel_pair_ready[index]);
    end
  endgenerate

  // RELEASE SELECT
  // A thread is offered only while the store buffer has room for its head, so every
  // offer is taken and a full thread never holds back the other. Threads alternate when
  // both can go.
  assign release_thread = (offer_ok[0] && offer_ok[1]) ? ~last_thread_q : offer_ok[1];
  assign release_onehot = head_onehot[release_thread*N+:N];
  assign sq_rel_valid   = |offer_ok;
  assign release_fire   = sq_rel_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_thread_q <= 1'b0;
    else if (release_fire) last_thread_q <= release_thread;
  end

  // HEAD FIELDS PER THREAD
  // Each thread's port fields are built from its own head ahead of the thread choice, so the
  // late pair ready steers only the last 2:1 mux.
  wire [LK_THREADS*LK_TID_W-1:0] head_thread;
  wire [LK_THREADS*LK_KIND_W-1:0] head_kind;
  wire [LK_THREADS*LK_AMO_OP_W-1:0] head_amo_op;
  wire [LK_THREADS-1:0] head_aq;
  wire [LK_THREADS*LK_ROB_W-1:0] head_rob;
  wire [LK_THREADS*LK_SIZE_W-1:0] head_size;
  wire [LK_THREADS*PA_WORD_W-1:0] head_word0;
  wire [LK_THREADS*LK_WORD_BYTES-1:0] head_mask0;
  wire [LK_THREADS*PA_WORD_W-1:0] head_word1;
  wire [LK_THREADS*LK_WORD_BYTES-1:0] head_mask1;
  wire [LK_THREADS*LK_XLEN-1:0] head_data;

  generate
    for (index = 0; index < LK_THREADS; index = index + 1) begin : g_head
      reg [LK_TID_W-1:0] release_thread_field;
      reg [LK_KIND_W-1:0] release_kind;
      reg [LK_AMO_OP_W-1:0] release_amo_op;
      reg release_aq;
      reg [LK_ROB_W-1:0] release_rob;
      reg [LK_SIZE_W-1:0] release_size;
      reg [LK_PAGE_OFF_W-1:0] release_offset;
      reg [LK_PPN_W-1:0] release_frame0;
      reg [LK_PPN_W-1:0] release_frame1;
      reg [LK_WORD_BYTES-1:0] release_mask0;
      reg [LK_WORD_BYTES-1:0] release_mask1;
      reg [LK_XLEN-1:0] release_raw;
      reg [LK_XLEN-1:0] release_in_place;
      reg [LK_WORD_OFF_W-1:0] source_byte;
      wire [WORD_IDX_W-1:0] release_next_word;
      wire release_fence;
      integer entry;
      integer byte_index;

      always @(*) begin
        release_thread_field = {LK_TID_W{1'b0}};
        release_kind = {LK_KIND_W{1'b0}};
        release_amo_op = {LK_AMO_OP_W{1'b0}};
        release_aq = 1'b0;
        release_rob = {LK_ROB_W{1'b0}};
        release_size = {LK_SIZE_W{1'b0}};
        release_offset = {LK_PAGE_OFF_W{1'b0}};
        release_frame0 = {LK_PPN_W{1'b0}};
        release_frame1 = {LK_PPN_W{1'b0}};
        release_mask0 = {LK_WORD_BYTES{1'b0}};
        release_mask1 = {LK_WORD_BYTES{1'b0}};
        release_raw = {LK_XLEN{1'b0}};
        for (entry = 0; entry < N; entry = entry + 1) begin
          if (head_onehot[index*N+entry]) begin
            release_thread_field = release_thread_field | thread[entry];
            release_kind = release_kind | kind[entry];
            release_amo_op = release_amo_op | amo_op[entry];
            release_aq = release_aq | aq[entry];
            release_rob = release_rob | rob[entry];
            release_size = release_size | size[entry];
            release_offset = release_offset | va[entry][LK_PAGE_OFF_W-1:0];
            release_frame0 = release_frame0 | frame0[entry];
            release_frame1 = release_frame1 | frame1[entry];
            release_mask0 = release_mask0 | mask0[entry];
            release_mask1 = release_mask1 | mask1[entry];
            release_raw = release_raw | data[entry];
          end
        end
      end

      // Lane j takes store byte (j - VA[2:0]) mod 8.
      always @(*) begin
        for (byte_index = 0; byte_index < LK_WORD_BYTES; byte_index = byte_index + 1) begin
          source_byte = byte_index[LK_WORD_OFF_W-1:0] - release_offset[LK_WORD_OFF_W-1:0];
          release_in_place[8*byte_index+:8] = release_raw[8*source_byte+:8];
        end
      end

      assign release_next_word = release_offset[LK_PAGE_OFF_W-1:LK_WORD_OFF_W] + 1'b1;
      assign release_fence = (release_kind == LK_KIND_FENCE);

      assign head_thread[index*LK_TID_W+:LK_TID_W] = release_thread_field;
      assign head_kind[index*LK_KIND_W+:LK_KIND_W] = release_kind;
      assign head_amo_op[index*LK_AMO_OP_W+:LK_AMO_OP_W] = release_amo_op;
      assign head_aq[index] = release_aq;
      assign head_rob[index*LK_ROB_W+:LK_ROB_W] = release_rob;
      assign head_size[index*LK_SIZE_W+:LK_SIZE_W] = release_size;
      assign head_word0[index*PA_WORD_W+:PA_WORD_W] = {
        release_frame0, release_offset[LK_PAGE_OFF_W-1:LK_WORD_OFF_W]
      };
      assign head_word1[index*PA_WORD_W+:PA_WORD_W] = {release_frame1, release_next_word};
      assign head_mask0[index*LK_WORD_BYTES+:LK_WORD_BYTES] =
          release_fence ? {LK_WORD_BYTES{1'b0}} : release_mask0;
      assign head_mask1[index*LK_WORD_BYTES+:LK_WORD_BYTES] =
          release_fence ? {LK_WORD_BYTES{1'b0}} : release_mask1;
      assign head_data[index*LK_XLEN+:LK_XLEN] =
          (release_fence || (release_kind == LK_KIND_LR)) ? {LK_XLEN{1'b0}} : release_in_place;
    end
  endgenerate

  // RELEASE PORT
  assign sq_rel_thread = head_thread[release_thread*LK_TID_W+:LK_TID_W];
  assign sq_rel_kind = head_kind[release_thread*LK_KIND_W+:LK_KIND_W];
  assign sq_rel_amo_op = head_amo_op[release_thread*LK_AMO_OP_W+:LK_AMO_OP_W];
  assign sq_rel_aq = head_aq[release_thread];
  assign sq_rel_rob = head_rob[release_thread*LK_ROB_W+:LK_ROB_W];
  assign sq_rel_size = head_size[release_thread*LK_SIZE_W+:LK_SIZE_W];
  assign sq_rel_word0 = head_word0[release_thread*PA_WORD_W+:PA_WORD_W];
  assign sq_rel_mask0 = head_mask0[release_thread*LK_WORD_BYTES+:LK_WORD_BYTES];
  // The next word takes an AND-OR instead of a mux, so synthesis cannot move the two adders
  // behind the thread choice as one.
  assign sq_rel_word1 = ({PA_WORD_W{~release_thread}} & head_word1[0+:PA_WORD_W]) |
      ({PA_WORD_W{release_thread}} & head_word1[PA_WORD_W+:PA_WORD_W]);
  assign sq_rel_mask1 = head_mask1[release_thread*LK_WORD_BYTES+:LK_WORD_BYTES];
  assign sq_rel_data = head_data[release_thread*LK_XLEN+:LK_XLEN];

endmodule
