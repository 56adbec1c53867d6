module f_filter_complete #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] ins_valid,
    input wire [2*2*$clog2(FLT_COUNTERS)-1:0] ins_idx,
    input wire [9:0] rm_valid,
    input wire [10*2*$clog2(FLT_COUNTERS)-1:0] rm_idx,
    input wire [10*2*5-1:0] rm_slot_count,  // free, as the decrement count is assumed below
    input wire [2*$clog2(FLT_COUNTERS)-1:0] other_probe_idx,
    input wire [1:0] ins_watch,  // this insert is the watched half
    input wire [9:0] rm_watch  // this removal lane carries the watched half
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam C = FLT_COUNTERS;
  localparam FIW = LK_FLT_IDX_W;
  localparam HIW = 2 * FIW;
  localparam LANES = 10;
  localparam HALVES_MAX = 2 * LQ_ENTRIES;
  localparam SW = 8;

  wire [1:0] probe_any;
  wire flt_mode;

  reg watching;
  reg [FIW-1:0] watch_a;
  reg [FIW-1:0] watch_b;

  lk_dis_filter #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .ins_valid(ins_valid),
      .ins_idx  (ins_idx),
      .rm_valid (rm_valid),
      .rm_idx   (rm_idx),
      .rm_slot_count(rm_slot_count),
      .probe_idx({other_probe_idx, watch_b, watch_a}),
      .probe_any(probe_any),
      .flt_mode (flt_mode)
  );

  // RESET AT THE START
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // RESIDENT HALVES PER COUNTER
  // A half counts from the cycle after its insert reaches the filter until
  // the cycle in which its removal lane does.
  reg [SW-1:0] shadow[0:C-1];
  reg [SW-1:0] halves;
  reg [SW-1:0] ins_count;
  reg [SW-1:0] rm_count;
  reg [SW-1:0] ins_hits[0:C-1];
  reg [SW-1:0] rm_hits[0:C-1];
  reg [SW-1:0] dec[0:C-1];
  reg [SW-1:0] watch_in[0:C-1];  // the watched half's share
  reg [SW-1:0] watch_hold[0:C-1];  // that share, unless it leaves now
  integer i;
  integer lane;
  integer plane;

  always @(*) begin
    ins_count = 0;
    rm_count  = 0;
    for (lane = 0; lane < 2; lane = lane + 1) ins_count = ins_count + ins_valid[lane];
    for (lane = 0; lane < LANES; lane = lane + 1) rm_count = rm_count + rm_valid[lane];

    for (i = 0; i < C; i = i + 1) begin
      dec[i] = 0;
      for (plane = 0; plane < 5; plane = plane + 1) dec[i][plane] = u_filter.dec_sum[plane][i];
      watch_in[i] = 0;
      if (watching) watch_in[i] = (watch_a == i) + (watch_b == i);
      watch_hold[i] = (rm_watch == {LANES{1'b0}}) ? watch_in[i] : 0;
      ins_hits[i] = 0;
      for (lane = 0; lane < 2; lane = lane + 1)
      if (ins_valid[lane])
        ins_hits[i] = ins_hits[i] + (ins_idx[lane*HIW+:FIW] == i) + (ins_idx[lane*HIW+FIW+:FIW] == i);
      rm_hits[i] = 0;
      for (lane = 0; lane < LANES; lane = lane + 1)
      if (rm_valid[lane])
        rm_hits[i] = rm_hits[i] + (rm_idx[lane*HIW+:FIW] == i) + (rm_idx[lane*HIW+FIW+:FIW] == i);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < C; i = i + 1) shadow[i] <= 0;
      halves <= 0;
    end else begin
      for (i = 0; i < C; i = i + 1) shadow[i] <= shadow[i] + ins_hits[i] - rm_hits[i];
      halves <= halves + ins_count - rm_count;
    end
  end

  // DECREMENT COUNT
  // The filter's per-counter decrement (dec_sum) equals the number of removal
  // slots that name the counter. The filter count proof shows that on its
  // own, so it is taken as given here.
  always @(*) begin
    for (i = 0; i < C; i = i + 1) assume (dec[i] == rm_hits[i]);
  end

  // WATCHED HALF
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch_a  <= {FIW{1'b0}};
      watch_b  <= {FIW{1'b0}};
    end else if (|rm_watch) begin
      watching <= 1'b0;
    end else if (ins_watch[0]) begin
      watching <= 1'b1;
      watch_a  <= ins_idx[0+:FIW];
      watch_b  <= ins_idx[FIW+:FIW];
    end else if (ins_watch[1]) begin
      watching <= 1'b1;
      watch_a  <= ins_idx[HIW+:FIW];
      watch_b  <= ins_idx[HIW+FIW+:FIW];
    end
  end

  // LQ RULES
  // The LQ removes only halves it inserted, each once, with the indices it
  // inserted, and holds at most two halves per entry.
  always @(*) begin
    if (started && rst_n) begin
      assume (halves + ins_count - rm_count <= HALVES_MAX);
      assume (rm_count <= halves);
      for (i = 0; i < C; i = i + 1) assume (dec[i] + watch_hold[i] <= shadow[i]);

      assume ((ins_watch & ~ins_valid) == 2'b00);
      assume (ins_watch != 2'b11);
      if (watching) assume (ins_watch == 2'b00);

      assume ((rm_watch & ~rm_valid) == {LANES{1'b0}});
      assume ((rm_watch & (rm_watch - 1'b1)) == {LANES{1'b0}});
      if (!watching) assume (rm_watch == {LANES{1'b0}});
      for (lane = 0; lane < LANES; lane = lane + 1)
      if (rm_watch[lane]) assume (rm_idx[lane*HIW+:HIW] == {watch_b, watch_a});
    end
  end

  // COUNTER INVARIANTS
  // Outside full-search mode a counter, with the registered inserts not yet
  // added, covers every resident half that hashes to it. It may exceed them,
  // because a drain restarts from the registered inserts even when one of
  // them leaves in that cycle.
  reg [SW-1:0] count[0:C-1];
  reg [SW-1:0] pending[0:C-1];
  reg [SW-1:0] pending_halves;
  reg [SW-1:0] shadow_total;

  always @(*) begin
    pending_halves = u_filter.ins_valid_q[0] + u_filter.ins_valid_q[1];
    shadow_total = 0;
    for (i = 0; i < C; i = i + 1) begin
      count[i] = 0;
      for (plane = 0; plane < LK_FLT_CNT_W; plane = plane + 1)
      count[i][plane] = u_filter.count_q[plane][i];
      pending[i] = 0;
      for (lane = 0; lane < 2; lane = lane + 1)
      if (u_filter.ins_valid_q[lane])
        pending[i] = pending[i] + (u_filter.ins_idx_q[lane*HIW+:FIW] == i)
            + (u_filter.ins_idx_q[lane*HIW+FIW+:FIW] == i);
      shadow_total = shadow_total + shadow[i];
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      assert (u_filter.resident_q + pending_halves == halves);
      assert (halves <= HALVES_MAX);
      assert (shadow_total == 2 * halves);
      for (i = 0; i < C; i = i + 1) begin
        assert (shadow[i] <= 2 * halves);
        assert (pending[i] <= shadow[i]);
        assert (watch_in[i] <= shadow[i]);
        if (!flt_mode) assert (count[i] + pending[i] >= shadow[i]);
      end
    end
  end

  // NO FALSE NEGATIVE
  always @(*) begin
    if (started && rst_n && watching) assert (flt_mode || probe_any[0]);
  end

endmodule
