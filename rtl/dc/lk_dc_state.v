// MESI state and PLRU flops of the L1 data cache.
module lk_dc_state (
    clk,
    rst_n,
    ld_row,
    ld_states,
    svc_look_set,
    svc_states,
    svc_plru,
    svc_we,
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
  // shared includes, most constants unused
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
  input wire [LK_DC_SET_W-1:0] svc_look_set;  // set of the service lookup in stage 0
  output reg [SET_STATE_W-1:0] svc_states;
  output reg [PLRU_W-1:0] svc_plru;
  input wire svc_we;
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

  localparam ROWS = 1 << ROW_W;
  localparam COLOURS = LK_DC_SETS / ROWS;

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

  // load touches in pipe order, then the install
  function [PLRU_W-1:0] plru_update;
    input [PLRU_W-1:0] tree;
    input [P-1:0] touch_hit;
    input [P*LK_DC_WAY_W-1:0] touch_ways;
    input fill_hit;
    input [LK_DC_WAY_W-1:0] fill_way;
    integer index;
    begin
      plru_update = tree;
      for (index = 0; index < P; index = index + 1) begin
        if (touch_hit[index])
          plru_update = plru_touch(plru_update, touch_ways[index*LK_DC_WAY_W+:LK_DC_WAY_W]);
      end
      if (fill_hit) plru_update = plru_touch(plru_update, fill_way);
    end
  endfunction

  // SERVICE SET DECODE
  // The service set is decoded from the stage 0 lookup and kept to its stage 2 write, so the
  // late write enable meets only a row, colour and way enable at each line.
  reg [ROWS-1:0] svc_row_hot_q;
  reg [COLOURS-1:0] svc_colour_hot_q;
  reg [ROWS-1:0] svc_wr_row_hot_q;
  reg [COLOURS-1:0] svc_wr_colour_hot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_row_hot_q <= {{ROWS - 1{1'b0}}, 1'b1};
      svc_colour_hot_q <= {{COLOURS - 1{1'b0}}, 1'b1};
      svc_wr_row_hot_q <= {{ROWS - 1{1'b0}}, 1'b1};
      svc_wr_colour_hot_q <= {{COLOURS - 1{1'b0}}, 1'b1};
    end else begin
      svc_row_hot_q <= {{ROWS - 1{1'b0}}, 1'b1} << svc_look_set[ROW_W-1:0];
      svc_colour_hot_q <= {{COLOURS - 1{1'b0}}, 1'b1} << svc_look_set[LK_DC_SET_W-1:ROW_W];
      svc_wr_row_hot_q <= svc_row_hot_q;
      svc_wr_colour_hot_q <= svc_colour_hot_q;
    end
  end

  // WAY ENABLES
  reg [LK_DC_WAYS-1:0] svc_way_we;
  reg [LK_DC_WAYS-1:0] fill_way_we;
  reg [LK_DC_WAYS-1:0] upg_way_we;

  always @(*) begin
    for (way = 0; way < LK_DC_WAYS; way = way + 1) begin
      svc_way_we[way]  = svc_we && svc_wr_way == way[LK_DC_WAY_W-1:0];
      fill_way_we[way] = fill_we && fill_wr_way == way[LK_DC_WAY_W-1:0];
      upg_way_we[way]  = upg_we && upg_wr_way == way[LK_DC_WAY_W-1:0];
    end
  end

  // STATE WRITES
  reg [LK_DC_SETS*SET_STATE_W-1:0] mesi_d;

  always @(*) begin
    mesi_d = mesi_q;
    for (set = 0; set < LK_DC_SETS; set = set + 1) begin
      for (way = 0; way < LK_DC_WAYS; way = way + 1) begin
        if (svc_way_we[way] && svc_wr_row_hot_q[set[ROW_W-1:0]] &&
            svc_wr_colour_hot_q[set[LK_DC_SET_W-1:ROW_W]]) begin
          mesi_d[(set*LK_DC_WAYS+way)*LK_MESI_W+:LK_MESI_W] = svc_wr_state;
        end else if (fill_way_we[way] && fill_wr_set == set[LK_DC_SET_W-1:0]) begin
          mesi_d[(set*LK_DC_WAYS+way)*LK_MESI_W+:LK_MESI_W] = fill_wr_state;
        end else if (upg_way_we[way] && upg_wr_set == set[LK_DC_SET_W-1:0]) begin
          mesi_d[(set*LK_DC_WAYS+way)*LK_MESI_W+:LK_MESI_W] = LK_MESI_M;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mesi_q <= {LK_DC_SETS * SET_STATE_W{1'b0}};
    else mesi_q <= mesi_d;
  end

  // PLRU UPDATES
  reg [LK_DC_SETS*PLRU_W-1:0] plru_d;
  reg [P-1:0] touch_hit;

  always @(*) begin
    for (set = 0; set < LK_DC_SETS; set = set + 1) begin
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        touch_hit[pipe] = touch_valid[pipe] &&
            touch_set[pipe*LK_DC_SET_W+:LK_DC_SET_W] == set[LK_DC_SET_W-1:0];
      end
      plru_d[set*PLRU_W+:PLRU_W] = plru_update(
        plru_q[set*PLRU_W+:PLRU_W],
        touch_hit,
        touch_way,
        fill_we && fill_wr_set == set[LK_DC_SET_W-1:0],
        fill_wr_way
      );
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) plru_q <= {LK_DC_SETS * PLRU_W{1'b0}};
    else plru_q <= plru_d;
  end

  // SERVICE READ
  // The lookup set is read in stage 0 from the next state of the flops, so stage 1 starts from
  // flops and sees what a read of the arrays in stage 1 would give.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_states <= {SET_STATE_W{1'b0}};
      svc_plru   <= {PLRU_W{1'b0}};
    end else begin
      svc_states <= mesi_d[svc_look_set*SET_STATE_W+:SET_STATE_W];
      svc_plru   <= plru_d[svc_look_set*PLRU_W+:PLRU_W];
    end
  end

  // LOAD READ PORTS
  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      for (colour = 0; colour < 4; colour = colour + 1) begin
        ld_states[pipe*ROW_STATE_W+colour*SET_STATE_W+:SET_STATE_W] =
            mesi_q[{colour[1:0], ld_row[pipe*ROW_W+:ROW_W]}*SET_STATE_W+:SET_STATE_W];
      end
    end
  end

endmodule
