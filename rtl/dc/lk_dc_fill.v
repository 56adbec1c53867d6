// Fill installer of the L1.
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
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam M = LK_MSHRS;
  localparam IW = LK_MSHR_IDX_W;
  localparam LW = LK_LINE_W;
  localparam RETRY_W = 2;
  localparam SLOTS = 2;
  localparam PINS = SLOTS + 1;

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
  output reg [PINS-1:0] pin_valid;
  output reg [PINS*LK_DC_SET_W-1:0] pin_set;
  output reg [PINS*LK_DC_WAY_W-1:0] pin_way;

  // VICTIM SLOTS
  reg [SLOTS*ST_W-1:0] state_q;
  reg [SLOTS-1:0] finish_q;  // the lookup in flight is the eviction finish
  reg [SLOTS*IW-1:0] id_q;
  reg [SLOTS*LW-1:0] line_q;
  reg [SLOTS*LK_DC_WAY_W-1:0] way_q;
  reg [SLOTS*RETRY_W-1:0] retry_q;
  reg svc_slot_q;  // slot whose lookup is in stage 1
  reg res_slot_q;  // slot whose lookup is in stage 2, answered

  // WRITER
  reg writer_valid_q;
  reg [IW-1:0] writer_id_q;
  reg [LK_DC_SET_W-1:0] writer_set_q;
  reg [LK_DC_WAY_W-1:0] writer_way_q;
  reg [LK_BANKS-1:0] writer_pend_q;

  integer entry;
  integer slot;

  reg [SLOTS-1:0] idle;
  reg [SLOTS-1:0] wants_svc;
  reg [SLOTS-1:0] ready;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      idle[slot] = state_q[slot*ST_W+:ST_W] == ST_IDLE;
      wants_svc[slot] = state_q[slot*ST_W+:ST_W] == ST_LOOK ||
          state_q[slot*ST_W+:ST_W] == ST_FINISH;
      ready[slot] = state_q[slot*ST_W+:ST_W] == ST_READY;
    end
  end

  // NEXT FILL
  // A fill whose set is already in a slot stays FILLED, so a set that waits for a free way
  // holds one slot and the fills of other sets go through the other.
  reg pick_found;
  reg [IW-1:0] pick_id;
  reg [LW-1:0] pick_line;
  reg [M-1:0] set_busy;
  wire pick_slot = !idle[0];

  always @(*) begin
    pick_found = 1'b0;
    pick_id = {IW{1'b0}};
    pick_line = {LW{1'b0}};
    for (entry = M - 1; entry >= 0; entry = entry - 1) begin
      set_busy[entry] = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (!idle[slot] && line_q[slot*LW+:LK_DC_SET_W] == mshr_line[entry*LW+:LK_DC_SET_W]) begin
          set_busy[entry] = 1'b1;
        end
      end
      if (filled[entry] && !set_busy[entry]) begin
        pick_found = 1'b1;
        pick_id = entry[IW-1:0];
        pick_line = mshr_line[entry*LW+:LW];
      end
    end
    inst_start_valid = |idle && pick_found;
    inst_start_id = pick_id;
  end

  // SERVICE PORT REQUEST
  wire svc_slot = !wants_svc[0];

  assign svc_valid = |wants_svc;
  assign svc_finish = state_q[svc_slot*ST_W+:ST_W] == ST_FINISH;
  assign svc_line = line_q[svc_slot*LW+:LW];
  assign svc_way = way_q[svc_slot*LK_DC_WAY_W+:LK_DC_WAY_W];

  wire writer_slot = !ready[0];
  wire writer_load = |ready && !writer_valid_q;
  wire writer_done = writer_valid_q && (writer_pend_q & ~bg_grant) == {LK_BANKS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {SLOTS * ST_W{1'b0}};
      finish_q <= {SLOTS{1'b0}};
      id_q <= {SLOTS * IW{1'b0}};
      line_q <= {SLOTS * LW{1'b0}};
      way_q <= {SLOTS * LK_DC_WAY_W{1'b0}};
      retry_q <= {SLOTS * RETRY_W{1'b0}};
      svc_slot_q <= 1'b0;
      res_slot_q <= 1'b0;
    end else begin
      if (svc_take) svc_slot_q <= svc_slot;
      res_slot_q <= svc_slot_q;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        case (state_q[slot*ST_W+:ST_W])
          ST_IDLE: begin
            if (pick_found && pick_slot == slot[0]) begin
              state_q[slot*ST_W+:ST_W] <= ST_LOOK;
              id_q[slot*IW+:IW] <= pick_id;
              line_q[slot*LW+:LW] <= pick_line;
            end
          end
          ST_LOOK, ST_FINISH: begin
            if (svc_take && svc_slot == slot[0]) begin
              finish_q[slot] <= state_q[slot*ST_W+:ST_W] == ST_FINISH;
              state_q[slot*ST_W+:ST_W] <= ST_INFLIGHT;
            end
          end
          ST_INFLIGHT: begin
            if (res_valid && res_slot_q == slot[0]) begin
              if (res_retry) begin
                state_q[slot*ST_W+:ST_W] <= finish_q[slot] ? ST_FINISH : ST_RETRY;
                retry_q[slot*RETRY_W+:RETRY_W] <= {RETRY_W{1'b1}};
              end else if (res_dirty) begin
                state_q[slot*ST_W+:ST_W] <= ST_COPY;
                way_q[slot*LK_DC_WAY_W+:LK_DC_WAY_W] <= res_way;
              end else if (res_clean) begin
                state_q[slot*ST_W+:ST_W] <= ST_READY;
                way_q[slot*LK_DC_WAY_W+:LK_DC_WAY_W] <= res_way;
              end else begin
                state_q[slot*ST_W+:ST_W] <= ST_READY;
              end
            end
          end
          ST_RETRY: begin
            retry_q[slot*RETRY_W+:RETRY_W] <= retry_q[slot*RETRY_W+:RETRY_W] - 1'b1;
            if (retry_q[slot*RETRY_W+:RETRY_W] == {RETRY_W{1'b0}}) begin
              state_q[slot*ST_W+:ST_W] <= ST_LOOK;
            end
          end
          ST_COPY: begin
            // The writeback buffers copy one line at a time, so the done is this slot's.
            if (wb_copy_done) state_q[slot*ST_W+:ST_W] <= ST_FINISH;
          end
          ST_READY: begin
            if (writer_load && writer_slot == slot[0]) state_q[slot*ST_W+:ST_W] <= ST_IDLE;
          end
          default: state_q[slot*ST_W+:ST_W] <= ST_IDLE;
        endcase
      end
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
        writer_id_q <= id_q[writer_slot*IW+:IW];
        writer_set_q <= line_q[writer_slot*LW+:LK_DC_SET_W];
        writer_way_q <= way_q[writer_slot*LK_DC_WAY_W+:LK_DC_WAY_W];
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

  // WAYS RESERVED BY THE INSTALLS
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      pin_valid[slot] = state_q[slot*ST_W+:ST_W] == ST_COPY ||
          state_q[slot*ST_W+:ST_W] == ST_FINISH || ready[slot] ||
          (state_q[slot*ST_W+:ST_W] == ST_INFLIGHT && finish_q[slot]);
      pin_set[slot*LK_DC_SET_W+:LK_DC_SET_W] = line_q[slot*LW+:LK_DC_SET_W];
      pin_way[slot*LK_DC_WAY_W+:LK_DC_WAY_W] = way_q[slot*LK_DC_WAY_W+:LK_DC_WAY_W];
    end
    pin_valid[SLOTS] = writer_valid_q;
    pin_set[SLOTS*LK_DC_SET_W+:LK_DC_SET_W] = writer_set_q;
    pin_way[SLOTS*LK_DC_WAY_W+:LK_DC_WAY_W] = writer_way_q;
  end

endmodule
