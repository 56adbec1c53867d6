// Service lookup port of the L1.
module lk_dc_svc (
    clk,
    rst_n,
    snp_svc_valid,
    snp_svc_finish,
    snp_svc_line,
    snp_svc_opcode,
    snp_svc_way,
    snp_svc_take,
    snp_res_valid,
    snp_res_wait,
    snp_res_copy,
    snp_res_wb,
    snp_res_wb_index,
    snp_res_done,
    snp_res_way,
    snp_wait_valid,
    snp_wait_line,
    snp_copy_valid,
    snp_copy_set,
    snp_copy_way,
    fil_svc_valid,
    fil_svc_finish,
    fil_svc_line,
    fil_svc_way,
    fil_svc_take,
    fil_res_valid,
    fil_res_retry,
    fil_res_clean,
    fil_res_dirty,
    fil_res_way,
    fil_pin_valid,
    fil_pin_set,
    fil_pin_way,
    lck_svc_valid,
    lck_svc_line,
    lck_svc_thread,
    lck_svc_sc,
    lck_svc_take,
    lck_res_valid,
    lck_res_status,
    lck_res_way,
    lock_valid,
    lock_set,
    lock_way,
    sb_own_valid,
    dc_sb_own_ready,
    sb_own_thread,
    sb_own_line,
    dc_sb_own_done_valid,
    dc_sb_own_done_line,
    sb_dc_hold_valid,
    sb_dc_hold_line,
    mshr_valid,
    mshr_line,
    mshr_pin_valid,
    mshr_pin_set,
    mshr_pin_way,
    mshr_own_done_valid,
    mshr_own_done_line,
    own_alloc_valid,
    own_alloc_thread,
    own_alloc_line,
    own_alloc_upgrade,
    own_alloc_set,
    own_alloc_way,
    own_alloc_busy,
    own_pend_line,
    own_space,
    own_flag_valid,
    own_flag_id,
    s3_miss,
    s3_line,
    wb_free_any,
    wb_busy_valid,
    wb_held_valid,
    wb_line,
    wb_copy_valid,
    wb_copy_set,
    wb_copy_way,
    wb_alloc_valid,
    wb_alloc_line,
    wb_finish_valid,
    tag_rd_en,
    tag_rd_row,
    tag_rd_data,
    tag_wr_en,
    tag_wr_row,
    tag_wr_data,
    state_look_set,
    state_set,
    state_ways,
    state_plru,
    state_we,
    state_wr_way,
    state_wr_value,
    dis_lev_ready,
    dc_sb_lev_valid,
    dc_sb_lev_line,
    dc_sb_lev_inv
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
  localparam W = LK_WBUFS;
  localparam LW = LK_LINE_W;
  localparam WAYS = LK_DC_WAYS;
  localparam ROW_W = LK_DC_SET_W - 2;
  localparam TAG_FIELD_W = LK_PA_W - LK_PAGE_OFF_W;
  localparam TAG_ROW_W = 4 * WAYS * TAG_FIELD_W;
  localparam SET_STATE_W = WAYS * LK_MESI_W;
  localparam MSHR_PINS = M + T;
  localparam FILL_PINS = 3;
  localparam SNOOPS = 2;
  localparam RETRY_W = 2;

  localparam RSP_W = 2;
  localparam [RSP_W-1:0] RSP_GRANT = 2'd0;
  localparam [RSP_W-1:0] RSP_NOTOWN = 2'd1;
  localparam [RSP_W-1:0] RSP_LEAVING = 2'd2;

  // request kinds, in S0 priority order
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_NONE = 3'd0;
  localparam [KIND_W-1:0] KIND_SNOOP = 3'd1;
  localparam [KIND_W-1:0] KIND_FILL = 3'd2;
  localparam [KIND_W-1:0] KIND_LOCK = 3'd3;
  localparam [KIND_W-1:0] KIND_OWN = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire snp_svc_valid;
  input wire snp_svc_finish;
  input wire [LW-1:0] snp_svc_line;
  input wire [LK_SNP_W-1:0] snp_svc_opcode;
  input wire [LK_DC_WAY_W-1:0] snp_svc_way;
  output reg snp_svc_take;
  output reg snp_res_valid;
  output reg snp_res_wait;
  output reg snp_res_copy;
  output reg snp_res_wb;
  output reg snp_res_wb_index;
  output reg snp_res_done;
  output reg [LK_DC_WAY_W-1:0] snp_res_way;
  input wire [SNOOPS-1:0] snp_wait_valid;
  input wire [SNOOPS*LW-1:0] snp_wait_line;
  input wire snp_copy_valid;
  input wire [LK_DC_SET_W-1:0] snp_copy_set;
  input wire [LK_DC_WAY_W-1:0] snp_copy_way;
  input wire fil_svc_valid;
  input wire fil_svc_finish;
  input wire [LW-1:0] fil_svc_line;
  input wire [LK_DC_WAY_W-1:0] fil_svc_way;
  output reg fil_svc_take;
  output reg fil_res_valid;
  output reg fil_res_retry;
  output reg fil_res_clean;
  output reg fil_res_dirty;
  output reg [LK_DC_WAY_W-1:0] fil_res_way;
  input wire [FILL_PINS-1:0] fil_pin_valid;
  input wire [FILL_PINS*LK_DC_SET_W-1:0] fil_pin_set;
  input wire [FILL_PINS*LK_DC_WAY_W-1:0] fil_pin_way;
  input wire lck_svc_valid;
  input wire [LW-1:0] lck_svc_line;
  input wire [LK_TID_W-1:0] lck_svc_thread;
  input wire lck_svc_sc;
  output reg lck_svc_take;
  output reg lck_res_valid;
  output reg [RSP_W-1:0] lck_res_status;
  output reg [LK_DC_WAY_W-1:0] lck_res_way;
  input wire [B-1:0] lock_valid;
  input wire [B*LK_DC_SET_W-1:0] lock_set;
  input wire [B*LK_DC_WAY_W-1:0] lock_way;
  input wire sb_own_valid;
  output reg [T-1:0] dc_sb_own_ready;
  input wire [LK_TID_W-1:0] sb_own_thread;
  input wire [LW-1:0] sb_own_line;
  output reg dc_sb_own_done_valid;
  output reg [LW-1:0] dc_sb_own_done_line;
  input wire [T-1:0] sb_dc_hold_valid;
  input wire [T*LW-1:0] sb_dc_hold_line;
  input wire [M-1:0] mshr_valid;
  input wire [M*LW-1:0] mshr_line;
  input wire [MSHR_PINS-1:0] mshr_pin_valid;
  input wire [MSHR_PINS*LK_DC_SET_W-1:0] mshr_pin_set;
  input wire [MSHR_PINS*LK_DC_WAY_W-1:0] mshr_pin_way;
  input wire mshr_own_done_valid;
  input wire [LW-1:0] mshr_own_done_line;
  output reg own_alloc_valid;
  output reg [LK_TID_W-1:0] own_alloc_thread;
  output reg [LW-1:0] own_alloc_line;
  output reg own_alloc_upgrade;
  output reg [LK_DC_SET_W-1:0] own_alloc_set;
  output reg [LK_DC_WAY_W-1:0] own_alloc_way;
  input wire [T-1:0] own_alloc_busy;
  input wire [T*LW-1:0] own_pend_line;
  input wire [T*(IW+1)-1:0] own_space;
  output reg own_flag_valid;
  output reg [IW-1:0] own_flag_id;
  input wire [P-1:0] s3_miss;
  input wire [P*LW-1:0] s3_line;
  input wire wb_free_any;
  input wire [W-1:0] wb_busy_valid;
  input wire [W-1:0] wb_held_valid;
  input wire [W*LW-1:0] wb_line;
  input wire [W-1:0] wb_copy_valid;
  input wire [W*LK_DC_SET_W-1:0] wb_copy_set;
  input wire [W*LK_DC_WAY_W-1:0] wb_copy_way;
  output reg wb_alloc_valid;
  output reg [LW-1:0] wb_alloc_line;
  output reg wb_finish_valid;
  output wire tag_rd_en;
  output wire [ROW_W-1:0] tag_rd_row;
  input wire [TAG_ROW_W-1:0] tag_rd_data;
  output reg tag_wr_en;
  output wire [ROW_W-1:0] tag_wr_row;
  output reg [TAG_ROW_W-1:0] tag_wr_data;
  output wire [LK_DC_SET_W-1:0] state_look_set;
  output wire [LK_DC_SET_W-1:0] state_set;
  input wire [SET_STATE_W-1:0] state_ways;
  input wire [2:0] state_plru;
  output reg state_we;
  output reg [LK_DC_WAY_W-1:0] state_wr_way;
  output reg [LK_MESI_W-1:0] state_wr_value;
  input wire dis_lev_ready;
  output reg dc_sb_lev_valid;
  output reg [LW-1:0] dc_sb_lev_line;
  output reg dc_sb_lev_inv;

  integer way;
  integer entry;
  integer pipe;
  integer step;
  integer thread;

  // OWNERSHIP REQUEST REGISTERS
  localparam OWN_W = 2;
  localparam [OWN_W-1:0] OWN_EMPTY = 2'd0;
  localparam [OWN_W-1:0] OWN_LOOK = 2'd1;
  localparam [OWN_W-1:0] OWN_INFLIGHT = 2'd2;
  localparam [OWN_W-1:0] OWN_RETRY = 2'd3;

  reg [T*OWN_W-1:0] own_state_q;
  reg [T*LW-1:0] own_line_q;
  reg [T*RETRY_W-1:0] own_retry_q;
  reg own_rr_q;  // thread of the last ownership lookup

  reg [T-1:0] own_look;
  reg [LK_TID_W-1:0] own_pick;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      own_look[thread] = own_state_q[thread*OWN_W+:OWN_W] == OWN_LOOK;
    end
    own_pick = (own_look[0] && own_look[1]) ? !own_rr_q : own_look[1];
  end

  // STAGE 0 PICK
  // A request for the row in stage 1 waits a cycle. That decision writes its tags, states and
  // pins only at the end of stage 2, after the next lookup has read them.
  reg [KIND_W-1:0] kind_q;
  reg [LW-1:0] line_q;
  reg [KIND_W-1:0] pick_kind;
  reg [LW-1:0] pick_line;

  // Each source's row is compared on its own, so that the takes and the read enable are a
  // short priority chain of the valids.
  wire stage1_valid = kind_q != KIND_NONE;
  wire snp_row_free = !stage1_valid || snp_svc_line[ROW_W-1:0] != line_q[ROW_W-1:0];
  wire fil_row_free = !stage1_valid || fil_svc_line[ROW_W-1:0] != line_q[ROW_W-1:0];
  wire lck_row_free = !stage1_valid || lck_svc_line[ROW_W-1:0] != line_q[ROW_W-1:0];
  wire own_row_free = !stage1_valid || own_line_q[own_pick*LW+:ROW_W] != line_q[ROW_W-1:0];

  always @(*) begin
    snp_svc_take = snp_svc_valid && snp_row_free;
    fil_svc_take = !snp_svc_valid && fil_svc_valid && fil_row_free;
    lck_svc_take = !snp_svc_valid && !fil_svc_valid && lck_svc_valid && lck_row_free;
    pick_kind = KIND_NONE;
    pick_line = own_line_q[own_pick*LW+:LW];
    if (snp_svc_valid) begin
      pick_kind = snp_row_free ? KIND_SNOOP : KIND_NONE;
      pick_line = snp_svc_line;
    end else if (fil_svc_valid) begin
      pick_kind = fil_row_free ? KIND_FILL : KIND_NONE;
      pick_line = fil_svc_line;
    end else if (lck_svc_valid) begin
      pick_kind = lck_row_free ? KIND_LOCK : KIND_NONE;
      pick_line = lck_svc_line;
    end else if (|own_look && own_row_free) begin
      pick_kind = KIND_OWN;
    end
  end

  assign tag_rd_en = snp_svc_take || fil_svc_take || lck_svc_take ||
      (!snp_svc_valid && !fil_svc_valid && !lck_svc_valid && |own_look && own_row_free);
  assign tag_rd_row = pick_line[ROW_W-1:0];
  assign state_look_set = pick_line[LK_DC_SET_W-1:0];

  // STAGE 1 REGISTERS
  reg finish_q;
  reg [LK_SNP_W-1:0] opcode_q;
  reg [LK_DC_WAY_W-1:0] fixed_way_q;  // way of a copy finish
  reg [LK_TID_W-1:0] own_sel_q;  // thread of an ownership lookup
  reg [LK_TID_W-1:0] lock_thread_q;
  reg lock_sc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= KIND_NONE;
      line_q <= {LW{1'b0}};
      finish_q <= 1'b0;
      opcode_q <= LK_SNP_INV;
      fixed_way_q <= {LK_DC_WAY_W{1'b0}};
      own_sel_q <= {LK_TID_W{1'b0}};
      lock_thread_q <= {LK_TID_W{1'b0}};
      lock_sc_q <= 1'b0;
    end else begin
      kind_q <= pick_kind;
      line_q <= pick_line;
      finish_q <= (snp_svc_take && snp_svc_finish) || (fil_svc_take && fil_svc_finish);
      opcode_q <= snp_svc_opcode;
      fixed_way_q <= snp_svc_take ? snp_svc_way : fil_svc_way;
      own_sel_q <= own_pick;
      lock_thread_q <= lck_svc_thread;
      lock_sc_q <= lck_svc_sc;
    end
  end

  // TAG ROW WITH BYPASS
  reg bypass_valid_q;
  reg [ROW_W-1:0] bypass_row_q;
  reg [TAG_ROW_W-1:0] bypass_data_q;

  wire [ROW_W-1:0] row = line_q[ROW_W-1:0];
  wire [1:0] colour = line_q[LK_DC_SET_W-1:ROW_W];
  wire [TAG_FIELD_W-1:0] line_tag = line_q[LW-1:ROW_W];
  wire [TAG_ROW_W-1:0] tag_row = (bypass_valid_q && bypass_row_q == row) ? bypass_data_q : tag_rd_data;

  wire [LK_DC_SET_W-1:0] line_set = line_q[LK_DC_SET_W-1:0];

  // WAY VIEW
  reg [WAYS*TAG_FIELD_W-1:0] tags;
  reg [WAYS*LK_MESI_W-1:0] states;
  reg [WAYS-1:0] way_valid;
  reg [WAYS-1:0] hit_vec;
  reg [WAYS-1:0] locked;
  reg [WAYS-1:0] leaving;
  reg [WAYS-1:0] upgrading;
  reg [WAYS-1:0] installing;
  reg [WAYS-1:0] held;
  reg [T*WAYS-1:0] held_by;
  reg hit;
  reg [LK_DC_WAY_W-1:0] hit_way;
  reg [LK_MESI_W-1:0] hit_state;

  always @(*) begin
    hit = 1'b0;
    hit_way = {LK_DC_WAY_W{1'b0}};
    hit_state = LK_MESI_I;
    for (way = 0; way < WAYS; way = way + 1) begin
      tags[way*TAG_FIELD_W+:TAG_FIELD_W] = tag_row[(colour*WAYS+way)*TAG_FIELD_W+:TAG_FIELD_W];
      states[way*LK_MESI_W+:LK_MESI_W] = state_ways[way*LK_MESI_W+:LK_MESI_W];
      way_valid[way] = states[way*LK_MESI_W+:LK_MESI_W] != LK_MESI_I;
      hit_vec[way] = way_valid[way] && tags[way*TAG_FIELD_W+:TAG_FIELD_W] == line_tag;
      if (hit_vec[way]) begin
        hit = 1'b1;
        hit_way = way[LK_DC_WAY_W-1:0];
        hit_state = states[way*LK_MESI_W+:LK_MESI_W];
      end
      locked[way] = 1'b0;
      for (entry = 0; entry < B; entry = entry + 1) begin
        if (lock_valid[entry] && lock_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == line_set &&
            lock_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] == way[LK_DC_WAY_W-1:0]) begin
          locked[way] = 1'b1;
        end
      end
      leaving[way] = 1'b0;
      for (entry = 0; entry < W; entry = entry + 1) begin
        if (wb_copy_valid[entry] && wb_copy_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == line_set &&
            wb_copy_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] == way[LK_DC_WAY_W-1:0]) begin
          leaving[way] = 1'b1;
        end
      end
      if (snp_copy_valid && snp_copy_set == line_set && snp_copy_way == way[LK_DC_WAY_W-1:0])
        leaving[way] = 1'b1;
      upgrading[way] = 1'b0;
      for (entry = 0; entry < MSHR_PINS; entry = entry + 1) begin
        if (mshr_pin_valid[entry] && way_valid[way] &&
            mshr_pin_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == line_set &&
            mshr_pin_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] == way[LK_DC_WAY_W-1:0]) begin
          upgrading[way] = 1'b1;
        end
      end
      installing[way] = 1'b0;
      for (entry = 0; entry < FILL_PINS; entry = entry + 1) begin
        if (fil_pin_valid[entry] && fil_pin_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == line_set &&
            fil_pin_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] == way[LK_DC_WAY_W-1:0]) begin
          installing[way] = 1'b1;
        end
      end
      held[way] = 1'b0;
      for (entry = 0; entry < T; entry = entry + 1) begin
        held_by[entry*WAYS+way] = sb_dc_hold_valid[entry] && way_valid[way] &&
            sb_dc_hold_line[entry*LW+:LW] == {tags[way*TAG_FIELD_W+:TAG_FIELD_W], row};
        if (held_by[entry*WAYS+way]) held[way] = 1'b1;
      end
    end
  end

  // VICTIM CHOICE
  reg [WAYS-1:0] candidate;
  reg [LK_DC_WAY_W-1:0] plru_way;
  reg victim_found;
  reg [LK_DC_WAY_W-1:0] victim;
  reg [LK_DC_WAY_W-1:0] probe_way;

  always @(*) begin
    candidate = ~(locked | leaving | upgrading | installing | held);
    plru_way = state_plru[0] ? {1'b1, state_plru[2]} : {1'b0, state_plru[1]};
    victim_found = 1'b0;
    victim = plru_way;
    probe_way = plru_way;
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (candidate[way] && !way_valid[way]) begin
        victim_found = 1'b1;
        victim = way[LK_DC_WAY_W-1:0];
      end
    end
    if (!victim_found) begin
      for (step = WAYS - 1; step >= 0; step = step - 1) begin
        probe_way = plru_way + step[LK_DC_WAY_W-1:0];
        if (candidate[probe_way]) begin
          victim_found = 1'b1;
          victim = probe_way;
        end
      end
    end
  end

  wire [LK_MESI_W-1:0] victim_state = states[victim*LK_MESI_W+:LK_MESI_W];
  wire [LW-1:0] victim_line = {tags[victim*TAG_FIELD_W+:TAG_FIELD_W], row};
  wire [LW-1:0] fixed_line = {tags[fixed_way_q*TAG_FIELD_W+:TAG_FIELD_W], row};

  // SIDE VIEWS
  reg wb_same_line;
  reg wb_held_hit;
  reg wb_held_index;
  reg mshr_hit;
  reg [IW-1:0] mshr_hit_id;
  reg pend_hit;
  reg pipe_miss_same;
  reg snoop_waits_here;
  reg sc_in_hold;

  always @(*) begin
    wb_same_line  = 1'b0;
    wb_held_hit   = 1'b0;
    wb_held_index = 1'b0;
    for (entry = W - 1; entry >= 0; entry = entry - 1) begin
      if ((wb_busy_valid[entry] || wb_held_valid[entry]) &&
          wb_line[entry*LW+:LW] == victim_line) begin
        wb_same_line = 1'b1;
      end
      if (wb_held_valid[entry] && wb_line[entry*LW+:LW] == line_q) begin
        wb_held_hit   = 1'b1;
        wb_held_index = entry[0];
      end
    end
    mshr_hit = 1'b0;
    mshr_hit_id = {IW{1'b0}};
    for (entry = 0; entry < M; entry = entry + 1) begin
      if (mshr_valid[entry] && mshr_line[entry*LW+:LW] == line_q) begin
        mshr_hit = 1'b1;
        mshr_hit_id = entry[IW-1:0];
      end
    end
    pend_hit = 1'b0;
    for (thread = 0; thread < T; thread = thread + 1) begin
      if (own_alloc_busy[thread] && own_pend_line[thread*LW+:LW] == line_q) pend_hit = 1'b1;
    end
    pipe_miss_same = 1'b0;
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (s3_miss[pipe] && s3_line[pipe*LW+:LW] == line_q) pipe_miss_same = 1'b1;
    end
    snoop_waits_here = 1'b0;
    for (entry = 0; entry < SNOOPS; entry = entry + 1) begin
      if (snp_wait_valid[entry] && snp_wait_line[entry*LW+:LW] == line_q) snoop_waits_here = 1'b1;
    end
    sc_in_hold = lock_sc_q && sb_dc_hold_valid[lock_thread_q] &&
        sb_dc_hold_line[lock_thread_q*LW+:LW] == line_q;
  end

  // STAGE 1 DECISION
  // Events that need room in the probe queue are decided as if there were room, and stage 2
  // turns them into a wait while dis_lev_ready is low.
  reg snp_valid_s1;
  reg snp_wait_s1;
  reg snp_copy_s1;
  reg snp_wb_s1;
  reg snp_done_s1;
  reg fil_valid_s1;
  reg fil_retry_s1;
  reg fil_clean_s1;
  reg fil_dirty_s1;
  reg lck_valid_s1;
  reg [RSP_W-1:0] lck_status_s1;
  reg own_retry_s1;
  reg own_done_s1;
  reg own_flag_s1;
  reg own_alloc_s1;
  reg wb_alloc_s1;
  reg wb_finish_s1;
  reg state_we_s1;
  reg [LK_DC_WAY_W-1:0] state_way_s1;
  reg [LK_MESI_W-1:0] state_value_s1;
  reg tag_we_s1;
  reg [TAG_ROW_W-1:0] tag_data_s1;
  reg lev_s1;
  reg [LW-1:0] lev_line_s1;
  reg lev_inv_s1;
  reg [TAG_FIELD_W-1:0] new_tag;
  reg [LK_DC_WAY_W-1:0] tag_way;
  reg snoop_blocked;
  reg copy_busy;
  integer field;

  // stage 2 registers read by the decision
  reg snp_copy_s2;
  reg wb_alloc_s2;

  always @(*) begin
    snp_valid_s1 = 1'b0;
    snp_wait_s1 = 1'b0;
    snp_copy_s1 = 1'b0;
    snp_wb_s1 = 1'b0;
    snp_done_s1 = 1'b0;
    fil_valid_s1 = 1'b0;
    fil_retry_s1 = 1'b0;
    fil_clean_s1 = 1'b0;
    fil_dirty_s1 = 1'b0;
    lck_valid_s1 = 1'b0;
    lck_status_s1 = RSP_NOTOWN;
    own_retry_s1 = 1'b0;
    own_done_s1 = 1'b0;
    own_flag_s1 = 1'b0;
    own_alloc_s1 = 1'b0;
    wb_alloc_s1 = 1'b0;
    wb_finish_s1 = 1'b0;
    state_we_s1 = 1'b0;
    state_way_s1 = hit_way;
    state_value_s1 = LK_MESI_I;
    tag_we_s1 = 1'b0;
    tag_way = victim;
    new_tag = line_tag;
    lev_s1 = 1'b0;
    lev_line_s1 = line_q;
    lev_inv_s1 = 1'b0;
    snoop_blocked = 1'b0;
    // A copy or writeback allocation decided in the cycle before is not yet seen outside.
    copy_busy = snp_copy_valid || snp_copy_s2;

    case (kind_q)
      KIND_SNOOP: begin
        snp_valid_s1 = 1'b1;
        if (finish_q) begin
          snp_done_s1 = 1'b1;
          state_we_s1 = 1'b1;
          state_way_s1 = fixed_way_q;
          state_value_s1 = opcode_q == LK_SNP_INV ? LK_MESI_I : LK_MESI_S;
          lev_s1 = 1'b1;
          lev_inv_s1 = opcode_q == LK_SNP_INV;
        end else begin
          snoop_blocked = hit && (leaving[hit_way] || locked[hit_way] || held[hit_way]);
          if (snoop_blocked) begin
            snp_wait_s1 = 1'b1;
          end else if (hit && hit_state == LK_MESI_M) begin
            // The other snoop's copy holds the copy reads, so this one looks up again later.
            snp_copy_s1 = !copy_busy;
            snp_wait_s1 = copy_busy;
          end else begin
            lev_s1 = 1'b1;
            lev_inv_s1 = opcode_q == LK_SNP_INV;
            if (hit) begin
              state_we_s1 = opcode_q == LK_SNP_INV || hit_state == LK_MESI_E;
              state_value_s1 = opcode_q == LK_SNP_INV ? LK_MESI_I : LK_MESI_S;
            end else if (wb_held_hit) begin
              snp_wb_s1 = 1'b1;
            end else begin
            end
          end
        end
      end

      KIND_FILL: begin
        fil_valid_s1 = 1'b1;
        if (finish_q) begin
          wb_finish_s1 = 1'b1;
          state_we_s1 = 1'b1;
          state_way_s1 = fixed_way_q;
          tag_we_s1 = 1'b1;
          tag_way = fixed_way_q;
          lev_s1 = 1'b1;
          lev_line_s1 = fixed_line;
          lev_inv_s1 = 1'b1;
        end else if (!victim_found) begin
          fil_retry_s1 = 1'b1;
        end else if (victim_state == LK_MESI_M) begin
          if (!wb_free_any || wb_same_line || |wb_copy_valid || wb_alloc_s2) begin
            fil_retry_s1 = 1'b1;
          end else begin
            fil_dirty_s1 = 1'b1;
            wb_alloc_s1  = 1'b1;
          end
        end else begin
          fil_clean_s1 = 1'b1;
          state_we_s1 = 1'b1;
          state_way_s1 = victim;
          tag_we_s1 = 1'b1;
          lev_s1 = victim_state != LK_MESI_I;
          lev_line_s1 = victim_line;
          lev_inv_s1 = 1'b1;
        end
      end

      KIND_LOCK: begin
        lck_valid_s1 = 1'b1;
        // A waiting snoop goes ahead of every lock except the SC of the thread whose LR holds
        // the line, which ends the hold. The snoop then waits for its write. An SC decided in
        // the last cycle of the hold is granted too, and the row check of stage 0 keeps the
        // snoop's next lookup behind its lock.
        if (hit && (leaving[hit_way] || (snoop_waits_here && !sc_in_hold))) begin
          lck_status_s1 = RSP_LEAVING;
        end else if (hit && (hit_state == LK_MESI_E || hit_state == LK_MESI_M)) begin
          lck_status_s1 = RSP_GRANT;
          state_we_s1 = hit_state == LK_MESI_E;
          state_value_s1 = LK_MESI_M;
        end else begin
          lck_status_s1 = RSP_NOTOWN;
        end
      end

      KIND_OWN: begin
        if (hit && leaving[hit_way]) begin
          own_retry_s1 = 1'b1;
        end else if (hit && (hit_state == LK_MESI_E || hit_state == LK_MESI_M)) begin
          own_done_s1 = 1'b1;
        end else if (mshr_hit) begin
          own_flag_s1 = 1'b1;
        end else if (pend_hit) begin
          // Join the line waiting in either thread's allocation register. Its MSHR ends with
          // dc_sb_own_done for the line, which serves both requests.
        end else if (own_alloc_busy[own_sel_q] || pipe_miss_same) begin
          own_retry_s1 = 1'b1;
        end else begin
          own_alloc_s1 = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // tag row with the new field
    tag_data_s1 = tag_row;
    for (field = 0; field < 4 * WAYS; field = field + 1) begin
      if (field[3:0] == {colour, tag_way}) tag_data_s1[field*TAG_FIELD_W+:TAG_FIELD_W] = new_tag;
    end
  end

  // STAGE 2 REGISTERS
  reg snp_valid_s2;
  reg snp_wait_s2;
  reg snp_wb_s2;
  reg snp_done_s2;
  reg snp_wb_index_s2;
  reg fil_valid_s2;
  reg fil_retry_s2;
  reg fil_clean_s2;
  reg fil_dirty_s2;
  reg lck_valid_s2;
  reg [RSP_W-1:0] lck_status_s2;
  reg own_valid_s2;
  reg [LK_TID_W-1:0] own_thread_s2;
  reg own_retry_s2;
  reg own_done_s2;
  reg own_flag_s2;
  reg own_alloc_s2;
  reg own_upgrade_s2;
  reg [IW-1:0] own_flag_id_s2;
  reg wb_finish_s2;
  reg [LW-1:0] victim_line_s2;
  reg state_we_s2;
  reg [LK_DC_WAY_W-1:0] state_way_s2;
  reg [LK_MESI_W-1:0] state_value_s2;
  reg tag_we_s2;
  reg [TAG_ROW_W-1:0] tag_data_s2;
  reg lev_s2;
  reg [LW-1:0] lev_line_s2;
  reg lev_inv_s2;
  reg [LW-1:0] line_s2;
  reg [LK_DC_WAY_W-1:0] hit_way_s2;
  reg [LK_DC_WAY_W-1:0] victim_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_valid_s2 <= 1'b0;
      snp_wait_s2 <= 1'b0;
      snp_copy_s2 <= 1'b0;
      snp_wb_s2 <= 1'b0;
      snp_done_s2 <= 1'b0;
      snp_wb_index_s2 <= 1'b0;
      fil_valid_s2 <= 1'b0;
      fil_retry_s2 <= 1'b0;
      fil_clean_s2 <= 1'b0;
      fil_dirty_s2 <= 1'b0;
      lck_valid_s2 <= 1'b0;
      lck_status_s2 <= RSP_NOTOWN;
      own_valid_s2 <= 1'b0;
      own_thread_s2 <= {LK_TID_W{1'b0}};
      own_retry_s2 <= 1'b0;
      own_done_s2 <= 1'b0;
      own_flag_s2 <= 1'b0;
      own_alloc_s2 <= 1'b0;
      own_upgrade_s2 <= 1'b0;
      own_flag_id_s2 <= {IW{1'b0}};
      wb_alloc_s2 <= 1'b0;
      wb_finish_s2 <= 1'b0;
      victim_line_s2 <= {LW{1'b0}};
      state_we_s2 <= 1'b0;
      state_way_s2 <= {LK_DC_WAY_W{1'b0}};
      state_value_s2 <= LK_MESI_I;
      tag_we_s2 <= 1'b0;
      lev_s2 <= 1'b0;
      lev_line_s2 <= {LW{1'b0}};
      lev_inv_s2 <= 1'b0;
      line_s2 <= {LW{1'b0}};
      hit_way_s2 <= {LK_DC_WAY_W{1'b0}};
      victim_s2 <= {LK_DC_WAY_W{1'b0}};
    end else begin
      snp_valid_s2 <= snp_valid_s1;
      snp_wait_s2 <= snp_wait_s1;
      snp_copy_s2 <= snp_copy_s1;
      snp_wb_s2 <= snp_wb_s1;
      snp_done_s2 <= snp_done_s1;
      snp_wb_index_s2 <= wb_held_index;
      fil_valid_s2 <= fil_valid_s1;
      fil_retry_s2 <= fil_retry_s1;
      fil_clean_s2 <= fil_clean_s1;
      fil_dirty_s2 <= fil_dirty_s1;
      lck_valid_s2 <= lck_valid_s1;
      lck_status_s2 <= lck_status_s1;
      own_valid_s2 <= kind_q == KIND_OWN;
      own_thread_s2 <= own_sel_q;
      own_retry_s2 <= own_retry_s1;
      own_done_s2 <= own_done_s1;
      own_flag_s2 <= own_flag_s1;
      own_alloc_s2 <= own_alloc_s1;
      own_upgrade_s2 <= hit && hit_state == LK_MESI_S;
      own_flag_id_s2 <= mshr_hit_id;
      wb_alloc_s2 <= wb_alloc_s1;
      wb_finish_s2 <= wb_finish_s1;
      victim_line_s2 <= victim_line;
      state_we_s2 <= state_we_s1;
      state_way_s2 <= state_way_s1;
      state_value_s2 <= state_value_s1;
      tag_we_s2 <= tag_we_s1;
      lev_s2 <= lev_s1;
      lev_line_s2 <= lev_line_s1;
      lev_inv_s2 <= lev_inv_s1;
      line_s2 <= line_q;
      hit_way_s2 <= hit_way;
      victim_s2 <= victim;
    end
  end

  always @(posedge clk) begin
    tag_data_s2 <= tag_data_s1;
  end

  // STAGE 2 OUTCOME
  // An ownership outcome is checked again in this cycle, because an MSHR flagged in stage 1 may
  // have ended and a load miss of the line may allocate beside the new request.
  reg lev_wait;
  reg pipe_miss_s2;
  reg flag_live;
  reg own_retry_now;
  reg own_done_now;
  reg lev_now;

  always @(*) begin
    lev_wait = lev_s2 && lev_inv_s2 && !dis_lev_ready;
    pipe_miss_s2 = 1'b0;
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (s3_miss[pipe] && s3_line[pipe*LW+:LW] == line_s2) pipe_miss_s2 = 1'b1;
    end
    flag_live = 1'b0;
    for (entry = 0; entry < M; entry = entry + 1) begin
      if (mshr_valid[entry] && own_flag_id_s2 == entry[IW-1:0]) flag_live = 1'b1;
    end

    snp_res_valid = snp_valid_s2;
    snp_res_wait = snp_wait_s2 || (snp_valid_s2 && lev_wait);
    snp_res_copy = snp_copy_s2;
    snp_res_wb = snp_wb_s2 && !lev_wait;
    snp_res_wb_index = snp_wb_index_s2;
    snp_res_done = snp_done_s2 && !lev_wait;
    snp_res_way = hit_way_s2;

    fil_res_valid = fil_valid_s2;
    fil_res_retry = fil_retry_s2 || (fil_valid_s2 && lev_wait);
    fil_res_clean = fil_clean_s2 && !lev_wait;
    fil_res_dirty = fil_dirty_s2;
    fil_res_way = victim_s2;

    lck_res_valid = lck_valid_s2;
    lck_res_status = lck_status_s2;
    lck_res_way = hit_way_s2;

    own_alloc_valid = own_alloc_s2 && !pipe_miss_s2;
    own_alloc_thread = own_thread_s2;
    own_alloc_line = line_s2;
    own_alloc_upgrade = own_upgrade_s2;
    own_alloc_set = line_s2[LK_DC_SET_W-1:0];
    own_alloc_way = hit_way_s2;
    own_flag_valid = own_flag_s2 && flag_live;
    own_flag_id = own_flag_id_s2;
    own_done_now = own_done_s2 && !mshr_own_done_valid;
    own_retry_now = own_retry_s2 || (own_alloc_s2 && pipe_miss_s2) ||
        (own_flag_s2 && !flag_live) || (own_done_s2 && mshr_own_done_valid);

    wb_alloc_valid = wb_alloc_s2;
    wb_alloc_line = victim_line_s2;
    wb_finish_valid = wb_finish_s2 && !lev_wait;

    state_we = state_we_s2 && !lev_wait;
    state_wr_way = state_way_s2;
    state_wr_value = state_value_s2;
    tag_wr_en = tag_we_s2 && !lev_wait;
    tag_wr_data = tag_data_s2;
    lev_now = lev_s2 && !lev_wait;
  end

  assign state_set  = line_s2[LK_DC_SET_W-1:0];
  assign tag_wr_row = line_s2[ROW_W-1:0];

  // OWNERSHIP REGISTER UPDATES
  // A thread's ready counts its register, full or being filled, against the room left in its
  // ownership quota, which already counts its allocation register and MSHRs. A register stays
  // in flight until its stage 2 outcome, so it also stands for an allocation not yet counted.
  reg [T-1:0] own_take;
  reg [T-1:0] own_leaving;
  reg [T-1:0] own_free_next;
  reg [T-1:0] own_room_next;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      own_take[thread] = sb_own_valid && sb_own_thread == thread[LK_TID_W-1:0] &&
          dc_sb_own_ready[thread];
      own_leaving[thread] = own_valid_s2 && own_thread_s2 == thread[LK_TID_W-1:0] && !own_retry_now;
      own_free_next[thread] = (own_state_q[thread*OWN_W+:OWN_W] == OWN_EMPTY &&
          !own_take[thread]) || own_leaving[thread];
      own_room_next[thread] = {{IW{1'b0}},
          own_state_q[thread*OWN_W+:OWN_W] != OWN_EMPTY || own_take[thread]} <
          own_space[thread*(IW+1)+:IW+1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_state_q <= {T * OWN_W{1'b0}};
      own_line_q <= {T * LW{1'b0}};
      own_retry_q <= {T * RETRY_W{1'b0}};
      own_rr_q <= 1'b0;
      dc_sb_own_ready <= {T{1'b0}};
      dc_sb_own_done_valid <= 1'b0;
      dc_sb_own_done_line <= {LW{1'b0}};
    end else begin
      dc_sb_own_ready <= own_free_next & own_room_next;
      dc_sb_own_done_valid <= own_done_now || mshr_own_done_valid;
      dc_sb_own_done_line <= mshr_own_done_valid ? mshr_own_done_line : line_s2;
      if (pick_kind == KIND_OWN) own_rr_q <= own_pick;
      for (thread = 0; thread < T; thread = thread + 1) begin
        case (own_state_q[thread*OWN_W+:OWN_W])
          OWN_EMPTY: begin
            if (own_take[thread]) begin
              own_state_q[thread*OWN_W+:OWN_W] <= OWN_LOOK;
              own_line_q[thread*LW+:LW] <= sb_own_line;
            end
          end
          OWN_LOOK: begin
            if (pick_kind == KIND_OWN && own_pick == thread[LK_TID_W-1:0]) begin
              own_state_q[thread*OWN_W+:OWN_W] <= OWN_INFLIGHT;
            end
          end
          OWN_INFLIGHT: begin
            if (own_valid_s2 && own_thread_s2 == thread[LK_TID_W-1:0]) begin
              if (own_retry_now) begin
                own_state_q[thread*OWN_W+:OWN_W] <= OWN_RETRY;
                own_retry_q[thread*RETRY_W+:RETRY_W] <= {RETRY_W{1'b1}};
              end else begin
                own_state_q[thread*OWN_W+:OWN_W] <= OWN_EMPTY;
              end
            end
          end
          default: begin
            own_retry_q[thread*RETRY_W+:RETRY_W] <= own_retry_q[thread*RETRY_W+:RETRY_W] - 1'b1;
            if (own_retry_q[thread*RETRY_W+:RETRY_W] == {RETRY_W{1'b0}}) begin
              own_state_q[thread*OWN_W+:OWN_W] <= OWN_LOOK;
            end
          end
        endcase
      end
    end
  end

  // BYPASS AND LINE EVENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_q <= 1'b0;
      bypass_row_q <= {ROW_W{1'b0}};
      dc_sb_lev_valid <= 1'b0;
      dc_sb_lev_line <= {LW{1'b0}};
      dc_sb_lev_inv <= 1'b0;
    end else begin
      bypass_valid_q <= tag_wr_en;
      bypass_row_q <= tag_wr_row;
      dc_sb_lev_valid <= lev_now;
      dc_sb_lev_line <= lev_line_s2;
      dc_sb_lev_inv <= lev_inv_s2;
    end
  end

  // The row is kept whenever stage 2 holds one, so the late probe queue ready reaches only the
  // valid flag.
  always @(posedge clk) begin
    if (tag_we_s2) bypass_data_q <= tag_data_s2;
  end

endmodule
