// Store CAM of the load queue, searched at S4 with the result registered for S5.
module lk_lq_scam #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    scam_valid,
    scam_thread,
    scam_rob,
    scam_word,
    scam_mask,

    entry_live,
    entry_thread,
    entry_rob,
    entry_pc,
    entry_exec,
    entry_fwd_sq,
    entry_word,
    entry_mask,
    entry_fwd_rob,
    older,

    scam_hit,
    scam_ld_rob,
    scam_ld_pc
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam MW = LK_WORD_BYTES;

  input wire clk;
  input wire rst_n;

  input wire scam_valid;
  input wire [LK_TID_W-1:0] scam_thread;
  input wire [LK_ROB_W-1:0] scam_rob;
  input wire [2*WORD_W-1:0] scam_word;
  input wire [2*MW-1:0] scam_mask;

  input wire [N-1:0] entry_live;
  input wire [N-1:0] entry_thread;
  input wire [N*LK_ROB_W-1:0] entry_rob;
  input wire [N*LK_PC_W-1:0] entry_pc;
  input wire [2*N-1:0] entry_exec;
  input wire [2*N-1:0] entry_fwd_sq;
  input wire [2*N*WORD_W-1:0] entry_word;
  input wire [2*N*MW-1:0] entry_mask;
  input wire [2*N*LK_ROB_W-1:0] entry_fwd_rob;
  input wire [N*N-1:0] older;

  output reg scam_hit;
  output reg [LK_ROB_W-1:0] scam_ld_rob;
  output reg [LK_PC_W-1:0] scam_ld_pc;

  // MATCH PER ENTRY
  reg [N-1:0] stale;
  reg load_younger;
  reg fwd_fresh;
  reg half_stale;
  reg overlap;
  integer entry;
  integer half;
  integer part;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      load_younger = lk_rob_older(scam_rob, entry_rob[entry*LK_ROB_W+:LK_ROB_W]);
      half_stale   = 1'b0;
      for (half = 0; half < 2; half = half + 1) begin
        overlap = 1'b0;
        for (part = 0; part < 2; part = part + 1)
        overlap = overlap ||
            (entry_word[(half*N+entry)*WORD_W+:WORD_W] == scam_word[part*WORD_W+:WORD_W] &&
             |(entry_mask[(half*N+entry)*MW+:MW] & scam_mask[part*MW+:MW]));

        // A half that forwarded from this store or a younger one did not read stale bytes.
        fwd_fresh = entry_fwd_sq[half*N+entry] &&
            lk_rob_at_or_after(entry_fwd_rob[(half*N+entry)*LK_ROB_W+:LK_ROB_W], scam_rob);
        half_stale = half_stale || (entry_exec[half*N+entry] && overlap && !fwd_fresh);
      end
      stale[entry] = scam_valid && entry_live[entry] && entry_thread[entry] == scam_thread &&
          load_younger && half_stale;
    end
  end

  // OLDEST STALE LOAD
  wire [N-1:0] oldest_hot;
  wire [IW-1:0] oldest_index_unused;
  wire any_stale;

  lk_age_oldest #(
      .ENTRIES(N),
      .INDEX_W(IW),
      .ENCODE (0)
  ) u_oldest (
      .candidates  (stale),
      .older       (older),
      .oldest_hot  (oldest_hot),
      .oldest_index(oldest_index_unused),
      .any         (any_stale)
  );

  reg [LK_ROB_W-1:0] oldest_rob;
  reg [ LK_PC_W-1:0] oldest_pc;

  always @(*) begin
    oldest_rob = {LK_ROB_W{1'b0}};
    oldest_pc  = {LK_PC_W{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (oldest_hot[entry]) begin
        oldest_rob = oldest_rob | entry_rob[entry*LK_ROB_W+:LK_ROB_W];
        oldest_pc  = oldest_pc | entry_pc[entry*LK_PC_W+:LK_PC_W];
      end
    end
  end

  // S5 RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scam_hit <= 1'b0;
    else scam_hit <= any_stale;
  end

  always @(posedge clk) begin
    scam_ld_rob <= oldest_rob;
    scam_ld_pc  <= oldest_pc;
  end

endmodule
