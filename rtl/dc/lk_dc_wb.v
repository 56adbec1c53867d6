// Writeback buffers of the L1.
module lk_dc_wb (
    clk,
    rst_n,
    alloc_valid,
    alloc_line,
    alloc_set,
    alloc_way,
    free_any,
    finish_valid,
    copy_done,
    bg_pend,
    bg_set,
    bg_way,
    bg_grant,
    bank_rdata,
    busy_valid,
    busy_line,
    copy_valid,
    copy_set,
    copy_way,
    held_valid,
    held_line,
    entry_data,
    putm_valid,
    putm_index,
    putm_line,
    putm_data,
    putm_load,
    rsp_valid,
    rsp_opcode,
    rsp_id
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = LK_WBUFS;
  localparam LW = LK_LINE_W;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;
  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_COPY = 3'd1;
  localparam [ST_W-1:0] ST_COPIED = 3'd2;
  localparam [ST_W-1:0] ST_PUTM = 3'd3;
  localparam [ST_W-1:0] ST_PUTACK = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [LW-1:0] alloc_line;
  input wire [LK_DC_SET_W-1:0] alloc_set;
  input wire [LK_DC_WAY_W-1:0] alloc_way;
  output reg free_any;
  input wire finish_valid;
  output reg copy_done;
  output wire [LK_BANKS-1:0] bg_pend;
  output wire [LK_DC_SET_W-1:0] bg_set;
  output wire [LK_DC_WAY_W-1:0] bg_way;
  input wire [LK_BANKS-1:0] bg_grant;
  input wire [WAY_BANKS*LK_XLEN-1:0] bank_rdata;
  output reg [W-1:0] busy_valid;
  output wire [W*LW-1:0] busy_line;
  output reg [W-1:0] copy_valid;
  output wire [W*LK_DC_SET_W-1:0] copy_set;
  output wire [W*LK_DC_WAY_W-1:0] copy_way;
  output reg [W-1:0] held_valid;
  output wire [W*LW-1:0] held_line;
  output wire [W*LINE_DATA_W-1:0] entry_data;
  output reg putm_valid;
  output reg [LK_L2_ID_W-1:0] putm_index;
  output reg [LW-1:0] putm_line;
  output reg [LINE_DATA_W-1:0] putm_data;
  input wire putm_load;  // beat 0 taken into the request register
  input wire rsp_valid;
  input wire [LK_L2_RSP_W-1:0] rsp_opcode;
  input wire [LK_L2_ID_W-1:0] rsp_id;

  reg [W*ST_W-1:0] state_q;
  reg [W*LW-1:0] line_q;
  reg [W*LK_DC_SET_W-1:0] set_q;
  reg [W*LK_DC_WAY_W-1:0] way_q;
  reg [W*LINE_DATA_W-1:0] data_q;
  reg [LK_BANKS-1:0] pend_q;
  reg [LK_BANKS-1:0] read_q;  // banks read in the cycle before
  reg copy_index_q;
  reg copying_q;

  integer wbuf;
  integer bank;

  assign busy_line  = line_q;
  assign held_line  = line_q;
  assign copy_set   = set_q;
  assign copy_way   = way_q;
  assign entry_data = data_q;

  // FREE ENTRY
  reg alloc_index;

  always @(*) begin
    free_any = 1'b0;
    alloc_index = 1'b0;
    for (wbuf = W - 1; wbuf >= 0; wbuf = wbuf - 1) begin
      if (state_q[wbuf*ST_W+:ST_W] == ST_FREE) begin
        free_any = 1'b1;
        alloc_index = wbuf[0];
      end
    end
  end

  // VIEWS
  always @(*) begin
    for (wbuf = 0; wbuf < W; wbuf = wbuf + 1) begin
      busy_valid[wbuf] = state_q[wbuf*ST_W+:ST_W] == ST_COPY ||
          state_q[wbuf*ST_W+:ST_W] == ST_COPIED || state_q[wbuf*ST_W+:ST_W] == ST_PUTM;
      copy_valid[wbuf] = state_q[wbuf*ST_W+:ST_W] == ST_COPY ||
          state_q[wbuf*ST_W+:ST_W] == ST_COPIED;
      held_valid[wbuf] = state_q[wbuf*ST_W+:ST_W] == ST_PUTM ||
          state_q[wbuf*ST_W+:ST_W] == ST_PUTACK;
    end
    copy_done = copying_q && state_q[copy_index_q*ST_W+:ST_W] == ST_COPIED;
  end

  // COPY READS
  assign bg_pend = copying_q ? pend_q : {LK_BANKS{1'b0}};
  assign bg_set  = set_q[copy_index_q*LK_DC_SET_W+:LK_DC_SET_W];
  assign bg_way  = way_q[copy_index_q*LK_DC_WAY_W+:LK_DC_WAY_W];

  // PUTM SELECT
  always @(*) begin
    putm_valid = 1'b0;
    putm_index = LK_MSHRS;
    putm_line  = line_q[0+:LW];
    putm_data  = data_q[0+:LINE_DATA_W];
    for (wbuf = W - 1; wbuf >= 0; wbuf = wbuf - 1) begin
      if (state_q[wbuf*ST_W+:ST_W] == ST_PUTM) begin
        putm_valid = 1'b1;
        putm_index = LK_MSHRS[LK_L2_ID_W-1:0] + wbuf[LK_L2_ID_W-1:0];
        putm_line  = line_q[wbuf*LW+:LW];
        putm_data  = data_q[wbuf*LINE_DATA_W+:LINE_DATA_W];
      end
    end
  end

  wire putm_entry = putm_index[0];

  // ENTRY UPDATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {W * ST_W{1'b0}};
      pend_q <= {LK_BANKS{1'b0}};
      read_q <= {LK_BANKS{1'b0}};
      copying_q <= 1'b0;
      copy_index_q <= 1'b0;
    end else begin
      read_q <= copying_q ? (bg_grant & pend_q) : {LK_BANKS{1'b0}};
      if (copying_q) pend_q <= pend_q & ~bg_grant;

      if (alloc_valid) begin
        state_q[alloc_index*ST_W+:ST_W] <= ST_COPY;
        line_q[alloc_index*LW+:LW] <= alloc_line;
        set_q[alloc_index*LK_DC_SET_W+:LK_DC_SET_W] <= alloc_set;
        way_q[alloc_index*LK_DC_WAY_W+:LK_DC_WAY_W] <= alloc_way;
        copy_index_q <= alloc_index;
        copying_q <= 1'b1;
        pend_q <= {LK_BANKS{1'b1}};
      end

      // copy ends when the last read data is captured
      if (copying_q && state_q[copy_index_q*ST_W+:ST_W] == ST_COPY && pend_q == {LK_BANKS{1'b0}} &&
          read_q == {LK_BANKS{1'b0}}) begin
        state_q[copy_index_q*ST_W+:ST_W] <= ST_COPIED;
      end
      if (finish_valid) begin
        state_q[copy_index_q*ST_W+:ST_W] <= ST_PUTM;
        copying_q <= 1'b0;
      end

      if (putm_load) state_q[putm_entry*ST_W+:ST_W] <= ST_PUTACK;

      if (rsp_valid && rsp_opcode == LK_L2_PUTACK && rsp_id >= LK_MSHRS &&
          rsp_id < LK_MSHRS + W) begin
        state_q[(rsp_id-LK_MSHRS)*ST_W+:ST_W] <= ST_FREE;
      end
    end
  end

  // COPY DATA
  always @(posedge clk) begin
    for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin
      if (read_q[bank]) begin
        data_q[copy_index_q*LINE_DATA_W+bank*LK_XLEN+:LK_XLEN] <=
            bank_rdata[{bank[LK_BANK_W-1:0], way_q[copy_index_q*LK_DC_WAY_W+:LK_DC_WAY_W]}*LK_XLEN+:LK_XLEN];
      end
    end
  end

endmodule
