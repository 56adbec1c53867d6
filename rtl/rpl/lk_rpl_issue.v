// Oldest-first re-issue of woken replay entries into one register per load pipe.
module lk_rpl_issue #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    entry_ready,
    entry_drop,
    entry_stale,
    entry_thread,
    entry_rob,
    entry_lq,
    entry_epoch,
    entry_va,
    entry_size,
    entry_signed,
    entry_split,
    older,

    load_mask,
    take_mask,

    rpl_rei_valid,
    rpl_rei_thread,
    rpl_rei_rob,
    rpl_rei_lq,
    rpl_rei_epoch,
    rpl_rei_va,
    rpl_rei_size,
    rpl_rei_signed,
    rpl_rei_split,
    agu_rei_ready,
    rei_entry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LK_RPL_ENTRIES;
  localparam P = LK_LD_PIPES;
  localparam IW = LK_LQ_IDX_W;
  localparam RW = LK_ROB_W;
  localparam EW = LK_RPL_IDX_W;

  input wire clk;
  input wire rst_n;

  input wire [N-1:0] entry_ready;
  input wire [N-1:0] entry_drop;
  input wire [N-1:0] entry_stale;
  input wire [N*LK_TID_W-1:0] entry_thread;
  input wire [N*RW-1:0] entry_rob;
  input wire [N*IW-1:0] entry_lq;
  input wire [N-1:0] entry_epoch;
  input wire [N*LK_VA_W-1:0] entry_va;
  input wire [N*LK_SIZE_W-1:0] entry_size;
  input wire [N-1:0] entry_signed;
  input wire [N-1:0] entry_split;
  input wire [N*N-1:0] older;

  output reg [N-1:0] load_mask;
  output reg [N-1:0] take_mask;

  output reg [P-1:0] rpl_rei_valid;
  output reg [P*LK_TID_W-1:0] rpl_rei_thread;
  output reg [P*RW-1:0] rpl_rei_rob;
  output reg [P*IW-1:0] rpl_rei_lq;
  output reg [P-1:0] rpl_rei_epoch;
  output reg [P*LK_VA_W-1:0] rpl_rei_va;
  output reg [P*LK_SIZE_W-1:0] rpl_rei_size;
  output reg [P-1:0] rpl_rei_signed;
  output reg [P-1:0] rpl_rei_split;
  input wire [P-1:0] agu_rei_ready;
  output reg [P*EW-1:0] rei_entry;

  integer entry;
  integer pipe;

  // OLDEST AND SECOND OLDEST PER THREAD
  wire [N-1:0] first_hot;
  wire [N-1:0] second_hot;

  wire [2*EW-1:0] index_unused;
  wire [1:0] any_unused;

  lk_age_oldest #(
      .ENTRIES(N),
      .INDEX_W(EW),
      .ENCODE (0)
  ) u_first (
      .candidates  (entry_ready),
      .older       (older),
      .oldest_hot  (first_hot),
      .oldest_index(index_unused[0+:EW]),
      .any         (any_unused[0])
  );

  lk_age_oldest #(
      .ENTRIES(N),
      .INDEX_W(EW),
      .ENCODE (0)
  ) u_second (
      .candidates  (entry_ready & ~first_hot),
      .older       (older),
      .oldest_hot  (second_hot),
      .oldest_index(index_unused[EW+:EW]),
      .any         (any_unused[1])
  );

  reg [N-1:0] thread1_mask;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      thread1_mask[entry] = entry_thread[entry*LK_TID_W];
    end
  end

  wire [N-1:0] first0 = first_hot & ~thread1_mask;
  wire [N-1:0] first1 = first_hot & thread1_mask;
  wire [N-1:0] second0 = second_hot & ~thread1_mask;
  wire [N-1:0] second1 = second_hot & thread1_mask;
  wire has0 = |first0;
  wire has1 = |first1;

  // REGISTER STATE
  reg rr_q;  // thread that wins the next tie
  // A register whose load is killed is cleared and loads again in the next
  // cycle. Freeing it at once would put the kill compare in front of the
  // oldest selects.
  reg [P-1:0] take;
  reg [P-1:0] held_stale;
  reg [P-1:0] held_drop;
  reg [P-1:0] reg_free;

  always @(*) begin
    take_mask = {N{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      take[pipe] = rpl_rei_valid[pipe] && agu_rei_ready[pipe];
      held_stale[pipe] = rpl_rei_valid[pipe] && entry_stale[rei_entry[pipe*EW+:EW]];
      held_drop[pipe] = rpl_rei_valid[pipe] && entry_drop[rei_entry[pipe*EW+:EW]];
      reg_free[pipe] = !rpl_rei_valid[pipe] || take[pipe] || held_stale[pipe];
      if (take[pipe]) take_mask[rei_entry[pipe*EW+:EW]] = 1'b1;
    end
  end

  // ASSIGNMENT TO PIPES
  // With ready loads in both threads each gets one register, the round-robin
  // thread first, and a lone thread fills both with its two oldest. Both
  // candidates are read out before the late pipe readies decide which
  // register loads which.
  localparam CANDIDATES = 2;

  wire [N-1:0] win_first = rr_q ? first1 : first0;
  wire [N-1:0] lose_first = rr_q ? first0 : first1;
  wire [N-1:0] lone_first = has0 ? first0 : first1;
  wire [N-1:0] lone_second = has0 ? second0 : second1;
  wire both = has0 && has1;
  wire [CANDIDATES*N-1:0] cand_hot = {
    both ? lose_first : lone_second, both ? win_first : lone_first
  };

  // dropped candidate leaves its register empty
  reg [CANDIDATES-1:0] cand_valid;
  reg [CANDIDATES*EW-1:0] cand_entry;
  reg [CANDIDATES*LK_TID_W-1:0] cand_thread;
  reg [CANDIDATES*RW-1:0] cand_rob;
  reg [CANDIDATES*IW-1:0] cand_lq;
  reg [CANDIDATES-1:0] cand_epoch;
  reg [CANDIDATES*LK_VA_W-1:0] cand_va;
  reg [CANDIDATES*LK_SIZE_W-1:0] cand_size;
  reg [CANDIDATES-1:0] cand_signed;
  reg [CANDIDATES-1:0] cand_split;
  integer cand;

  always @(*) begin
    for (cand = 0; cand < CANDIDATES; cand = cand + 1) begin
      cand_valid[cand] = (|cand_hot[cand*N+:N]) && !(|(cand_hot[cand*N+:N] & entry_drop));
      cand_entry[cand*EW+:EW] = {EW{1'b0}};
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (cand_hot[cand*N+entry])
          cand_entry[cand*EW+:EW] = cand_entry[cand*EW+:EW] | entry[EW-1:0];
      end
      cand_thread[cand*LK_TID_W+:LK_TID_W] = entry_thread[cand_entry[cand*EW+:EW]*LK_TID_W+:LK_TID_W];
      cand_rob[cand*RW+:RW] = entry_rob[cand_entry[cand*EW+:EW]*RW+:RW];
      cand_lq[cand*IW+:IW] = entry_lq[cand_entry[cand*EW+:EW]*IW+:IW];
      cand_epoch[cand] = entry_epoch[cand_entry[cand*EW+:EW]];
      cand_va[cand*LK_VA_W+:LK_VA_W] = entry_va[cand_entry[cand*EW+:EW]*LK_VA_W+:LK_VA_W];
      cand_size[cand*LK_SIZE_W+:LK_SIZE_W] =
          entry_size[cand_entry[cand*EW+:EW]*LK_SIZE_W+:LK_SIZE_W];
      cand_signed[cand] = entry_signed[cand_entry[cand*EW+:EW]];
      cand_split[cand] = entry_split[cand_entry[cand*EW+:EW]];
    end
  end

  // candidate per register
  reg [P-1:0] source;

  always @(*) begin
    source[0] = 1'b0;
    source[1] = reg_free[0];
    load_mask = {N{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (reg_free[pipe]) load_mask = load_mask | cand_hot[source[pipe]*N+:N];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= 1'b0;
      rpl_rei_valid <= {P{1'b0}};
      rei_entry <= {P * EW{1'b0}};
      rpl_rei_thread <= {P * LK_TID_W{1'b0}};
      rpl_rei_rob <= {P * RW{1'b0}};
      rpl_rei_lq <= {P * IW{1'b0}};
      rpl_rei_epoch <= {P{1'b0}};
      rpl_rei_split <= {P{1'b0}};
    end else begin
      if (both && (reg_free != {P{1'b0}})) rr_q <= !rr_q;
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (reg_free[pipe]) begin
          rpl_rei_valid[pipe] <= cand_valid[source[pipe]];
          rei_entry[pipe*EW+:EW] <= cand_entry[source[pipe]*EW+:EW];
          rpl_rei_thread[pipe*LK_TID_W+:LK_TID_W] <= cand_thread[source[pipe]*LK_TID_W+:LK_TID_W];
          rpl_rei_rob[pipe*RW+:RW] <= cand_rob[source[pipe]*RW+:RW];
          rpl_rei_lq[pipe*IW+:IW] <= cand_lq[source[pipe]*IW+:IW];
          rpl_rei_epoch[pipe] <= cand_epoch[source[pipe]];
          rpl_rei_split[pipe] <= cand_split[source[pipe]];
        end else if (held_drop[pipe]) begin
          rpl_rei_valid[pipe] <= 1'b0;
        end
      end
    end
  end

  // ACCESS FIELDS
  // The split flag is kept with the reset control fields, because the credits count split takes.
  always @(posedge clk) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (reg_free[pipe]) begin
        rpl_rei_va[pipe*LK_VA_W+:LK_VA_W] <= cand_va[source[pipe]*LK_VA_W+:LK_VA_W];
        rpl_rei_size[pipe*LK_SIZE_W+:LK_SIZE_W] <= cand_size[source[pipe]*LK_SIZE_W+:LK_SIZE_W];
        rpl_rei_signed[pipe] <= cand_signed[source[pipe]];
      end
    end
  end

endmodule
