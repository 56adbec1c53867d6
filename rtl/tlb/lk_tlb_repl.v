// Not-recently-used replacement of the data TLB with the per-thread limit.
module lk_tlb_repl (
    clk,
    rst_n,

    entry_valid,
    entry_thread,
    entry_touch,
    entry_overlap,
    entry_fenced,
    install_valid,
    install_thread,

    install_onehot
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = LK_TLB_ENTRIES;
  localparam COUNT_W = LK_TLB_IDX_W + 1;

  input wire clk;
  input wire rst_n;

  input wire [ENTRIES-1:0] entry_valid;
  input wire [ENTRIES*LK_TID_W-1:0] entry_thread;
  input wire [ENTRIES-1:0] entry_touch;  // matched a lookup this cycle
  input wire [ENTRIES-1:0] entry_overlap;  // killed by an overlapping install
  input wire [ENTRIES-1:0] entry_fenced;  // killed by this cycle's fence
  input wire install_valid;
  input wire [LK_TID_W-1:0] install_thread;

  output wire [ENTRIES-1:0] install_onehot;

  reg [ENTRIES-1:0] ref_q;

  // The set bits below each position are gathered in log2(ENTRIES) OR steps, which keeps the
  // victim off a carry chain through all entries.
  function [ENTRIES-1:0] lowest;
    input [ENTRIES-1:0] bits;
    reg [ENTRIES-1:0] below;
    integer step;
    begin
      below = bits << 1;
      for (step = 1; step < ENTRIES; step = step * 2) below = below | (below << step);
      lowest = bits & ~below;
    end
  endfunction

  // Adder tree over 48 bits (sixteen 3-bit groups), so the count does not
  // ripple through one adder per entry.
  function [COUNT_W-1:0] count_ones;
    input [ENTRIES-1:0] bits;
    reg [16*2-1:0] sum3;
    reg [8*3-1:0] sum6;
    reg [4*4-1:0] sum12;
    reg [2*5-1:0] sum24;
    integer index;
    begin
      for (index = 0; index < 16; index = index + 1) begin
        sum3[index*2+:2] = {1'b0, bits[3*index]} + {1'b0, bits[3*index+1]} + {1'b0, bits[3*index+2]};
      end
      for (index = 0; index < 8; index = index + 1) begin
        sum6[index*3+:3] = {1'b0, sum3[(2*index)*2+:2]} + {1'b0, sum3[(2*index+1)*2+:2]};
      end
      for (index = 0; index < 4; index = index + 1) begin
        sum12[index*4+:4] = {1'b0, sum6[(2*index)*3+:3]} + {1'b0, sum6[(2*index+1)*3+:3]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        sum24[index*5+:5] = {1'b0, sum12[(2*index)*4+:4]} + {1'b0, sum12[(2*index+1)*4+:4]};
      end
      count_ones = {1'b0, sum24[4:0]} + {1'b0, sum24[9:5]};
    end
  endfunction

  // VICTIM PER THREAD
  // Both threads' victims come from flops only, so the walker response
  // merely selects one. The lowest entry of every candidate set is found
  // side by side, and the set flags, each a wide OR of flops, only pick
  // among them, so no flag waits in front of a prefix.
  wire [ENTRIES-1:0] invalid = ~entry_valid;
  wire [ENTRIES-1:0] unreferenced = ~ref_q;
  wire [ENTRIES-1:0] lowest_invalid = lowest(invalid);
  wire [ENTRIES-1:0] lowest_unreferenced = lowest(unreferenced);
  wire any_invalid = |invalid;
  wire any_unreferenced = |unreferenced;
  reg [LK_THREADS-1:0] at_limit_q;
  reg [ENTRIES*LK_THREADS-1:0] victim;
  reg [ENTRIES-1:0] own;
  reg [ENTRIES-1:0] own_unreferenced;
  integer thread;
  integer entry;

  always @(*) begin
    victim = {ENTRIES * LK_THREADS{1'b0}};
    own = {ENTRIES{1'b0}};
    own_unreferenced = {ENTRIES{1'b0}};
    for (thread = 0; thread < LK_THREADS; thread = thread + 1) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        own[entry] = entry_valid[entry] && (entry_thread[entry*LK_TID_W+:LK_TID_W] == thread[LK_TID_W-1:0]);
      end
      own_unreferenced = own & unreferenced;
      if (at_limit_q[thread]) begin
        victim[thread*ENTRIES+:ENTRIES] = (|own_unreferenced) ? lowest(own_unreferenced) :
            lowest(own);
      end else if (any_invalid) begin
        victim[thread*ENTRIES+:ENTRIES] = lowest_invalid;
      end else if (any_unreferenced) begin
        victim[thread*ENTRIES+:ENTRIES] = lowest_unreferenced;
      end else begin
        victim[thread*ENTRIES+:ENTRIES] = {{(ENTRIES - 1) {1'b0}}, 1'b1};
      end
    end
  end

  wire [ENTRIES-1:0] victim_onehot = victim[install_thread*ENTRIES+:ENTRIES];

  assign install_onehot = {ENTRIES{install_valid}} & victim_onehot;

  // NEXT STATE WITH AND WITHOUT THE INSTALL
  // The install valid and the fence arrive late in the cycle. Both outcomes are formed from the
  // victim and the overlap compares, and the valid only selects one. Each all-set test is formed
  // as if no entry were fenced, and a fenced entry that is not reinstalled drops out at the end.
  //
  // The limit flags are recounted every cycle from the entries that stay. The victim and a fence
  // of the thread only clear a flag, which is exact because no thread holds more than the limit.
  // An install is not counted for its own thread, which cannot install again in the next cycle.
  reg [ENTRIES-1:0] ref_d[0:1];  // without, with the install
  reg [LK_THREADS-1:0] at_limit_d[0:1];
  reg [ENTRIES-1:0] placed;
  reg [ENTRIES-1:0] stays;  // valid after the overlap kills, install aside
  reg [ENTRIES-1:0] settled;  // no bar to the all-set test, install aside
  reg [ENTRIES-1:0] staying;  // of the counted thread
  reg [COUNT_W-1:0] kept;
  reg all_set;
  reg evicted;
  reg fenced;
  integer outcome;
  integer counted;
  integer slot;

  always @(*) begin
    for (outcome = 0; outcome < 2; outcome = outcome + 1) begin
      // The victim is on the longest path, so it enters each term once, at the end.
      placed = (outcome == 1) ? victim_onehot : {ENTRIES{1'b0}};
      stays = (outcome == 1) ? entry_valid & ~entry_overlap : entry_valid;
      settled = ref_q | entry_touch | ~stays | entry_fenced;
      all_set = &(settled | placed);
      ref_d[outcome] = placed |
          (stays & ~entry_fenced & (entry_touch | (ref_q & {ENTRIES{!all_set}})));

      for (counted = 0; counted < LK_THREADS; counted = counted + 1) begin
        for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
          staying[slot] = entry_valid[slot] && !(outcome == 1 && entry_overlap[slot]) &&
                          (entry_thread[slot*LK_TID_W+:LK_TID_W] == counted[LK_TID_W-1:0]);
        end
        kept = count_ones(staying);
        evicted = |(placed & staying);
        fenced = |(entry_fenced & staying);
        at_limit_d[outcome][counted] = !evicted && !fenced && (kept >= LK_TLB_THREAD_MAX);
      end
    end
  end

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q <= {ENTRIES{1'b0}};
      at_limit_q <= {LK_THREADS{1'b0}};
    end else begin
      ref_q <= ref_d[install_valid];
      at_limit_q <= at_limit_d[install_valid];
    end
  end

endmodule
