// MESI state and PLRU flops of the L1 data cache.
module lk_dc_state (
    clk,
    rst_n,
    ld_row,
    ld_states,
    svc_set,
    svc_states,
    svc_plru,
    svc_we,
    svc_wr_set,
    svc_wr_way,
    svc_wr_state,
    fill_we,
    fill_wr_set,
    fill_wr_way,
    fill_wr_state,
    upg_we,
    upg_wr_set,
    upg_wr_way,
    touch_valid,
    touch_set,
    touch_way
);
  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = LK_LD_PIPES;
  localparam ROW_W = LK_DC_SET_W - 2;
  localparam SET_STATE_W = LK_DC_WAYS * LK_MESI_W;
  localparam ROW_STATE_W = 4 * SET_STATE_W;
  localparam PLRU_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [P*ROW_W-1:0] ld_row;
  output reg [P*ROW_STATE_W-1:0] ld_states;
  input wire [LK_DC_SET_W-1:0] svc_set;
  output wire [SET_STATE_W-1:0] svc_states;
  output wire [PLRU_W-1:0] svc_plru;
  input wire svc_we;
  input wire [LK_DC_SET_W-1:0] svc_wr_set;
  input wire [LK_DC_WAY_W-1:0] svc_wr_way;
  input wire [LK_MESI_W-1:0] svc_wr_state;
  input wire fill_we;
  input wire [LK_DC_SET_W-1:0] fill_wr_set;
  input wire [LK_DC_WAY_W-1:0] fill_wr_way;
  input wire [LK_MESI_W-1:0] fill_wr_state;
  input wire upg_we;
  input wire [LK_DC_SET_W-1:0] upg_wr_set;
  input wire [LK_DC_WAY_W-1:0] upg_wr_way;
  input wire [P-1:0] touch_valid;
  input wire [P*LK_DC_SET_W-1:0] touch_set;
  input wire [P*LK_DC_WAY_W-1:0] touch_way;

  reg [LK_DC_SETS*SET_STATE_W-1:0] mesi_q;
  reg [LK_DC_SETS*PLRU_W-1:0] plru_q;

  integer set;
  integer way;
  integer pipe;
  integer colour;

  // PLRU TOUCH
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] tree;
    input [LK_DC_WAY_W-1:0] hit_way;
    begin
      plru_touch = tree;
      plru_touch[0] = ~hit_way[1];
      if (!hit_way[1]) plru_touch[1] = ~hit_way[0];
      else plru_touch[2] = ~hit_way[0];
    end
  endfunction

  // STATE WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesi_q <= {LK_DC_SETS * SET_STATE_W{1'b0}};
    end else begin
      for (set = 0; set < LK_DC_SETS; set = set + 1) begin
        for (way = 0; way < LK_DC_WAYS; way = way + 1) begin
          if (svc_we && svc_wr_set == set[LK_DC_SET_W-1:0] && svc_wr_way == way[LK_DC_WAY_W-1:0]) begin
            mesi_q[(set*LK_DC_WAYS+way)*LK_MESI_W+:LK_MESI_W] <= svc_wr_state;
          end else if (fill_we && fill_wr_set == set[LK_DC_SET_W-1:0] && fill_wr_way == way[LK_DC_WAY_W-1:0]) begin
            mesi_q[(set*LK_DC_WAYS+way)*LK_MESI_W+:LK_MESI_W] <= fill_wr_state;
          end else if (upg_we && upg_wr_set == set[LK_DC_SET_W-1:0] && upg_wr_way == way[LK_DC_WAY_W-1:0]) begin
            mesi_q[(set*LK_DC_WAYS+way)*LK_MESI_W+:LK_MESI_W] <= LK_MESI_M;
          end
        end
      end
    end
  end

  // PLRU UPDATES
  reg [LK_DC_SETS*PLRU_W-1:0] plru_d;
  reg [PLRU_W-1:0] tree_next;

  always @(*) begin
    for (set = 0; set < LK_DC_SETS; set = set + 1) begin
      tree_next = plru_q[set*PLRU_W+:PLRU_W];
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (touch_valid[pipe] && touch_set[pipe*LK_DC_SET_W+:LK_DC_SET_W] == set[LK_DC_SET_W-1:0]) begin
          tree_next = plru_touch(tree_next, touch_way[pipe*LK_DC_WAY_W+:LK_DC_WAY_W]);
        end
      end
      if (fill_we && fill_wr_set == set[LK_DC_SET_W-1:0])
        tree_next = plru_touch(tree_next, fill_wr_way);
      plru_d[set*PLRU_W+:PLRU_W] = tree_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) plru_q <= {LK_DC_SETS * PLRU_W{1'b0}};
    else plru_q <= plru_d;
  end

  // READ PORTS
  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      for (colour = 0; colour < 4; colour = colour + 1) begin
        ld_states[pipe*ROW_STATE_W+colour*SET_STATE_W+:SET_STATE_W] =
            mesi_q[{colour[1:0], ld_row[pipe*ROW_W+:ROW_W]}*SET_STATE_W+:SET_STATE_W];
      end
    end
  end

  assign svc_states = mesi_q[svc_set*SET_STATE_W+:SET_STATE_W];
  assign svc_plru   = plru_q[svc_set*PLRU_W+:PLRU_W];

endmodule
