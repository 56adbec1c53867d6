interface dc_if (
    input logic clk
);
  logic rst_n;

  // LOAD PORT
  logic [1:0] dc_ld_valid_s1;
  logic [17:0] dc_ld_index_s1;
  logic [1:0] dc_ld_valid_s2;
  logic [1:0] dc_ld_thread_s2;
  logic [79:0] dc_ld_pa_s2;
  logic [1:0] dc_ld_xlat_s2;
  logic [1:0] dc_ld_hit_s3;
  logic [1:0] dc_ld_replay_s4;
  logic [5:0] dc_ld_reason_s4;
  logic [7:0] dc_ld_mshr_s4;
  logic [127:0] dc_ld_word_s4;
  logic [1:0] dc_ld_miss_s4;
  logic [1:0] dc_ld_thread_s4;

  // MSHRS AND FILLS
  logic [1:0] thread_active;
  logic [7:0] dc_mshr_count;
  logic [1:0] dc_mshr_free;
  logic dc_fill_done_valid;
  logic [3:0] dc_fill_done_mshr;

  // STORE BUFFER DRAIN
  logic sb_dc_lock_valid;
  logic [3:0] sb_dc_lock_entry;
  logic sb_dc_lock_thread;
  logic sb_dc_lock_sc;
  logic [33:0] sb_dc_lock_line;
  logic [7:0] sb_dc_lock_rd_banks;
  logic dc_sb_lock_ready;
  logic dc_sb_lock_rsp_valid;
  logic [3:0] dc_sb_lock_rsp_entry;
  logic [1:0] dc_sb_lock_rsp_status;
  logic [511:0] dc_sb_lock_rsp_data;
  logic sb_dc_wr_valid;
  logic [3:0] sb_dc_wr_entry;
  logic sb_dc_wr_thread;
  logic [33:0] sb_dc_wr_line;
  logic [7:0] sb_dc_wr_banks;
  logic [63:0] sb_dc_wr_mask;
  logic [511:0] sb_dc_wr_data;
  logic dc_sb_wr_ready;
  logic dc_sb_wr_done_valid;
  logic [3:0] dc_sb_wr_done_entry;
  logic sb_own_valid;
  logic sb_own_thread;
  logic [33:0] sb_own_line;
  logic [1:0] dc_sb_own_ready;
  logic dc_sb_own_done_valid;
  logic [33:0] dc_sb_own_done_line;
  logic [7:0] dc_sb_bank_busy;
  logic [1:0] sb_dc_hold_valid;
  logic [67:0] sb_dc_hold_line;
  logic [1:0] dc_sb_hold_snoop;

  // LINE EVENTS
  logic dis_lev_ready;
  logic dc_sb_lev_valid;
  logic [33:0] dc_sb_lev_line;
  logic dc_sb_lev_inv;
  logic dc_sbw_valid;
  logic dc_sbw_thread;
  logic [33:0] dc_sbw_line;

  // L2 CHANNELS
  logic l2_req_valid;
  logic l2_req_ready;
  logic [1:0] l2_req_opcode;
  logic [3:0] l2_req_id;
  logic [33:0] l2_req_line;
  logic l2_req_beat;
  logic [255:0] l2_req_data;
  logic l2_rsp_valid;
  logic [1:0] l2_rsp_opcode;
  logic [3:0] l2_rsp_id;
  logic [1:0] l2_rsp_grant;
  logic l2_rsp_beat;
  logic [255:0] l2_rsp_data;
  logic snp_valid;
  logic snp_ready;
  logic snp_opcode;
  logic [33:0] snp_line;
  logic snp_rsp_valid;
  logic snp_rsp_ready;
  logic [1:0] snp_rsp_opcode;
  logic [3:0] snp_rsp_id;
  logic snp_rsp_beat;
  logic [255:0] snp_rsp_data;
endinterface
