// Store probe of the filter and the LQ store CAM.
module lk_dis_store #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    kill_valid,
    kill_rob,

    agu_sta_valid_s3,
    agu_sta_thread_s3,
    agu_sta_rob_s3,
    agu_sta_sq_s3,
    agu_sta_half_s3,
    agu_sta_word_s3,
    agu_sta_mask_s3,
    probe_idx,
    probe_hit,

    scam_valid,
    scam_thread,
    scam_rob,
    scam_word,
    scam_mask,

    store_hot,
    store_sq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam T = LK_THREADS;
  localparam RW = LK_ROB_W;
  localparam JW = LK_SQ_IDX_W;
  localparam FIW = LK_FLT_IDX_W;
  localparam HALF_IDX_W = LK_FLT_HASHES * FIW;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam LINE_LSB = LK_LINE_OFF_W - LK_WORD_OFF_W;

  input wire clk;
  input wire rst_n;

  input wire [T-1:0] kill_valid;
  input wire [T*RW-1:0] kill_rob;

  input wire agu_sta_valid_s3;
  input wire [LK_TID_W-1:0] agu_sta_thread_s3;
  input wire [RW-1:0] agu_sta_rob_s3;
  input wire [JW-1:0] agu_sta_sq_s3;
  input wire agu_sta_half_s3;
  input wire [WORD_W-1:0] agu_sta_word_s3;
  input wire [LK_WORD_BYTES-1:0] agu_sta_mask_s3;
  output wire [HALF_IDX_W-1:0] probe_idx;
  input wire probe_hit;

  output reg scam_valid;
  output reg [LK_TID_W-1:0] scam_thread;
  output reg [RW-1:0] scam_rob;
  output reg [2*WORD_W-1:0] scam_word;
  output reg [2*LK_WORD_BYTES-1:0] scam_mask;

  output reg [T-1:0] store_hot;  // store result per thread
  output reg [JW-1:0] store_sq;

  // S3 PROBE
  wire [FIW-1:0] index_a;
  wire [FIW-1:0] index_b;

  lk_h3_hash #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_hash (
      .line_addr(agu_sta_word_s3[WORD_W-1:LINE_LSB]),
      .index_a  (index_a),
      .index_b  (index_b)
  );

  assign probe_idx = {index_b, index_a};

  wire [RW-1:0] kill_from = kill_rob[agu_sta_thread_s3*RW+:RW];
  wire killed_s3 = kill_valid[agu_sta_thread_s3] && lk_rob_at_or_after(agu_sta_rob_s3, kill_from);

  // S4 STORE CAM
  // The half goes in its own place of the CAM port, and the other half's
  // zero mask marks it absent.
  reg [JW-1:0] sq_index_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scam_valid <= 1'b0;
    else scam_valid <= agu_sta_valid_s3 && probe_hit && !killed_s3;
  end

  always @(posedge clk) begin
    scam_thread <= agu_sta_thread_s3;
    scam_rob <= agu_sta_rob_s3;
    sq_index_s4 <= agu_sta_sq_s3;
    scam_word <= agu_sta_half_s3 ? {agu_sta_word_s3, {WORD_W{1'b0}}} :
        {{WORD_W{1'b0}}, agu_sta_word_s3};
    scam_mask <= agu_sta_half_s3 ? {agu_sta_mask_s3, {LK_WORD_BYTES{1'b0}}} :
        {{LK_WORD_BYTES{1'b0}}, agu_sta_mask_s3};
  end

  // S5 RESULT
  // The thread is kept decoded, which takes its select off the violation choice.
  integer thread;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_hot <= {T{1'b0}};
    else
      for (thread = 0; thread < T; thread = thread + 1)
      store_hot[thread] <= scam_valid && scam_thread == thread[LK_TID_W-1:0];
  end

  always @(posedge clk) store_sq <= sq_index_s4;

endmodule
