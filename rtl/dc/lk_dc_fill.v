// Fill installer of the L1: victim choice, eviction hand-off, data writes and state set.
module lk_dc_fill (
    clk,
    rst_n,
    filled,
    mshr_line,
    inst_start_valid,
    inst_start_id,
    inst_data_id,
    inst_grant,
    inst_done_valid,
    inst_done_id,
    inst_done_set,
    inst_done_way,
    svc_valid,
    svc_finish,
    svc_line,
    svc_way,
    svc_take,
    res_valid,
    res_retry,
    res_clean,
    res_dirty,
    res_way,
    wb_copy_done,
    bg_pend,
    bg_set,
    bg_way,
    bg_grant,
    state_we,
    state_set,
    state_way,
    state_value,
    pin_valid,
    pin_set,
    pin_way
);
  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = LK_MSHRS;
  localparam IW = LK_MSHR_IDX_W;
  localparam LW = LK_LINE_W;
  localparam RETRY_W = 2;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_LOOK = 3'd1;
  localparam [ST_W-1:0] ST_INFLIGHT = 3'd2;
  localparam [ST_W-1:0] ST_RETRY = 3'd3;
  localparam [ST_W-1:0] ST_COPY = 3'd4;
  localparam [ST_W-1:0] ST_FINISH = 3'd5;
  localparam [ST_W-1:0] ST_READY = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire [M-1:0] filled;
  input wire [M*LW-1:0] mshr_line;
  output reg inst_start_valid;
  output reg [IW-1:0] inst_start_id;
  output wire [IW-1:0] inst_data_id;
  input wire [LK_MESI_W-1:0] inst_grant;
  output wire inst_done_valid;
  output wire [IW-1:0] inst_done_id;
  output wire [LK_DC_SET_W-1:0] inst_done_set;
  output wire [LK_DC_WAY_W-1:0] inst_done_way;
  output wire svc_valid;
  output wire svc_finish;
  output wire [LW-1:0] svc_line;
  output wire [LK_DC_WAY_W-1:0] svc_way;
  input wire svc_take;
  input wire res_valid;
  input wire res_retry;
  input wire res_clean;
  input wire res_dirty;
  input wire [LK_DC_WAY_W-1:0] res_way;
  input wire wb_copy_done;
  output wire [LK_BANKS-1:0] bg_pend;
  output wire [LK_DC_SET_W-1:0] bg_set;
  output wire [LK_DC_WAY_W-1:0] bg_way;
  input wire [LK_BANKS-1:0] bg_grant;
  output wire state_we;
  output wire [LK_DC_SET_W-1:0] state_set;
  output wire [LK_DC_WAY_W-1:0] state_way;
  output wire [LK_MESI_W-1:0] state_value;
  output wire [1:0] pin_valid;
  output wire [2*LK_DC_SET_W-1:0] pin_set;
  output wire [2*LK_DC_WAY_W-1:0] pin_way;

  // VICTIM STAGE
  reg [ST_W-1:0] state_q;
  reg finish_q;  // the lookup in flight is the eviction finish
  reg [IW-1:0] id_q;
  reg [LW-1:0] line_q;
  reg [LK_DC_WAY_W-1:0] way_q;
  reg [RETRY_W-1:0] retry_q;

  // WRITER
  reg writer_valid_q;
  reg [IW-1:0] writer_id_q;
  reg [LK_DC_SET_W-1:0] writer_set_q;
  reg [LK_DC_WAY_W-1:0] writer_way_q;
  reg [LK_BANKS-1:0] writer_pend_q;

  integer entry;

  // NEXT FILL
  reg pick_found;
  reg [IW-1:0] pick_id;
  reg [LW-1:0] pick_line;

  always @(*) begin
    pick_found = 1'b0;
    pick_id = {IW{1'b0}};
    pick_line = {LW{1'b0}};
    for (entry = M - 1; entry >= 0; entry = entry - 1) begin
      if (filled[entry]) begin
        pick_found = 1'b1;
        pick_id = entry[IW-1:0];
        pick_line = mshr_line[entry*LW+:LW];
      end
    end
    inst_start_valid = state_q == ST_IDLE && pick_found;
    inst_start_id = pick_id;
  end

  assign svc_valid = state_q == ST_LOOK || state_q == ST_FINISH;
  assign svc_finish = state_q == ST_FINISH;
  assign svc_line = line_q;
  assign svc_way = way_q;

  wire writer_load = state_q == ST_READY && !writer_valid_q;
  wire writer_done = writer_valid_q && (writer_pend_q & ~bg_grant) == {LK_BANKS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      finish_q <= 1'b0;
      id_q <= {IW{1'b0}};
      line_q <= {LW{1'b0}};
      way_q <= {LK_DC_WAY_W{1'b0}};
      retry_q <= {RETRY_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (pick_found) begin
            state_q <= ST_LOOK;
            id_q <= pick_id;
            line_q <= pick_line;
          end
        end
        ST_LOOK, ST_FINISH: begin
          if (svc_take) begin
            finish_q <= state_q == ST_FINISH;
            state_q  <= ST_INFLIGHT;
          end
        end
        ST_INFLIGHT: begin
          if (res_valid) begin
            if (res_retry) begin
              state_q <= finish_q ? ST_FINISH : ST_RETRY;
              retry_q <= {RETRY_W{1'b1}};
            end else if (res_dirty) begin
              state_q <= ST_COPY;
              way_q   <= res_way;
            end else if (res_clean) begin
              state_q <= ST_READY;
              way_q   <= res_way;
            end else begin
              state_q <= ST_READY;
            end
          end
        end
        ST_RETRY: begin
          retry_q <= retry_q - 1'b1;
          if (retry_q == {RETRY_W{1'b0}}) state_q <= ST_LOOK;
        end
        ST_COPY: begin
          if (wb_copy_done) state_q <= ST_FINISH;
        end
        ST_READY: begin
          if (writer_load) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // DATA WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_valid_q <= 1'b0;
      writer_id_q <= {IW{1'b0}};
      writer_set_q <= {LK_DC_SET_W{1'b0}};
      writer_way_q <= {LK_DC_WAY_W{1'b0}};
      writer_pend_q <= {LK_BANKS{1'b0}};
    end else begin
      if (writer_valid_q) writer_pend_q <= writer_pend_q & ~bg_grant;
      if (writer_done) writer_valid_q <= 1'b0;
      if (writer_load) begin
        writer_valid_q <= 1'b1;
        writer_id_q <= id_q;
        writer_set_q <= line_q[LK_DC_SET_W-1:0];
        writer_way_q <= way_q;
        writer_pend_q <= {LK_BANKS{1'b1}};
      end
    end
  end

  assign inst_data_id = writer_id_q;
  assign bg_pend = writer_valid_q ? writer_pend_q : {LK_BANKS{1'b0}};
  assign bg_set = writer_set_q;
  assign bg_way = writer_way_q;

  // STATE SET WITH THE LAST WRITE
  assign state_we = writer_done;
  assign state_set = writer_set_q;
  assign state_way = writer_way_q;
  assign state_value = inst_grant;
  assign inst_done_valid = writer_done;
  assign inst_done_id = writer_id_q;
  assign inst_done_set = writer_set_q;
  assign inst_done_way = writer_way_q;

  // WAYS RESERVED BY THE INSTALL
  assign pin_valid[0] = state_q == ST_COPY || state_q == ST_FINISH || state_q == ST_READY ||
      (state_q == ST_INFLIGHT && finish_q);
  assign pin_set[0+:LK_DC_SET_W] = line_q[LK_DC_SET_W-1:0];
  assign pin_way[0+:LK_DC_WAY_W] = way_q;
  assign pin_valid[1] = writer_valid_q;
  assign pin_set[LK_DC_SET_W+:LK_DC_SET_W] = writer_set_q;
  assign pin_way[LK_DC_WAY_W+:LK_DC_WAY_W] = writer_way_q;

endmodule
