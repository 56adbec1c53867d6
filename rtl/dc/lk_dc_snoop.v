// Snoop engine of the L1: lookup, waits, dirty copy and the snoop response channel.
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
    svc_set,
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
    hold_snoop
);
  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam T = LK_THREADS;
  localparam LW = LK_LINE_W;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;
  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;
  localparam RETRY_W = 2;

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
  output wire [LK_DC_SET_W-1:0] svc_set;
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
  output wire wait_valid;
  output wire [LW-1:0] wait_line;
  output wire copy_valid;
  output reg [T-1:0] hold_snoop;

  reg [ST_W-1:0] state_q;
  reg finish_q;  // the lookup in flight is the copy finish
  reg [LK_SNP_W-1:0] opcode_q;
  reg [LW-1:0] line_q;
  reg [LK_DC_SET_W-1:0] set_q;
  reg [LK_DC_WAY_W-1:0] way_q;
  reg [RETRY_W-1:0] retry_q;
  reg [LK_BANKS-1:0] pend_q;
  reg [LK_BANKS-1:0] read_q;
  reg with_data_q;
  reg [LINE_DATA_W-1:0] data_q;

  integer bank;

  assign svc_valid = state_q == ST_LOOK || state_q == ST_FINISH;
  assign svc_finish = state_q == ST_FINISH;
  assign svc_line = line_q;
  assign svc_opcode = opcode_q;
  assign svc_set = set_q;
  assign svc_way = way_q;
  assign wait_valid = state_q == ST_WAIT || state_q == ST_LOOK;
  assign wait_line = line_q;
  assign copy_valid = state_q == ST_COPY || (state_q == ST_FINISH) ||
      (state_q == ST_INFLIGHT && finish_q);

  assign bg_pend = state_q == ST_COPY ? pend_q : {LK_BANKS{1'b0}};
  assign bg_set = set_q;
  assign bg_way = way_q;
  wire snoop_take = snp_valid && snp_ready;
  wire rsp_taken = snp_rsp_valid && snp_rsp_ready;
  wire answer_taken = rsp_taken && snp_rsp_opcode != LK_SNPRSP_GRANTACK;
  wire ending = answer_taken && (snp_rsp_opcode == LK_SNPRSP_ACK || snp_rsp_beat == 1'b1);

  // ENGINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      finish_q <= 1'b0;
      retry_q <= {RETRY_W{1'b0}};
      pend_q <= {LK_BANKS{1'b0}};
      read_q <= {LK_BANKS{1'b0}};
      with_data_q <= 1'b0;
      snp_ready <= 1'b0;
      opcode_q <= LK_SNP_INV;
      line_q <= {LW{1'b0}};
      set_q <= {LK_DC_SET_W{1'b0}};
      way_q <= {LK_DC_WAY_W{1'b0}};
    end else begin
      snp_ready <= (state_q == ST_IDLE && !snoop_take) || ending;
      read_q <= state_q == ST_COPY ? (pend_q & bg_grant) : {LK_BANKS{1'b0}};

      case (state_q)
        ST_IDLE: begin
          if (snoop_take) begin
            state_q  <= ST_LOOK;
            opcode_q <= snp_opcode;
            line_q   <= snp_line;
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
            if (res_wait) begin
              state_q <= finish_q ? ST_FINISH : ST_WAIT;
              retry_q <= {RETRY_W{1'b1}};
            end else if (res_copy) begin
              state_q <= ST_COPY;
              set_q   <= res_set;
              way_q   <= res_way;
              pend_q  <= {LK_BANKS{1'b1}};
            end else begin
              state_q <= ST_RESP;
              with_data_q <= res_wb || res_done;
            end
          end
        end
        ST_WAIT: begin
          retry_q <= retry_q - 1'b1;
          if (retry_q == {RETRY_W{1'b0}}) state_q <= ST_LOOK;
        end
        ST_COPY: begin
          pend_q <= pend_q & ~bg_grant;
          if (pend_q == {LK_BANKS{1'b0}} && read_q == {LK_BANKS{1'b0}}) state_q <= ST_FINISH;
        end
        ST_RESP: begin
          if (ending) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end  // SNOOP RESPONSE CHANNEL
  // Snoop answers and GRANTACK share the channel, answers first. The second ACKDATA beat
  // follows the first with nothing between them.
  reg  answer_loaded_q;
  reg  beat1_owed_q;

  wire can_load = !snp_rsp_valid || rsp_taken;
  wire load_beat1 = can_load && beat1_owed_q;
  wire load_answer = can_load && !beat1_owed_q && state_q == ST_RESP && !answer_loaded_q;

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
          snp_rsp_data   <= data_q[LK_REFILL_W+:LK_REFILL_W];
          beat1_owed_q   <= 1'b0;
        end else if (load_answer) begin
          snp_rsp_opcode <= with_data_q ? LK_SNPRSP_ACKDATA : LK_SNPRSP_ACK;
          snp_rsp_data <= data_q[0+:LK_REFILL_W];
          answer_loaded_q <= 1'b1;
          beat1_owed_q <= with_data_q;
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
  wire snoop_pending = state_q == ST_LOOK || state_q == ST_WAIT || (state_q == ST_INFLIGHT && !finish_q);
  integer thread;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      hold_snoop[thread] = snoop_pending && hold_valid[thread] &&
          hold_line[thread*LW+:LW] == line_q;
    end
  end

  // COPY DATA
  always @(posedge clk) begin
    if (state_q == ST_INFLIGHT && res_valid && res_wb) begin
      data_q <= wb_data[res_wb_index*LINE_DATA_W+:LINE_DATA_W];
    end
    for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin
      if (read_q[bank]) begin
        data_q[bank*LK_XLEN+:LK_XLEN] <= bank_rdata[{bank[LK_BANK_W-1:0], way_q}*LK_XLEN+:LK_XLEN];
      end
    end
  end

endmodule
