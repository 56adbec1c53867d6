// Snoop engine of the L1.
module lk_dc_snoop (
    clk,
    rst_n,
    snp_valid,
    snp_ready,
    snp_opcode,
    snp_line,
    snp_rsp_valid,
    snp_rsp_ready,
    snp_rsp_opcode,
    snp_rsp_id,
    snp_rsp_beat,
    snp_rsp_data,
    ga_valid,
    ga_id,
    ga_load,
    ga_taken,
    ga_taken_id,
    svc_valid,
    svc_finish,
    svc_line,
    svc_opcode,
    svc_way,
    svc_take,
    res_valid,
    res_wait,
    res_copy,
    res_wb,
    res_wb_index,
    res_done,
    res_set,
    res_way,
    hold_valid,
    hold_line,
    wb_data,
    bg_pend,
    bg_set,
    bg_way,
    bg_grant,
    bank_rdata,
    wait_valid,
    wait_line,
    copy_valid,
    copy_set,
    copy_way,
    hold_snoop
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam T = LK_THREADS;
  localparam LW = LK_LINE_W;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;
  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;
  localparam RETRY_W = 2;
  localparam SLOTS = 2;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_LOOK = 3'd1;
  localparam [ST_W-1:0] ST_WAIT = 3'd2;
  localparam [ST_W-1:0] ST_COPY = 3'd3;
  localparam [ST_W-1:0] ST_FINISH = 3'd4;
  localparam [ST_W-1:0] ST_INFLIGHT = 3'd5;
  localparam [ST_W-1:0] ST_RESP = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire snp_valid;
  output reg snp_ready;
  input wire [LK_SNP_W-1:0] snp_opcode;
  input wire [LW-1:0] snp_line;
  output reg snp_rsp_valid;
  input wire snp_rsp_ready;
  output reg [LK_SNPRSP_W-1:0] snp_rsp_opcode;
  output reg [LK_L2_ID_W-1:0] snp_rsp_id;
  output reg [LK_BEAT_W-1:0] snp_rsp_beat;
  output reg [LK_REFILL_W-1:0] snp_rsp_data;
  input wire ga_valid;
  input wire [LK_MSHR_IDX_W-1:0] ga_id;
  output wire ga_load;
  output wire ga_taken;
  output wire [LK_MSHR_IDX_W-1:0] ga_taken_id;
  output wire svc_valid;
  output wire svc_finish;
  output wire [LW-1:0] svc_line;
  output wire [LK_SNP_W-1:0] svc_opcode;
  output wire [LK_DC_WAY_W-1:0] svc_way;
  input wire svc_take;
  input wire res_valid;
  input wire res_wait;
  input wire res_copy;
  input wire res_wb;
  input wire res_wb_index;
  input wire res_done;
  input wire [LK_DC_SET_W-1:0] res_set;
  input wire [LK_DC_WAY_W-1:0] res_way;
  input wire [T-1:0] hold_valid;
  input wire [T*LW-1:0] hold_line;
  input wire [LK_WBUFS*LINE_DATA_W-1:0] wb_data;
  output wire [LK_BANKS-1:0] bg_pend;
  output wire [LK_DC_SET_W-1:0] bg_set;
  output wire [LK_DC_WAY_W-1:0] bg_way;
  input wire [LK_BANKS-1:0] bg_grant;
  input wire [WAY_BANKS*LK_XLEN-1:0] bank_rdata;
  output reg [SLOTS-1:0] wait_valid;
  output wire [SLOTS*LW-1:0] wait_line;
  output wire copy_valid;
  output wire [LK_DC_SET_W-1:0] copy_set;
  output wire [LK_DC_WAY_W-1:0] copy_way;
  output reg [T-1:0] hold_snoop;

  // SLOTS
  reg [SLOTS*ST_W-1:0] state_q;
  reg [SLOTS-1:0] finish_q;  // the lookup in flight is the copy finish
  reg [SLOTS*LK_SNP_W-1:0] opcode_q;
  reg [SLOTS*LW-1:0] line_q;
  reg [SLOTS*LK_DC_SET_W-1:0] set_q;
  reg [SLOTS*LK_DC_WAY_W-1:0] way_q;
  reg [SLOTS*RETRY_W-1:0] retry_q;
  reg [SLOTS-1:0] with_data_q;
  reg [SLOTS*LINE_DATA_W-1:0] data_q;

  reg head_q;  // oldest snoop, answered first
  reg svc_slot_q;  // slot whose lookup is in stage 1
  reg res_slot_q;  // slot whose lookup is in stage 2, answered
  reg copy_slot_q;  // slot that owns the copy reads

  // COPY READS
  // One slot copies at a time. The service port answers WAIT to a second dirty snoop while a
  // copy is under way.
  reg [LK_BANKS-1:0] pend_q;
  reg [LK_BANKS-1:0] read_q;

  integer slot;
  integer bank;
  integer thread;

  reg [SLOTS-1:0] idle;
  reg [SLOTS-1:0] looking;
  reg [SLOTS-1:0] finishing;
  reg [SLOTS-1:0] copying;
  reg [SLOTS-1:0] pending;

  wire tail = !head_q;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      idle[slot] = state_q[slot*ST_W+:ST_W] == ST_IDLE;
      looking[slot] = state_q[slot*ST_W+:ST_W] == ST_LOOK;
      finishing[slot] = state_q[slot*ST_W+:ST_W] == ST_FINISH;
      copying[slot] = state_q[slot*ST_W+:ST_W] == ST_COPY || finishing[slot] ||
          (state_q[slot*ST_W+:ST_W] == ST_INFLIGHT && finish_q[slot]);
      pending[slot] = looking[slot] || state_q[slot*ST_W+:ST_W] == ST_WAIT ||
          (state_q[slot*ST_W+:ST_W] == ST_INFLIGHT && !finish_q[slot]);
      wait_valid[slot] = looking[slot] || state_q[slot*ST_W+:ST_W] == ST_WAIT;
    end
  end

  assign wait_line  = line_q;
  assign copy_valid = |copying;
  assign copy_set   = set_q[copy_slot_q*LK_DC_SET_W+:LK_DC_SET_W];
  assign copy_way   = way_q[copy_slot_q*LK_DC_WAY_W+:LK_DC_WAY_W];

  // SERVICE PORT REQUEST
  // oldest snoop first
  wire [SLOTS-1:0] svc_want = looking | finishing;
  wire svc_slot = svc_want[head_q] ? head_q : tail;

  assign svc_valid = |svc_want;
  assign svc_finish = finishing[svc_slot];
  assign svc_line = line_q[svc_slot*LW+:LW];
  assign svc_opcode = opcode_q[svc_slot*LK_SNP_W+:LK_SNP_W];
  assign svc_way = way_q[svc_slot*LK_DC_WAY_W+:LK_DC_WAY_W];

  assign bg_pend = state_q[copy_slot_q*ST_W+:ST_W] == ST_COPY ? pend_q : {LK_BANKS{1'b0}};
  assign bg_set = copy_set;
  assign bg_way = copy_way;

  // TAKE AND ANSWER
  wire snoop_take = snp_valid && snp_ready;
  wire take_slot = !idle[0];
  wire rsp_taken = snp_rsp_valid && snp_rsp_ready;
  wire answer_taken = rsp_taken && snp_rsp_opcode != LK_SNPRSP_GRANTACK;
  wire ending = answer_taken && (snp_rsp_opcode == LK_SNPRSP_ACK || snp_rsp_beat == 1'b1);

  reg [SLOTS-1:0] free_next;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      free_next[slot] = (idle[slot] && !(snoop_take && take_slot == slot[0])) ||
          (ending && head_q == slot[0]);
    end
  end

  // ENGINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {SLOTS * ST_W{1'b0}};
      finish_q <= {SLOTS{1'b0}};
      retry_q <= {SLOTS * RETRY_W{1'b0}};
      with_data_q <= {SLOTS{1'b0}};
      opcode_q <= {SLOTS * LK_SNP_W{1'b0}};
      line_q <= {SLOTS * LW{1'b0}};
      set_q <= {SLOTS * LK_DC_SET_W{1'b0}};
      way_q <= {SLOTS * LK_DC_WAY_W{1'b0}};
      head_q <= 1'b0;
      svc_slot_q <= 1'b0;
      res_slot_q <= 1'b0;
      copy_slot_q <= 1'b0;
      pend_q <= {LK_BANKS{1'b0}};
      read_q <= {LK_BANKS{1'b0}};
      snp_ready <= 1'b0;
    end else begin
      snp_ready <= |free_next;
      read_q <= state_q[copy_slot_q*ST_W+:ST_W] == ST_COPY ? (pend_q & bg_grant) : {LK_BANKS{1'b0}};
      if (svc_take) svc_slot_q <= svc_slot;
      res_slot_q <= svc_slot_q;

      if (ending) head_q <= tail;
      else if (&idle && snoop_take) head_q <= take_slot;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        case (state_q[slot*ST_W+:ST_W])
          ST_IDLE: begin
            if (snoop_take && take_slot == slot[0]) begin
              state_q[slot*ST_W+:ST_W] <= ST_LOOK;
              opcode_q[slot*LK_SNP_W+:LK_SNP_W] <= snp_opcode;
              line_q[slot*LW+:LW] <= snp_line;
            end
          end
          ST_LOOK, ST_FINISH: begin
            if (svc_take && svc_slot == slot[0]) begin
              finish_q[slot] <= finishing[slot];
              state_q[slot*ST_W+:ST_W] <= ST_INFLIGHT;
            end
          end
          ST_INFLIGHT: begin
            if (res_valid && res_slot_q == slot[0]) begin
              if (res_wait) begin
                state_q[slot*ST_W+:ST_W] <= finish_q[slot] ? ST_FINISH : ST_WAIT;
                retry_q[slot*RETRY_W+:RETRY_W] <= {RETRY_W{1'b1}};
              end else if (res_copy) begin
                state_q[slot*ST_W+:ST_W] <= ST_COPY;
                set_q[slot*LK_DC_SET_W+:LK_DC_SET_W] <= res_set;
                way_q[slot*LK_DC_WAY_W+:LK_DC_WAY_W] <= res_way;
                copy_slot_q <= slot[0];
                pend_q <= {LK_BANKS{1'b1}};
              end else begin
                state_q[slot*ST_W+:ST_W] <= ST_RESP;
                with_data_q[slot] <= res_wb || res_done;
              end
            end
          end
          ST_WAIT: begin
            retry_q[slot*RETRY_W+:RETRY_W] <= retry_q[slot*RETRY_W+:RETRY_W] - 1'b1;
            if (retry_q[slot*RETRY_W+:RETRY_W] == {RETRY_W{1'b0}}) begin
              state_q[slot*ST_W+:ST_W] <= ST_LOOK;
            end
          end
          ST_COPY: begin
            pend_q <= pend_q & ~bg_grant;
            if (pend_q == {LK_BANKS{1'b0}} && read_q == {LK_BANKS{1'b0}}) begin
              state_q[slot*ST_W+:ST_W] <= ST_FINISH;
            end
          end
          ST_RESP: begin
            if (ending && head_q == slot[0]) state_q[slot*ST_W+:ST_W] <= ST_IDLE;
          end
          default: state_q[slot*ST_W+:ST_W] <= ST_IDLE;
        endcase
      end
    end
  end

  // SNOOP RESPONSE CHANNEL
  // Snoop answers and GRANTACK share the channel, answers first. The second ACKDATA beat
  // follows the first with nothing between them.
  reg answer_loaded_q;
  reg beat1_owed_q;

  wire head_data = with_data_q[head_q];
  wire [LINE_DATA_W-1:0] head_words = data_q[head_q*LINE_DATA_W+:LINE_DATA_W];
  wire can_load = !snp_rsp_valid || rsp_taken;
  wire load_beat1 = can_load && beat1_owed_q;
  wire load_answer = can_load && !beat1_owed_q && state_q[head_q*ST_W+:ST_W] == ST_RESP &&
      !answer_loaded_q;

  assign ga_load = can_load && !beat1_owed_q && !load_answer && ga_valid;
  assign ga_taken = rsp_taken && snp_rsp_opcode == LK_SNPRSP_GRANTACK;
  assign ga_taken_id = snp_rsp_id[LK_MSHR_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_loaded_q <= 1'b0;
      beat1_owed_q <= 1'b0;
      snp_rsp_valid <= 1'b0;
      snp_rsp_opcode <= LK_SNPRSP_ACK;
      snp_rsp_id <= {LK_L2_ID_W{1'b0}};
      snp_rsp_beat <= {LK_BEAT_W{1'b0}};
      snp_rsp_data <= {LK_REFILL_W{1'b0}};
    end else begin
      if (ending) answer_loaded_q <= 1'b0;
      if (can_load) begin
        snp_rsp_valid <= load_beat1 || load_answer || ga_load;
        snp_rsp_id <= {LK_L2_ID_W{1'b0}};
        snp_rsp_beat <= {LK_BEAT_W{1'b0}};
        if (load_beat1) begin
          snp_rsp_opcode <= LK_SNPRSP_ACKDATA;
          snp_rsp_beat   <= 1'b1;
          snp_rsp_data   <= head_words[LK_REFILL_W+:LK_REFILL_W];
          beat1_owed_q   <= 1'b0;
        end else if (load_answer) begin
          snp_rsp_opcode <= head_data ? LK_SNPRSP_ACKDATA : LK_SNPRSP_ACK;
          snp_rsp_data <= head_words[0+:LK_REFILL_W];
          answer_loaded_q <= 1'b1;
          beat1_owed_q <= head_data;
        end else if (ga_load) begin
          snp_rsp_opcode <= LK_SNPRSP_GRANTACK;
          snp_rsp_id <= ga_id;
          snp_rsp_data <= {LK_REFILL_W{1'b0}};
        end
      end
    end
  end

  // HOLD FLAG
  // The flag follows the hold registers of the store buffer in the same cycle, so it never
  // outlives a hold that moved to another line. A held line is present and pinned, so a
  // snoop of it always waits for the hold.
  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      hold_snoop[thread] = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (pending[slot] && hold_valid[thread] &&
            hold_line[thread*LW+:LW] == line_q[slot*LW+:LW]) begin
          hold_snoop[thread] = 1'b1;
        end
      end
    end
  end

  // COPY DATA
  always @(posedge clk) begin
    if (res_valid && res_wb) begin
      data_q[res_slot_q*LINE_DATA_W+:LINE_DATA_W] <= wb_data[res_wb_index*LINE_DATA_W+:LINE_DATA_W];
    end
    for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin
      if (read_q[bank]) begin
        data_q[copy_slot_q*LINE_DATA_W+bank*LK_XLEN+:LK_XLEN] <=
            bank_rdata[{bank[LK_BANK_W-1:0], copy_way}*LK_XLEN+:LK_XLEN];
      end
    end
  end

endmodule
