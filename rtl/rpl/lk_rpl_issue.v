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
  reg [P-1:0] take;
  reg [P-1:0] held_drop;
  reg [P-1:0] reg_free;

  always @(*) begin
    take_mask = {N{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      take[pipe] = rpl_rei_valid[pipe] && agu_rei_ready[pipe];
      held_drop[pipe] = rpl_rei_valid[pipe] && entry_drop[rei_entry[pipe*EW+:EW]];
      reg_free[pipe] = !rpl_rei_valid[pipe] || take[pipe] || held_drop[pipe];
      if (take[pipe]) take_mask[rei_entry[pipe*EW+:EW]] = 1'b1;
    end
  end

  // ASSIGNMENT TO PIPES
  // With ready loads in both threads each gets one register, the round-robin
  // thread first. A lone thread fills both with its two oldest.
  wire [N-1:0] win_first = rr_q ? first1 : first0;
  wire [N-1:0] lose_first = rr_q ? first0 : first1;
  wire [N-1:0] lone_first = has0 ? first0 : first1;
  wire [N-1:0] lone_second = has0 ? second0 : second1;
  wire both = has0 && has1;
  reg [P*N-1:0] pick;

  always @(*) begin
    pick = {P * N{1'b0}};
    if (reg_free[0] && reg_free[1]) begin
      pick[0+:N] = both ? win_first : lone_first;
      pick[N+:N] = both ? lose_first : lone_second;
    end else if (reg_free[0]) begin
      pick[0+:N] = both ? win_first : lone_first;
    end else if (reg_free[1]) begin
      pick[N+:N] = both ? win_first : lone_first;
    end
    load_mask = pick[0+:N] | pick[N+:N];
  end

  // A pick that is dropped in this cycle leaves its register empty.
  reg [P-1:0] pick_valid;
  reg [P*EW-1:0] pick_entry;

  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      pick_valid[pipe] = (|pick[pipe*N+:N]) && !(|(pick[pipe*N+:N] & entry_drop));
      pick_entry[pipe*EW+:EW] = {EW{1'b0}};
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (pick[pipe*N+entry]) pick_entry[pipe*EW+:EW] = pick_entry[pipe*EW+:EW] | entry[EW-1:0];
      end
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
    end else begin
      if (both && (reg_free != {P{1'b0}})) rr_q <= !rr_q;
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (reg_free[pipe]) begin
          rpl_rei_valid[pipe] <= pick_valid[pipe];
          rei_entry[pipe*EW+:EW] <= pick_entry[pipe*EW+:EW];
          rpl_rei_thread[pipe*LK_TID_W+:LK_TID_W] <=
              entry_thread[pick_entry[pipe*EW+:EW]*LK_TID_W+:LK_TID_W];
          rpl_rei_rob[pipe*RW+:RW] <= entry_rob[pick_entry[pipe*EW+:EW]*RW+:RW];
          rpl_rei_lq[pipe*IW+:IW] <= entry_lq[pick_entry[pipe*EW+:EW]*IW+:IW];
          rpl_rei_epoch[pipe] <= entry_epoch[pick_entry[pipe*EW+:EW]];
        end
      end
    end
  end

  // Access fields carry no control meaning and have no reset.
  always @(posedge clk) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (reg_free[pipe]) begin
        rpl_rei_va[pipe*LK_VA_W+:LK_VA_W] <= entry_va[pick_entry[pipe*EW+:EW]*LK_VA_W+:LK_VA_W];
        rpl_rei_size[pipe*LK_SIZE_W+:LK_SIZE_W] <=
            entry_size[pick_entry[pipe*EW+:EW]*LK_SIZE_W+:LK_SIZE_W];
        rpl_rei_signed[pipe] <= entry_signed[pick_entry[pipe*EW+:EW]];
        rpl_rei_split[pipe] <= entry_split[pick_entry[pipe*EW+:EW]];
      end
    end
  end

endmodule
