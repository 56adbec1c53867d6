// Load lookup of one L1 pipe.
module lk_dc_lookup (
    clk,
    rst_n,
    dc_ld_valid_s1,
    dc_ld_index_s1,
    dc_ld_valid_s2,
    dc_ld_thread_s2,
    dc_ld_pa_s2,
    dc_ld_xlat_s2,
    tag_rd_en,
    tag_rd_row,
    tag_row,
    row_states,
    s2_row,
    s2_bank,
    s2_set,
    s2_served,
    bank_rdata,
    s3_valid,
    s3_thread,
    s3_line,
    s3_hit,
    s3_way,
    s3_served,
    s3_xlat,
    s3_miss,
    s3_mshr,
    s3_rpl_bank,
    s3_rpl_mshr,
    dc_ld_replay_s4,
    dc_ld_reason_s4,
    dc_ld_mshr_s4,
    dc_ld_word_s4,
    dc_ld_miss_s4,
    dc_ld_thread_s4
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = LK_DC_SET_W - 2;
  localparam INDEX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam TAG_FIELD_W = LK_PA_W - LK_PAGE_OFF_W;
  localparam TAG_ROW_W = 4 * LK_DC_WAYS * TAG_FIELD_W;
  localparam SET_STATE_W = LK_DC_WAYS * LK_MESI_W;
  localparam ROW_STATE_W = 4 * SET_STATE_W;
  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;

  input wire clk;
  input wire rst_n;
  input wire dc_ld_valid_s1;
  input wire [INDEX_W-1:0] dc_ld_index_s1;
  input wire dc_ld_valid_s2;
  input wire [LK_TID_W-1:0] dc_ld_thread_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_PA_W-1:0] dc_ld_pa_s2;  // page offset taken from stage 1
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dc_ld_xlat_s2;
  output wire tag_rd_en;
  output wire [ROW_W-1:0] tag_rd_row;
  input wire [TAG_ROW_W-1:0] tag_row;
  input wire [ROW_STATE_W-1:0] row_states;
  output wire [ROW_W-1:0] s2_row;
  output wire [LK_BANK_W-1:0] s2_bank;
  output wire [LK_DC_SET_W-1:0] s2_set;
  input wire s2_served;
  input wire [WAY_BANKS*LK_XLEN-1:0] bank_rdata;
  output reg s3_valid;
  output reg [LK_TID_W-1:0] s3_thread;
  output reg [LK_LINE_W-1:0] s3_line;
  output reg s3_hit;
  output reg [LK_DC_WAY_W-1:0] s3_way;
  output reg s3_served;
  output reg s3_xlat;
  input wire s3_miss;
  input wire [LK_MSHR_IDX_W-1:0] s3_mshr;
  input wire s3_rpl_bank;
  input wire s3_rpl_mshr;
  output reg dc_ld_replay_s4;
  output reg [LK_REASON_W-1:0] dc_ld_reason_s4;
  output reg [LK_MSHR_IDX_W-1:0] dc_ld_mshr_s4;
  output reg [LK_XLEN-1:0] dc_ld_word_s4;
  output reg dc_ld_miss_s4;
  output reg [LK_TID_W-1:0] dc_ld_thread_s4;

  reg [INDEX_W-1:0] s2_index_q;
  reg [LK_BANK_W-1:0] s3_bank_q;
  reg s2_hit;
  reg [LK_DC_WAY_W-1:0] s2_way;
  reg [LK_DC_WAY_W-1:0] way_match;
  reg [LK_MESI_W-1:0] way_state;

  integer way;

  // STAGE 1
  assign tag_rd_en  = dc_ld_valid_s1;
  assign tag_rd_row = dc_ld_index_s1[INDEX_W-1-:ROW_W];

  always @(posedge clk) begin
    if (dc_ld_valid_s1) s2_index_q <= dc_ld_index_s1;
  end

  // STAGE 2 COMPARE
  wire [LK_PPN_W-1:0] ppn = dc_ld_pa_s2[LK_PA_W-1:LK_PAGE_OFF_W];
  wire [1:0] colour = ppn[1:0];

  assign s2_row  = s2_index_q[INDEX_W-1-:ROW_W];
  assign s2_bank = s2_index_q[LK_BANK_W-1:0];
  assign s2_set  = {colour, s2_row};

  always @(*) begin
    s2_hit = 1'b0;
    s2_way = {LK_DC_WAY_W{1'b0}};
    for (way = 0; way < LK_DC_WAYS; way = way + 1) begin
      way_match = way[LK_DC_WAY_W-1:0];
      way_state = row_states[(colour*LK_DC_WAYS+way)*LK_MESI_W+:LK_MESI_W];
      if (way_state != LK_MESI_I &&
          tag_row[(colour*LK_DC_WAYS+way)*TAG_FIELD_W+:TAG_FIELD_W] == ppn) begin
        s2_hit = 1'b1;
        s2_way = way_match;
      end
    end
  end

  // STAGE 3 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= dc_ld_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (dc_ld_valid_s2) begin
      s3_thread <= dc_ld_thread_s2;
      s3_line   <= {ppn, s2_row};
      s3_hit    <= s2_hit;
      s3_way    <= s2_way;
      s3_served <= s2_served;
      s3_xlat   <= dc_ld_xlat_s2;
      s3_bank_q <= s2_bank;
    end
  end

  // STAGE 4 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_ld_replay_s4 <= 1'b0;
      dc_ld_reason_s4 <= LK_RPL_BANK;
      dc_ld_mshr_s4   <= {LK_MSHR_IDX_W{1'b0}};
      dc_ld_miss_s4   <= 1'b0;
    end else begin
      dc_ld_replay_s4 <= !(s3_valid && s3_hit && s3_served);
      dc_ld_reason_s4 <= s3_rpl_bank ? LK_RPL_BANK : s3_rpl_mshr ? LK_RPL_MSHR :
          s3_miss ? LK_RPL_MISS : LK_RPL_BANK;
      dc_ld_mshr_s4 <= s3_mshr;
      dc_ld_miss_s4 <= s3_valid && s3_xlat && !(s3_hit && s3_served) && !s3_rpl_bank &&
          !s3_rpl_mshr && s3_miss;
    end
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      dc_ld_word_s4   <= bank_rdata[{s3_bank_q, s3_way}*LK_XLEN+:LK_XLEN];
      dc_ld_thread_s4 <= s3_thread;
    end
  end

endmodule
