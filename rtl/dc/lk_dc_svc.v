// Service port of the L1: one lookup per cycle for snoops, installs, drain locks and ownership.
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
  // Shared include files declare more constants than one unit uses.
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
  reg [KIND_W-1:0] pick_kind;
  reg [LW-1:0] pick_line;

  always @(*) begin
    pick_kind = KIND_NONE;
    pick_line = own_line_q[own_pick*LW+:LW];
    snp_svc_take = 1'b0;
    fil_svc_take = 1'b0;
    lck_svc_take = 1'b0;
    if (snp_svc_valid) begin
      pick_kind = KIND_SNOOP;
      pick_line = snp_svc_line;
      snp_svc_take = 1'b1;
    end else if (fil_svc_valid) begin
      pick_kind = KIND_FILL;
      pick_line = fil_svc_line;
      fil_svc_take = 1'b1;
    end else if (lck_svc_valid) begin
      pick_kind = KIND_LOCK;
      pick_line = lck_svc_line;
      lck_svc_take = 1'b1;
    end else if (|own_look) begin
      pick_kind = KIND_OWN;
    end
  end

  assign tag_rd_en = pick_kind != KIND_NONE;
  assign tag_rd_row = pick_line[ROW_W-1:0];
  assign state_look_set = pick_line[LK_DC_SET_W-1:0];

  // STAGE 1 REGISTERS
  reg [KIND_W-1:0] kind_q;
  reg [LW-1:0] line_q;
  reg finish_q;
  reg [LK_SNP_W-1:0] opcode_q;
  reg [LK_DC_WAY_W-1:0] fixed_way_q;  // way of a copy finish
  reg [LK_TID_W-1:0] own_sel_q;  // thread of an ownership lookup

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= KIND_NONE;
      line_q <= {LW{1'b0}};
      finish_q <= 1'b0;
      opcode_q <= LK_SNP_INV;
      fixed_way_q <= {LK_DC_WAY_W{1'b0}};
      own_sel_q <= {LK_TID_W{1'b0}};
    end else begin
      kind_q <= pick_kind;
      line_q <= pick_line;
      finish_q <= (snp_svc_take && snp_svc_finish) || (fil_svc_take && fil_svc_finish);
      opcode_q <= snp_svc_opcode;
      fixed_way_q <= snp_svc_take ? snp_svc_way : fil_svc_way;
      own_sel_q <= own_pick;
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

  assign state_set  = line_q[LK_DC_SET_W-1:0];
  assign tag_wr_row = row;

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
        if (lock_valid[entry] && lock_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == state_set &&
            lock_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] == way[LK_DC_WAY_W-1:0]) begin
          locked[way] = 1'b1;
        end
      end
      leaving[way] = 1'b0;
      for (entry = 0; entry < W; entry = entry + 1) begin
        if (wb_copy_valid[entry] && wb_copy_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == state_set &&
            wb_copy_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] == way[LK_DC_WAY_W-1:0]) begin
          leaving[way] = 1'b1;
        end
      end
      if (snp_copy_valid && snp_copy_set == state_set && snp_copy_way == way[LK_DC_WAY_W-1:0])
        leaving[way] = 1'b1;
      upgrading[way] = 1'b0;
      for (entry = 0; entry < MSHR_PINS; entry = entry + 1) begin
        if (mshr_pin_valid[entry] && way_valid[way] &&
            mshr_pin_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == state_set &&
            mshr_pin_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] == way[LK_DC_WAY_W-1:0]) begin
          upgrading[way] = 1'b1;
        end
      end
      installing[way] = 1'b0;
      for (entry = 0; entry < FILL_PINS; entry = entry + 1) begin
        if (fil_pin_valid[entry] && fil_pin_set[entry*LK_DC_SET_W+:LK_DC_SET_W] == state_set &&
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
  end

  // STAGE 1 DECISION
  reg own_done_now;
  reg own_retry_now;
  reg lev_now;
  reg [LW-1:0] lev_line_now;
  reg lev_inv_now;
  reg [TAG_FIELD_W-1:0] new_tag;
  reg [LK_DC_WAY_W-1:0] tag_way;
  reg snoop_blocked;
  integer field;

  always @(*) begin
    snp_res_valid = 1'b0;
    snp_res_wait = 1'b0;
    snp_res_copy = 1'b0;
    snp_res_wb = 1'b0;
    snp_res_wb_index = wb_held_index;
    snp_res_done = 1'b0;
    snp_res_way = hit_way;
    fil_res_valid = 1'b0;
    fil_res_retry = 1'b0;
    fil_res_clean = 1'b0;
    fil_res_dirty = 1'b0;
    fil_res_way = victim;
    lck_res_valid = 1'b0;
    lck_res_status = RSP_NOTOWN;
    lck_res_way = hit_way;
    own_alloc_valid = 1'b0;
    own_alloc_thread = own_sel_q;
    own_alloc_line = line_q;
    own_alloc_upgrade = hit && hit_state == LK_MESI_S;
    own_alloc_set = state_set;
    own_alloc_way = hit_way;
    own_flag_valid = 1'b0;
    own_flag_id = mshr_hit_id;
    own_done_now = 1'b0;
    own_retry_now = 1'b0;
    wb_alloc_valid = 1'b0;
    wb_alloc_line = victim_line;
    wb_finish_valid = 1'b0;
    state_we = 1'b0;
    state_wr_way = hit_way;
    state_wr_value = LK_MESI_I;
    tag_wr_en = 1'b0;
    tag_way = victim;
    new_tag = line_tag;
    lev_now = 1'b0;
    lev_line_now = line_q;
    lev_inv_now = 1'b0;
    snoop_blocked = 1'b0;

    case (kind_q)
      KIND_SNOOP: begin
        snp_res_valid = 1'b1;
        if (finish_q) begin
          if (opcode_q == LK_SNP_INV && !dis_lev_ready) begin
            snp_res_wait = 1'b1;
          end else begin
            snp_res_done = 1'b1;
            state_we = 1'b1;
            state_wr_way = fixed_way_q;
            state_wr_value = opcode_q == LK_SNP_INV ? LK_MESI_I : LK_MESI_S;
            lev_now = 1'b1;
            lev_inv_now = opcode_q == LK_SNP_INV;
          end
        end else begin
          snoop_blocked = hit && (leaving[hit_way] || locked[hit_way] || held[hit_way]);
          if (snoop_blocked) begin
            snp_res_wait = 1'b1;
          end else if (hit && hit_state == LK_MESI_M) begin
            // The other snoop's copy holds the copy reads, so this one looks up again later.
            snp_res_copy = !snp_copy_valid;
            snp_res_wait = snp_copy_valid;
          end else if (opcode_q == LK_SNP_INV && !dis_lev_ready) begin
            snp_res_wait = 1'b1;
          end else begin
            lev_now = 1'b1;
            lev_inv_now = opcode_q == LK_SNP_INV;
            if (hit) begin
              state_we = opcode_q == LK_SNP_INV || hit_state == LK_MESI_E;
              state_wr_value = opcode_q == LK_SNP_INV ? LK_MESI_I : LK_MESI_S;
            end else if (wb_held_hit) begin
              snp_res_wb = 1'b1;
            end else begin
            end
          end
        end
      end

      KIND_FILL: begin
        fil_res_valid = 1'b1;
        if (finish_q) begin
          if (!dis_lev_ready) begin
            fil_res_retry = 1'b1;
          end else begin
            wb_finish_valid = 1'b1;
            state_we = 1'b1;
            state_wr_way = fixed_way_q;
            tag_wr_en = 1'b1;
            tag_way = fixed_way_q;
            lev_now = 1'b1;
            lev_line_now = fixed_line;
            lev_inv_now = 1'b1;
          end
        end else if (!victim_found) begin
          fil_res_retry = 1'b1;
        end else if (victim_state == LK_MESI_M) begin
          if (!wb_free_any || wb_same_line || |wb_copy_valid) begin
            fil_res_retry = 1'b1;
          end else begin
            fil_res_dirty  = 1'b1;
            wb_alloc_valid = 1'b1;
          end
        end else if (victim_state != LK_MESI_I && !dis_lev_ready) begin
          fil_res_retry = 1'b1;
        end else begin
          fil_res_clean = 1'b1;
          state_we = 1'b1;
          state_wr_way = victim;
          tag_wr_en = 1'b1;
          lev_now = victim_state != LK_MESI_I;
          lev_line_now = victim_line;
          lev_inv_now = 1'b1;
        end
      end

      KIND_LOCK: begin
        lck_res_valid = 1'b1;
        if (hit && (leaving[hit_way] || snoop_waits_here)) begin
          lck_res_status = RSP_LEAVING;
        end else if (hit && (hit_state == LK_MESI_E || hit_state == LK_MESI_M)) begin
          lck_res_status = RSP_GRANT;
          state_we = hit_state == LK_MESI_E;
          state_wr_value = LK_MESI_M;
        end else begin
          lck_res_status = RSP_NOTOWN;
        end
      end

      KIND_OWN: begin
        if (hit && leaving[hit_way]) begin
          own_retry_now = 1'b1;
        end else if (hit && (hit_state == LK_MESI_E || hit_state == LK_MESI_M)) begin
          if (mshr_own_done_valid) own_retry_now = 1'b1;
          else own_done_now = 1'b1;
        end else if (mshr_hit) begin
          own_flag_valid = 1'b1;
        end else if (pend_hit) begin
          // Join the line waiting in either thread's allocation register. Its MSHR ends with
          // dc_sb_own_done for the line, which serves both requests.
        end else if (own_alloc_busy[own_sel_q] || pipe_miss_same) begin
          own_retry_now = 1'b1;
        end else begin
          own_alloc_valid = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // tag row with the new field
    tag_wr_data = tag_row;
    for (field = 0; field < 4 * WAYS; field = field + 1) begin
      if (field[3:0] == {colour, tag_way}) tag_wr_data[field*TAG_FIELD_W+:TAG_FIELD_W] = new_tag;
    end
  end

  // OWNERSHIP REGISTER UPDATES
  // A thread's ready counts its register, full or being filled, against the room left in its
  // ownership quota, which already counts its allocation register and MSHRs.
  reg [T-1:0] own_take;
  reg [T-1:0] own_leaving;
  reg [T-1:0] own_free_next;
  reg [T-1:0] own_room_next;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      own_take[thread] = sb_own_valid && sb_own_thread == thread[LK_TID_W-1:0] &&
          dc_sb_own_ready[thread];
      own_leaving[thread] = kind_q == KIND_OWN && own_sel_q == thread[LK_TID_W-1:0] &&
          !own_retry_now;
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
      dc_sb_own_done_line <= mshr_own_done_valid ? mshr_own_done_line : line_q;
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
            if (own_retry_now) begin
              own_state_q[thread*OWN_W+:OWN_W] <= OWN_RETRY;
              own_retry_q[thread*RETRY_W+:RETRY_W] <= {RETRY_W{1'b1}};
            end else begin
              own_state_q[thread*OWN_W+:OWN_W] <= OWN_EMPTY;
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
      bypass_row_q <= row;
      dc_sb_lev_valid <= lev_now;
      dc_sb_lev_line <= lev_line_now;
      dc_sb_lev_inv <= lev_inv_now;
    end
  end

  always @(posedge clk) begin
    if (tag_wr_en) bypass_data_q <= tag_wr_data;
  end

endmodule
