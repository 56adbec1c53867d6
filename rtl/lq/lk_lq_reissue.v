// Oldest-first pick of woken parked loads into the re-issue register.
module lk_lq_reissue #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    entry_woken,
    entry_thread,
    entry_epoch,
    entry_rob,
    entry_va,
    entry_size,
    entry_signed,
    entry_split,
    older,
    kill_mask,
    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,
    take_mask,

    rei_valid,
    rei_ready,
    rei_thread,
    rei_lq,
    rei_epoch,
    rei_rob,
    rei_va,
    rei_size,
    rei_signed,
    rei_split
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;

  input wire clk;
  input wire rst_n;

  input wire [N-1:0] entry_woken;
  input wire [N-1:0] entry_thread;
  input wire [N-1:0] entry_epoch;
  input wire [N*LK_ROB_W-1:0] entry_rob;
  input wire [N*LK_VA_W-1:0] entry_va;
  input wire [N*LK_SIZE_W-1:0] entry_size;
  input wire [N-1:0] entry_signed;
  input wire [N-1:0] entry_split;
  input wire [N*N-1:0] older;
  // The pick and the register are judged by their own thread and ROB id, not by the kill mask.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [N-1:0] kill_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LK_THREADS-1:0] kill_valid;  // core flush per thread
  input wire [LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;  // violation per thread
  input wire [LK_ROB_W-1:0] viol_rob;
  output wire [N-1:0] take_mask;

  output reg rei_valid;
  input wire rei_ready;
  output reg [LK_TID_W-1:0] rei_thread;
  output reg [IW-1:0] rei_lq;
  output reg rei_epoch;
  output reg [LK_ROB_W-1:0] rei_rob;
  output reg [LK_VA_W-1:0] rei_va;
  output reg [LK_SIZE_W-1:0] rei_size;
  output reg rei_signed;
  output reg rei_split;

  // PICK
  // The pick runs from registers alone. A pick that this cycle's kill covers is not loaded, and
  // the register stays empty for the cycle rather than wait on the kill mask for a second choice.
  wire [N-1:0] oldest_hot;
  wire [IW-1:0] oldest_index;
  wire any_woken;

  lk_age_oldest #(
      .ENTRIES(N),
      .INDEX_W(IW)
  ) u_oldest (
      .candidates  (entry_woken),
      .older       (older),
      .oldest_hot  (oldest_hot),
      .oldest_index(oldest_index),
      .any         (any_woken)
  );

  wire load_register = !rei_valid || rei_ready;
  assign take_mask = load_register ? oldest_hot : {N{1'b0}};

  // KILL CHECKS
  reg held_killed;
  reg pick_killed;
  reg [LK_TID_W-1:0] pick_thread;
  reg pick_epoch;
  reg [LK_ROB_W-1:0] pick_rob;
  reg [LK_VA_W-1:0] pick_va;
  reg [LK_SIZE_W-1:0] pick_size;
  reg pick_signed;
  reg pick_split;
  integer entry;

  always @(*) begin
    held_killed =
        lk_rob_killed(rei_rob, kill_valid[rei_thread], kill_rob, viol_kill[rei_thread], viol_rob);
    pick_thread = {LK_TID_W{1'b0}};
    pick_epoch = 1'b0;
    pick_rob = {LK_ROB_W{1'b0}};
    pick_va = {LK_VA_W{1'b0}};
    pick_size = {LK_SIZE_W{1'b0}};
    pick_signed = 1'b0;
    pick_split = 1'b0;
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (oldest_hot[entry]) begin
        pick_thread = pick_thread | entry_thread[entry];
        pick_epoch = pick_epoch | entry_epoch[entry];
        pick_rob = pick_rob | entry_rob[entry*LK_ROB_W+:LK_ROB_W];
        pick_va = pick_va | entry_va[entry*LK_VA_W+:LK_VA_W];
        pick_size = pick_size | entry_size[entry*LK_SIZE_W+:LK_SIZE_W];
        pick_signed = pick_signed | entry_signed[entry];
        pick_split = pick_split | entry_split[entry];
      end
    end
    pick_killed = lk_rob_killed(pick_rob, kill_valid[pick_thread], kill_rob, viol_kill[pick_thread],
                                viol_rob);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rei_valid <= 1'b0;
    else if (load_register) rei_valid <= any_woken && !pick_killed;
    else if (held_killed) rei_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (load_register) begin
      rei_thread <= pick_thread;
      rei_lq     <= oldest_index;
      rei_epoch  <= pick_epoch;
      rei_rob    <= pick_rob;
      rei_va     <= pick_va;
      rei_size   <= pick_size;
      rei_signed <= pick_signed;
      rei_split  <= pick_split;
    end
  end

endmodule
