// Write-back MESI L1 data cache, 64 KiB in four ways.
module lk_dc #(
    /* verilator lint_off UNUSEDPARAM */
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,

    dc_ld_valid_s1,
    dc_ld_index_s1,
    dc_ld_valid_s2,
    dc_ld_thread_s2,
    dc_ld_pa_s2,
    dc_ld_xlat_s2,
    dc_ld_hit_s3,
    dc_ld_replay_s4,
    dc_ld_reason_s4,
    dc_ld_mshr_s4,
    dc_ld_word_s4,
    dc_ld_miss_s4,
    dc_ld_thread_s4,

    thread_active,
    dc_mshr_count,
    dc_mshr_free,
    dc_fill_done_valid,
    dc_fill_done_mshr,

    sb_dc_lock_valid,
    dc_sb_lock_ready,
    sb_dc_lock_entry,
    sb_dc_lock_thread,
    sb_dc_lock_sc,
    sb_dc_lock_line,
    sb_dc_lock_rd_banks,
    dc_sb_lock_rsp_valid,
    dc_sb_lock_rsp_entry,
    dc_sb_lock_rsp_status,
    dc_sb_lock_rsp_data,
    sb_dc_wr_valid,
    dc_sb_wr_ready,
    sb_dc_wr_entry,
    sb_dc_wr_thread,
    sb_dc_wr_line,
    sb_dc_wr_banks,
    sb_dc_wr_mask,
    sb_dc_wr_data,
    dc_sb_wr_done_valid,
    dc_sb_wr_done_entry,
    sb_own_valid,
    dc_sb_own_ready,
    sb_own_thread,
    sb_own_line,
    dc_sb_own_done_valid,
    dc_sb_own_done_line,
    dc_sb_bank_busy,
    sb_dc_hold_valid,
    sb_dc_hold_line,
    dc_sb_hold_snoop,

    dis_lev_ready,
    dc_sb_lev_valid,
    dc_sb_lev_line,
    dc_sb_lev_inv,
    dc_sbw_valid,
    dc_sbw_thread,
    dc_sbw_line,

    l2_req_valid,
    l2_req_ready,
    l2_req_opcode,
    l2_req_id,
    l2_req_line,
    l2_req_beat,
    l2_req_data,
    l2_rsp_valid,
    l2_rsp_opcode,
    l2_rsp_id,
    l2_rsp_grant,
    l2_rsp_beat,
    l2_rsp_data,
    snp_valid,
    snp_ready,
    snp_opcode,
    snp_line,
    snp_rsp_valid,
    snp_rsp_ready,
    snp_rsp_opcode,
    snp_rsp_id,
    snp_rsp_beat,
    snp_rsp_data
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam M = LK_MSHRS;
  localparam IW = LK_MSHR_IDX_W;
  localparam B = LK_SB_ENTRIES;
  localparam BW = LK_SB_IDX_W;
  localparam LW = LK_LINE_W;
  localparam ROW_W = LK_DC_SET_W - 2;
  localparam INDEX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam TAG_FIELD_W = LK_PA_W - LK_PAGE_OFF_W;
  localparam TAG_ROW_W = 4 * LK_DC_WAYS * TAG_FIELD_W;
  localparam SET_STATE_W = LK_DC_WAYS * LK_MESI_W;
  localparam ROW_STATE_W = 4 * SET_STATE_W;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;
  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;
  localparam SOURCES = 5;
  localparam MSHR_PINS = M + T;

  input wire clk;
  input wire rst_n;

  // LOAD PIPES
  input wire [P-1:0] dc_ld_valid_s1;
  input wire [P*INDEX_W-1:0] dc_ld_index_s1;
  input wire [P-1:0] dc_ld_valid_s2;
  input wire [P*LK_TID_W-1:0] dc_ld_thread_s2;
  input wire [P*LK_PA_W-1:0] dc_ld_pa_s2;
  input wire [P-1:0] dc_ld_xlat_s2;
  output wire [P-1:0] dc_ld_hit_s3;
  output wire [P-1:0] dc_ld_replay_s4;
  output wire [P*LK_REASON_W-1:0] dc_ld_reason_s4;
  output wire [P*IW-1:0] dc_ld_mshr_s4;
  output wire [P*LK_XLEN-1:0] dc_ld_word_s4;
  output wire [P-1:0] dc_ld_miss_s4;
  output wire [P*LK_TID_W-1:0] dc_ld_thread_s4;

  // MSHRS AND FILLS
  input wire [T-1:0] thread_active;
  output wire [T*IW-1:0] dc_mshr_count;
  output wire [T-1:0] dc_mshr_free;
  output wire dc_fill_done_valid;
  output wire [IW-1:0] dc_fill_done_mshr;

  // STORE BUFFER
  input wire sb_dc_lock_valid;
  output wire dc_sb_lock_ready;
  input wire [BW-1:0] sb_dc_lock_entry;
  input wire [LK_TID_W-1:0] sb_dc_lock_thread;
  input wire sb_dc_lock_sc;
  input wire [LW-1:0] sb_dc_lock_line;
  input wire [LK_BANKS-1:0] sb_dc_lock_rd_banks;
  output wire dc_sb_lock_rsp_valid;
  output wire [BW-1:0] dc_sb_lock_rsp_entry;
  output wire [1:0] dc_sb_lock_rsp_status;
  output wire [LINE_DATA_W-1:0] dc_sb_lock_rsp_data;
  input wire sb_dc_wr_valid;
  output wire dc_sb_wr_ready;
  input wire [BW-1:0] sb_dc_wr_entry;
  input wire [LK_TID_W-1:0] sb_dc_wr_thread;
  input wire [LW-1:0] sb_dc_wr_line;
  input wire [LK_BANKS-1:0] sb_dc_wr_banks;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_LINE_BYTES-1:0] sb_dc_wr_mask;  // the write carries whole doublewords
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LINE_DATA_W-1:0] sb_dc_wr_data;
  output wire dc_sb_wr_done_valid;
  output wire [BW-1:0] dc_sb_wr_done_entry;
  input wire sb_own_valid;
  output wire [T-1:0] dc_sb_own_ready;
  input wire [LK_TID_W-1:0] sb_own_thread;
  input wire [LW-1:0] sb_own_line;
  output wire dc_sb_own_done_valid;
  output wire [LW-1:0] dc_sb_own_done_line;
  output wire [LK_BANKS-1:0] dc_sb_bank_busy;
  input wire [T-1:0] sb_dc_hold_valid;
  input wire [T*LW-1:0] sb_dc_hold_line;
  output wire [T-1:0] dc_sb_hold_snoop;

  // LINE EVENTS
  input wire dis_lev_ready;
  output wire dc_sb_lev_valid;
  output wire [LW-1:0] dc_sb_lev_line;
  output wire dc_sb_lev_inv;
  output wire dc_sbw_valid;
  output wire [LK_TID_W-1:0] dc_sbw_thread;
  output wire [LW-1:0] dc_sbw_line;

  // L2 CHANNELS
  output wire l2_req_valid;
  input wire l2_req_ready;
  output wire [LK_L2_REQ_W-1:0] l2_req_opcode;
  output wire [LK_L2_ID_W-1:0] l2_req_id;
  output wire [LW-1:0] l2_req_line;
  output wire [LK_BEAT_W-1:0] l2_req_beat;
  output wire [LK_REFILL_W-1:0] l2_req_data;
  input wire l2_rsp_valid;
  input wire [LK_L2_RSP_W-1:0] l2_rsp_opcode;
  input wire [LK_L2_ID_W-1:0] l2_rsp_id;
  input wire [LK_MESI_W-1:0] l2_rsp_grant;
  input wire [LK_BEAT_W-1:0] l2_rsp_beat;
  input wire [LK_REFILL_W-1:0] l2_rsp_data;
  input wire snp_valid;
  output wire snp_ready;
  input wire [LK_SNP_W-1:0] snp_opcode;
  input wire [LW-1:0] snp_line;
  output wire snp_rsp_valid;
  input wire snp_rsp_ready;
  output wire [LK_SNPRSP_W-1:0] snp_rsp_opcode;
  output wire [LK_L2_ID_W-1:0] snp_rsp_id;
  output wire [LK_BEAT_W-1:0] snp_rsp_beat;
  output wire [LK_REFILL_W-1:0] snp_rsp_data;

  genvar pipe;

  // TAG COPIES
  wire [(P+1)-1:0] tag_rd_en;
  wire [(P+1)*ROW_W-1:0] tag_rd_row;
  wire [(P+1)*TAG_ROW_W-1:0] tag_rd_data;
  wire tag_wr_en;
  wire [ROW_W-1:0] tag_wr_row;
  wire [TAG_ROW_W-1:0] tag_wr_data;

  lk_dc_tags u_tags (
      .clk(clk),
      .rd_en(tag_rd_en),
      .rd_row(tag_rd_row),
      .rd_data(tag_rd_data),
      .wr_en(tag_wr_en),
      .wr_row(tag_wr_row),
      .wr_data(tag_wr_data)
  );

  // STATE FLOPS
  wire [P*ROW_W-1:0] s2_row;
  wire [P*ROW_STATE_W-1:0] ld_states;
  wire [LK_DC_SET_W-1:0] svc_look_set;
  wire [LK_DC_SET_W-1:0] svc_state_set;
  wire [SET_STATE_W-1:0] svc_states;
  wire [2:0] svc_plru;
  wire svc_state_we;
  wire [LK_DC_WAY_W-1:0] svc_state_way;
  wire [LK_MESI_W-1:0] svc_state_value;
  wire fill_state_we;
  wire [LK_DC_SET_W-1:0] fill_state_set;
  wire [LK_DC_WAY_W-1:0] fill_state_way;
  wire [LK_MESI_W-1:0] fill_state_value;
  wire upg_we;
  wire [LK_DC_SET_W-1:0] upg_set;
  wire [LK_DC_WAY_W-1:0] upg_way;
  wire [P-1:0] touch_valid;
  wire [P*LK_DC_SET_W-1:0] touch_set;

  // LOAD LOOKUP
  wire [P*LK_BANK_W-1:0] s2_bank;
  wire [P*LK_DC_SET_W-1:0] s2_set;
  wire [P-1:0] s2_served;
  wire [WAY_BANKS*LK_XLEN-1:0] bank_rdata;
  wire [P-1:0] s3_valid;
  wire [P*LK_TID_W-1:0] s3_thread;
  wire [P*LW-1:0] s3_line;
  wire [P-1:0] s3_hit;
  wire [P*LK_DC_WAY_W-1:0] s3_way;
  wire [P-1:0] s3_served;
  wire [P-1:0] s3_xlat;
  wire [P-1:0] mshr_miss;
  wire [P*IW-1:0] mshr_id;
  wire [P-1:0] mshr_rpl_bank;
  wire [P-1:0] mshr_rpl_mshr;

  generate
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin : g_pipe
      lk_dc_lookup u_lookup (
          .clk(clk),
          .rst_n(rst_n),
          .dc_ld_valid_s1(dc_ld_valid_s1[pipe]),
          .dc_ld_index_s1(dc_ld_index_s1[pipe*INDEX_W+:INDEX_W]),
          .dc_ld_valid_s2(dc_ld_valid_s2[pipe]),
          .dc_ld_thread_s2(dc_ld_thread_s2[pipe*LK_TID_W+:LK_TID_W]),
          .dc_ld_pa_s2(dc_ld_pa_s2[pipe*LK_PA_W+:LK_PA_W]),
          .dc_ld_xlat_s2(dc_ld_xlat_s2[pipe]),
          .tag_rd_en(tag_rd_en[pipe]),
          .tag_rd_row(tag_rd_row[pipe*ROW_W+:ROW_W]),
          .tag_row(tag_rd_data[pipe*TAG_ROW_W+:TAG_ROW_W]),
          .row_states(ld_states[pipe*ROW_STATE_W+:ROW_STATE_W]),
          .s2_row(s2_row[pipe*ROW_W+:ROW_W]),
          .s2_bank(s2_bank[pipe*LK_BANK_W+:LK_BANK_W]),
          .s2_set(s2_set[pipe*LK_DC_SET_W+:LK_DC_SET_W]),
          .s2_served(s2_served[pipe]),
          .bank_rdata(bank_rdata),
          .s3_valid(s3_valid[pipe]),
          .s3_thread(s3_thread[pipe*LK_TID_W+:LK_TID_W]),
          .s3_line(s3_line[pipe*LW+:LW]),
          .s3_hit(s3_hit[pipe]),
          .s3_way(s3_way[pipe*LK_DC_WAY_W+:LK_DC_WAY_W]),
          .s3_served(s3_served[pipe]),
          .s3_xlat(s3_xlat[pipe]),
          .s3_miss(mshr_miss[pipe]),
          .s3_mshr(mshr_id[pipe*IW+:IW]),
          .s3_rpl_bank(mshr_rpl_bank[pipe]),
          .s3_rpl_mshr(mshr_rpl_mshr[pipe]),
          .dc_ld_replay_s4(dc_ld_replay_s4[pipe]),
          .dc_ld_reason_s4(dc_ld_reason_s4[pipe*LK_REASON_W+:LK_REASON_W]),
          .dc_ld_mshr_s4(dc_ld_mshr_s4[pipe*IW+:IW]),
          .dc_ld_word_s4(dc_ld_word_s4[pipe*LK_XLEN+:LK_XLEN]),
          .dc_ld_miss_s4(dc_ld_miss_s4[pipe]),
          .dc_ld_thread_s4(dc_ld_thread_s4[pipe*LK_TID_W+:LK_TID_W])
      );
      assign touch_valid[pipe] = s3_valid[pipe] && s3_hit[pipe] && s3_served[pipe];
      assign dc_ld_hit_s3[pipe] = s3_valid[pipe] && s3_hit[pipe];
      assign touch_set[pipe*LK_DC_SET_W+:LK_DC_SET_W] = s3_line[pipe*LW+:LK_DC_SET_W];
    end
  endgenerate

  lk_dc_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .ld_row(s2_row),
      .ld_states(ld_states),
      .svc_look_set(svc_look_set),
      .svc_states(svc_states),
      .svc_plru(svc_plru),
      .svc_we(svc_state_we),
      .svc_wr_way(svc_state_way),
      .svc_wr_state(svc_state_value),
      .fill_we(fill_state_we),
      .fill_wr_set(fill_state_set),
      .fill_wr_way(fill_state_way),
      .fill_wr_state(fill_state_value),
      .upg_we(upg_we),
      .upg_wr_set(upg_set),
      .upg_wr_way(upg_way),
      .touch_valid(touch_valid),
      .touch_set(touch_set),
      .touch_way(s3_way)
  );

  // DATA BANKS AND ARBITER
  wire [SOURCES*LK_BANKS-1:0] bg_pend;
  wire [SOURCES*LK_DC_SET_W-1:0] bg_set;
  wire [SOURCES*LK_DC_WAY_W-1:0] bg_way;
  wire [SOURCES*LK_BANKS-1:0] bg_grant;
  wire [LINE_DATA_W-1:0] fill_wdata;
  wire [LINE_DATA_W-1:0] drain_wdata;
  wire [ROW_W-1:0] drain_row;
  wire drain_urgent;
  wire [LK_BANKS-1:0] drain_free;
  wire [WAY_BANKS-1:0] bank_en;
  wire [LK_BANKS-1:0] bank_write;
  wire [LK_BANKS*LK_DC_SET_W-1:0] bank_addr;
  wire [LK_BANKS*LK_XLEN-1:0] bank_wdata;

  lk_dc_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .ld_valid(dc_ld_valid_s2),
      .ld_bank(s2_bank),
      .ld_set(s2_set),
      .bg_pend(bg_pend),
      .bg_set(bg_set),
      .bg_way(bg_way),
      .fill_wdata(fill_wdata),
      .drain_wdata(drain_wdata),
      .drain_row(drain_row),
      .drain_urgent(drain_urgent),
      .drain_free(drain_free),
      .bg_grant(bg_grant),
      .ld_served(s2_served),
      .bank_en(bank_en),
      .bank_write(bank_write),
      .bank_addr(bank_addr),
      .bank_wdata(bank_wdata),
      .bank_busy(dc_sb_bank_busy)
  );

  lk_dc_banks u_banks (
      .clk(clk),
      .bank_en(bank_en),
      .bank_write(bank_write),
      .bank_addr(bank_addr),
      .bank_wdata(bank_wdata),
      .bank_rdata(bank_rdata)
  );

  // MSHRS
  wire own_alloc_valid;
  wire [LK_TID_W-1:0] own_alloc_thread;
  wire [LW-1:0] own_alloc_line;
  wire own_alloc_upgrade;
  wire [LK_DC_SET_W-1:0] own_alloc_set;
  wire [LK_DC_WAY_W-1:0] own_alloc_way;
  wire [T-1:0] own_alloc_busy;
  wire [T*LW-1:0] own_pend_line;
  wire [T*(IW+1)-1:0] own_space;
  wire own_flag_valid;
  wire [IW-1:0] own_flag_id;
  wire mshr_own_done_valid;
  wire [LW-1:0] mshr_own_done_line;
  wire [M-1:0] mshr_valid;
  wire [M*LW-1:0] mshr_line;
  wire [MSHR_PINS-1:0] mshr_pin_valid;
  wire [MSHR_PINS*LK_DC_SET_W-1:0] mshr_pin_set;
  wire [MSHR_PINS*LK_DC_WAY_W-1:0] mshr_pin_way;
  wire [M-1:0] filled;
  wire inst_start_valid;
  wire [IW-1:0] inst_start_id;
  wire [IW-1:0] inst_data_id;
  wire [LK_MESI_W-1:0] inst_grant;
  wire inst_done_valid;
  wire [IW-1:0] inst_done_id;
  wire [LK_DC_SET_W-1:0] inst_done_set;
  wire [LK_DC_WAY_W-1:0] inst_done_way;
  wire [LK_WBUFS-1:0] wb_busy_valid;
  wire [LK_WBUFS*LW-1:0] wb_busy_line;
  wire wb_alloc_valid;
  wire [LW-1:0] wb_alloc_line;
  wire req_valid;
  wire [IW-1:0] req_id;
  wire [LK_L2_REQ_W-1:0] req_opcode;
  wire [LW-1:0] req_line;
  wire req_load;
  wire ga_valid;
  wire [IW-1:0] ga_id;
  wire ga_load;
  wire ga_taken;
  wire [IW-1:0] ga_taken_id;

  lk_dc_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .thread_active(thread_active),
      .s3_valid(s3_valid),
      .s3_thread(s3_thread),
      .s3_line(s3_line),
      .s3_hit(s3_hit),
      .ld_s3_alloc(s3_xlat),
      .out_miss(mshr_miss),
      .out_mshr(mshr_id),
      .out_rpl_bank(mshr_rpl_bank),
      .out_rpl_mshr(mshr_rpl_mshr),
      .own_alloc_valid(own_alloc_valid),
      .own_alloc_thread(own_alloc_thread),
      .own_alloc_line(own_alloc_line),
      .own_alloc_upgrade(own_alloc_upgrade),
      .own_alloc_set(own_alloc_set),
      .own_alloc_way(own_alloc_way),
      .own_alloc_busy(own_alloc_busy),
      .own_pend_line(own_pend_line),
      .own_space(own_space),
      .own_flag_valid(own_flag_valid),
      .own_flag_id(own_flag_id),
      .own_done_valid(mshr_own_done_valid),
      .own_done_line(mshr_own_done_line),
      .mshr_valid(mshr_valid),
      .mshr_line(mshr_line),
      .pin_valid(mshr_pin_valid),
      .pin_set(mshr_pin_set),
      .pin_way(mshr_pin_way),
      .filled(filled),
      .inst_start_valid(inst_start_valid),
      .inst_start_id(inst_start_id),
      .inst_data_id(inst_data_id),
      .inst_data(fill_wdata),
      .inst_grant(inst_grant),
      .inst_done_valid(inst_done_valid),
      .inst_done_id(inst_done_id),
      .inst_done_set(inst_done_set),
      .inst_done_way(inst_done_way),
      .wb_busy_valid(wb_busy_valid),
      .wb_busy_line(wb_busy_line),
      .wb_alloc_valid(wb_alloc_valid),
      .wb_alloc_line(wb_alloc_line),
      .req_valid(req_valid),
      .req_id(req_id),
      .req_opcode(req_opcode),
      .req_line(req_line),
      .req_load(req_load),
      .ga_valid(ga_valid),
      .ga_id(ga_id),
      .ga_load(ga_load),
      .ga_taken(ga_taken),
      .ga_taken_id(ga_taken_id),
      .rsp_valid(l2_rsp_valid),
      .rsp_opcode(l2_rsp_opcode),
      .rsp_id(l2_rsp_id),
      .rsp_grant(l2_rsp_grant),
      .rsp_beat(l2_rsp_beat),
      .rsp_data(l2_rsp_data),
      .upg_we(upg_we),
      .upg_set(upg_set),
      .upg_way(upg_way),
      .mshr_count(dc_mshr_count),
      .mshr_free(dc_mshr_free),
      .fill_done_valid(dc_fill_done_valid),
      .fill_done_mshr(dc_fill_done_mshr)
  );

  // FILL INSTALLER
  wire fil_svc_valid;
  wire fil_svc_finish;
  wire [LW-1:0] fil_svc_line;
  wire [LK_DC_WAY_W-1:0] fil_svc_way;
  wire fil_svc_take;
  wire fil_res_valid;
  wire fil_res_retry;
  wire fil_res_clean;
  wire fil_res_dirty;
  wire [LK_DC_WAY_W-1:0] fil_res_way;
  wire [2:0] fil_pin_valid;
  wire [3*LK_DC_SET_W-1:0] fil_pin_set;
  wire [3*LK_DC_WAY_W-1:0] fil_pin_way;
  wire wb_copy_done;

  lk_dc_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .filled(filled),
      .mshr_line(mshr_line),
      .inst_start_valid(inst_start_valid),
      .inst_start_id(inst_start_id),
      .inst_data_id(inst_data_id),
      .inst_grant(inst_grant),
      .inst_done_valid(inst_done_valid),
      .inst_done_id(inst_done_id),
      .inst_done_set(inst_done_set),
      .inst_done_way(inst_done_way),
      .svc_valid(fil_svc_valid),
      .svc_finish(fil_svc_finish),
      .svc_line(fil_svc_line),
      .svc_way(fil_svc_way),
      .svc_take(fil_svc_take),
      .res_valid(fil_res_valid),
      .res_retry(fil_res_retry),
      .res_clean(fil_res_clean),
      .res_dirty(fil_res_dirty),
      .res_way(fil_res_way),
      .wb_copy_done(wb_copy_done),
      .bg_pend(bg_pend[2*LK_BANKS+:LK_BANKS]),
      .bg_set(bg_set[2*LK_DC_SET_W+:LK_DC_SET_W]),
      .bg_way(bg_way[2*LK_DC_WAY_W+:LK_DC_WAY_W]),
      .bg_grant(bg_grant[2*LK_BANKS+:LK_BANKS]),
      .state_we(fill_state_we),
      .state_set(fill_state_set),
      .state_way(fill_state_way),
      .state_value(fill_state_value),
      .pin_valid(fil_pin_valid),
      .pin_set(fil_pin_set),
      .pin_way(fil_pin_way)
  );

  // WRITEBACK BUFFERS
  wire wb_free_any;
  wire wb_finish_valid;
  wire [LK_WBUFS-1:0] wb_copy_valid;
  wire [LK_WBUFS*LK_DC_SET_W-1:0] wb_copy_set;
  wire [LK_WBUFS*LK_DC_WAY_W-1:0] wb_copy_way;
  wire [LK_WBUFS-1:0] wb_held_valid;
  wire [LK_WBUFS*LW-1:0] wb_held_line;
  wire [LK_WBUFS*LINE_DATA_W-1:0] wb_data;
  wire putm_valid;
  wire [LK_L2_ID_W-1:0] putm_index;
  wire [LW-1:0] putm_line;
  wire [LINE_DATA_W-1:0] putm_data;
  wire putm_load;

  lk_dc_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(wb_alloc_valid),
      .alloc_line(wb_alloc_line),
      .alloc_set(svc_state_set),
      .alloc_way(fil_res_way),
      .free_any(wb_free_any),
      .finish_valid(wb_finish_valid),
      .copy_done(wb_copy_done),
      .bg_pend(bg_pend[1*LK_BANKS+:LK_BANKS]),
      .bg_set(bg_set[1*LK_DC_SET_W+:LK_DC_SET_W]),
      .bg_way(bg_way[1*LK_DC_WAY_W+:LK_DC_WAY_W]),
      .bg_grant(bg_grant[1*LK_BANKS+:LK_BANKS]),
      .bank_rdata(bank_rdata),
      .busy_valid(wb_busy_valid),
      .busy_line(wb_busy_line),
      .copy_valid(wb_copy_valid),
      .copy_set(wb_copy_set),
      .copy_way(wb_copy_way),
      .held_valid(wb_held_valid),
      .held_line(wb_held_line),
      .entry_data(wb_data),
      .putm_valid(putm_valid),
      .putm_index(putm_index),
      .putm_line(putm_line),
      .putm_data(putm_data),
      .putm_load(putm_load),
      .rsp_valid(l2_rsp_valid),
      .rsp_opcode(l2_rsp_opcode),
      .rsp_id(l2_rsp_id)
  );

  // SNOOP ENGINE
  wire snp_svc_valid;
  wire snp_svc_finish;
  wire [LW-1:0] snp_svc_line;
  wire [LK_SNP_W-1:0] snp_svc_opcode;
  wire [LK_DC_WAY_W-1:0] snp_svc_way;
  wire snp_svc_take;
  wire snp_res_valid;
  wire snp_res_wait;
  wire snp_res_copy;
  wire snp_res_wb;
  wire snp_res_wb_index;
  wire snp_res_done;
  wire [LK_DC_WAY_W-1:0] snp_res_way;
  wire [1:0] snp_wait_valid;
  wire [2*LW-1:0] snp_wait_line;
  wire snp_copy_valid;
  wire [LK_DC_SET_W-1:0] snp_copy_set;
  wire [LK_DC_WAY_W-1:0] snp_copy_way;

  lk_dc_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .snp_valid(snp_valid),
      .snp_ready(snp_ready),
      .snp_opcode(snp_opcode),
      .snp_line(snp_line),
      .snp_rsp_valid(snp_rsp_valid),
      .snp_rsp_ready(snp_rsp_ready),
      .snp_rsp_opcode(snp_rsp_opcode),
      .snp_rsp_id(snp_rsp_id),
      .snp_rsp_beat(snp_rsp_beat),
      .snp_rsp_data(snp_rsp_data),
      .ga_valid(ga_valid),
      .ga_id(ga_id),
      .ga_load(ga_load),
      .ga_taken(ga_taken),
      .ga_taken_id(ga_taken_id),
      .svc_valid(snp_svc_valid),
      .svc_finish(snp_svc_finish),
      .svc_line(snp_svc_line),
      .svc_opcode(snp_svc_opcode),
      .svc_way(snp_svc_way),
      .svc_take(snp_svc_take),
      .res_valid(snp_res_valid),
      .res_wait(snp_res_wait),
      .res_copy(snp_res_copy),
      .res_wb(snp_res_wb),
      .res_wb_index(snp_res_wb_index),
      .res_done(snp_res_done),
      .res_set(svc_state_set),
      .res_way(snp_res_way),
      .hold_valid(sb_dc_hold_valid),
      .hold_line(sb_dc_hold_line),
      .wb_data(wb_data),
      .bg_pend(bg_pend[0+:LK_BANKS]),
      .bg_set(bg_set[0+:LK_DC_SET_W]),
      .bg_way(bg_way[0+:LK_DC_WAY_W]),
      .bg_grant(bg_grant[0+:LK_BANKS]),
      .bank_rdata(bank_rdata),
      .wait_valid(snp_wait_valid),
      .wait_line(snp_wait_line),
      .copy_valid(snp_copy_valid),
      .copy_set(snp_copy_set),
      .copy_way(snp_copy_way),
      .hold_snoop(dc_sb_hold_snoop)
  );

  // DRAIN PORT
  wire lck_svc_valid;
  wire [LW-1:0] lck_svc_line;
  wire [LK_TID_W-1:0] lck_svc_thread;
  wire lck_svc_sc;
  wire lck_svc_take;
  wire lck_res_valid;
  wire [1:0] lck_res_status;
  wire [LK_DC_WAY_W-1:0] lck_res_way;
  wire [B-1:0] lock_valid;
  wire [B*LK_DC_SET_W-1:0] lock_set;
  wire [B*LK_DC_WAY_W-1:0] lock_way;

  lk_dc_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .sb_dc_lock_valid(sb_dc_lock_valid),
      .dc_sb_lock_ready(dc_sb_lock_ready),
      .sb_dc_lock_entry(sb_dc_lock_entry),
      .sb_dc_lock_thread(sb_dc_lock_thread),
      .sb_dc_lock_sc(sb_dc_lock_sc),
      .sb_dc_lock_line(sb_dc_lock_line),
      .sb_dc_lock_rd_banks(sb_dc_lock_rd_banks),
      .dc_sb_lock_rsp_valid(dc_sb_lock_rsp_valid),
      .dc_sb_lock_rsp_entry(dc_sb_lock_rsp_entry),
      .dc_sb_lock_rsp_status(dc_sb_lock_rsp_status),
      .dc_sb_lock_rsp_data(dc_sb_lock_rsp_data),
      .sb_dc_wr_valid(sb_dc_wr_valid),
      .dc_sb_wr_ready(dc_sb_wr_ready),
      .sb_dc_wr_entry(sb_dc_wr_entry),
      .sb_dc_wr_thread(sb_dc_wr_thread),
      .sb_dc_wr_line(sb_dc_wr_line),
      .sb_dc_wr_banks(sb_dc_wr_banks),
      .sb_dc_wr_data(sb_dc_wr_data),
      .dc_sb_wr_done_valid(dc_sb_wr_done_valid),
      .dc_sb_wr_done_entry(dc_sb_wr_done_entry),
      .dc_sbw_valid(dc_sbw_valid),
      .dc_sbw_thread(dc_sbw_thread),
      .dc_sbw_line(dc_sbw_line),
      .svc_valid(lck_svc_valid),
      .svc_line(lck_svc_line),
      .svc_thread(lck_svc_thread),
      .svc_sc(lck_svc_sc),
      .svc_take(lck_svc_take),
      .res_valid(lck_res_valid),
      .res_status(lck_res_status),
      .res_set(svc_state_set),
      .res_way(lck_res_way),
      .lock_valid(lock_valid),
      .lock_set(lock_set),
      .lock_way(lock_way),
      .rd_pend(bg_pend[4*LK_BANKS+:LK_BANKS]),
      .rd_set(bg_set[4*LK_DC_SET_W+:LK_DC_SET_W]),
      .rd_way(bg_way[4*LK_DC_WAY_W+:LK_DC_WAY_W]),
      .rd_grant(bg_grant[4*LK_BANKS+:LK_BANKS]),
      .ld_valid(dc_ld_valid_s2),
      .ld_row(s2_row),
      .wr_free(drain_free),
      .wr_pend(bg_pend[3*LK_BANKS+:LK_BANKS]),
      .wr_urgent(drain_urgent),
      .wr_set(bg_set[3*LK_DC_SET_W+:LK_DC_SET_W]),
      .wr_way(bg_way[3*LK_DC_WAY_W+:LK_DC_WAY_W]),
      .wr_row(drain_row),
      .wr_data(drain_wdata),
      .wr_grant(bg_grant[3*LK_BANKS+:LK_BANKS]),
      .bank_rdata(bank_rdata)
  );

  // SERVICE PORT
  lk_dc_svc u_svc (
      .clk(clk),
      .rst_n(rst_n),
      .snp_svc_valid(snp_svc_valid),
      .snp_svc_finish(snp_svc_finish),
      .snp_svc_line(snp_svc_line),
      .snp_svc_opcode(snp_svc_opcode),
      .snp_svc_way(snp_svc_way),
      .snp_svc_take(snp_svc_take),
      .snp_res_valid(snp_res_valid),
      .snp_res_wait(snp_res_wait),
      .snp_res_copy(snp_res_copy),
      .snp_res_wb(snp_res_wb),
      .snp_res_wb_index(snp_res_wb_index),
      .snp_res_done(snp_res_done),
      .snp_res_way(snp_res_way),
      .snp_wait_valid(snp_wait_valid),
      .snp_wait_line(snp_wait_line),
      .snp_copy_valid(snp_copy_valid),
      .snp_copy_set(snp_copy_set),
      .snp_copy_way(snp_copy_way),
      .fil_svc_valid(fil_svc_valid),
      .fil_svc_finish(fil_svc_finish),
      .fil_svc_line(fil_svc_line),
      .fil_svc_way(fil_svc_way),
      .fil_svc_take(fil_svc_take),
      .fil_res_valid(fil_res_valid),
      .fil_res_retry(fil_res_retry),
      .fil_res_clean(fil_res_clean),
      .fil_res_dirty(fil_res_dirty),
      .fil_res_way(fil_res_way),
      .fil_pin_valid(fil_pin_valid),
      .fil_pin_set(fil_pin_set),
      .fil_pin_way(fil_pin_way),
      .lck_svc_valid(lck_svc_valid),
      .lck_svc_line(lck_svc_line),
      .lck_svc_thread(lck_svc_thread),
      .lck_svc_sc(lck_svc_sc),
      .lck_svc_take(lck_svc_take),
      .lck_res_valid(lck_res_valid),
      .lck_res_status(lck_res_status),
      .lck_res_way(lck_res_way),
      .lock_valid(lock_valid),
      .lock_set(lock_set),
      .lock_way(lock_way),
      .sb_own_valid(sb_own_valid),
      .dc_sb_own_ready(dc_sb_own_ready),
      .sb_own_thread(sb_own_thread),
      .sb_own_line(sb_own_line),
      .dc_sb_own_done_valid(dc_sb_own_done_valid),
      .dc_sb_own_done_line(dc_sb_own_done_line),
      .sb_dc_hold_valid(sb_dc_hold_valid),
      .sb_dc_hold_line(sb_dc_hold_line),
      .mshr_valid(mshr_valid),
      .mshr_line(mshr_line),
      .mshr_pin_valid(mshr_pin_valid),
      .mshr_pin_set(mshr_pin_set),
      .mshr_pin_way(mshr_pin_way),
      .mshr_own_done_valid(mshr_own_done_valid),
      .mshr_own_done_line(mshr_own_done_line),
      .own_alloc_valid(own_alloc_valid),
      .own_alloc_thread(own_alloc_thread),
      .own_alloc_line(own_alloc_line),
      .own_alloc_upgrade(own_alloc_upgrade),
      .own_alloc_set(own_alloc_set),
      .own_alloc_way(own_alloc_way),
      .own_alloc_busy(own_alloc_busy),
      .own_pend_line(own_pend_line),
      .own_space(own_space),
      .own_flag_valid(own_flag_valid),
      .own_flag_id(own_flag_id),
      .s3_miss(s3_valid & ~s3_hit),
      .s3_line(s3_line),
      .wb_free_any(wb_free_any),
      .wb_busy_valid(wb_busy_valid),
      .wb_held_valid(wb_held_valid),
      .wb_line(wb_held_line),
      .wb_copy_valid(wb_copy_valid),
      .wb_copy_set(wb_copy_set),
      .wb_copy_way(wb_copy_way),
      .wb_alloc_valid(wb_alloc_valid),
      .wb_alloc_line(wb_alloc_line),
      .wb_finish_valid(wb_finish_valid),
      .tag_rd_en(tag_rd_en[P]),
      .tag_rd_row(tag_rd_row[P*ROW_W+:ROW_W]),
      .tag_rd_data(tag_rd_data[P*TAG_ROW_W+:TAG_ROW_W]),
      .tag_wr_en(tag_wr_en),
      .tag_wr_row(tag_wr_row),
      .tag_wr_data(tag_wr_data),
      .state_look_set(svc_look_set),
      .state_set(svc_state_set),
      .state_ways(svc_states),
      .state_plru(svc_plru),
      .state_we(svc_state_we),
      .state_wr_way(svc_state_way),
      .state_wr_value(svc_state_value),
      .dis_lev_ready(dis_lev_ready),
      .dc_sb_lev_valid(dc_sb_lev_valid),
      .dc_sb_lev_line(dc_sb_lev_line),
      .dc_sb_lev_inv(dc_sb_lev_inv)
  );

  // L2 REQUEST CHANNEL
  lk_dc_l2 u_l2 (
      .clk(clk),
      .rst_n(rst_n),
      .putm_valid(putm_valid),
      .putm_index(putm_index),
      .putm_line(putm_line),
      .putm_data(putm_data),
      .putm_load(putm_load),
      .req_valid(req_valid),
      .req_id(req_id),
      .req_opcode(req_opcode),
      .req_line(req_line),
      .req_load(req_load),
      .l2_req_valid(l2_req_valid),
      .l2_req_ready(l2_req_ready),
      .l2_req_opcode(l2_req_opcode),
      .l2_req_id(l2_req_id),
      .l2_req_line(l2_req_line),
      .l2_req_beat(l2_req_beat),
      .l2_req_data(l2_req_data)
  );

endmodule
