// MSHRs and fill buffers of the L1.
module lk_dc_mshr (
    clk,
    rst_n,
    thread_active,
    s3_valid,
    s3_thread,
    s3_line,
    s3_hit,
    ld_s3_alloc,
    out_miss,
    out_mshr,
    out_rpl_bank,
    out_rpl_mshr,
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
    own_done_valid,
    own_done_line,
    mshr_valid,
    mshr_line,
    pin_valid,
    pin_set,
    pin_way,
    filled,
    inst_start_valid,
    inst_start_id,
    inst_data_id,
    inst_data,
    inst_grant,
    inst_done_valid,
    inst_done_id,
    inst_done_set,
    inst_done_way,
    wb_busy_valid,
    wb_busy_line,
    wb_alloc_valid,
    wb_alloc_line,
    req_valid,
    req_id,
    req_opcode,
    req_line,
    req_load,
    ga_valid,
    ga_id,
    ga_load,
    ga_taken,
    ga_taken_id,
    rsp_valid,
    rsp_opcode,
    rsp_id,
    rsp_grant,
    rsp_beat,
    rsp_data,
    upg_we,
    upg_set,
    upg_way,
    mshr_count,
    mshr_free,
    fill_done_valid,
    fill_done_mshr
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam M = LK_MSHRS;
  localparam IW = LK_MSHR_IDX_W;
  localparam LW = LK_LINE_W;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;
  localparam PINS = M + T;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_REQ = 3'd0;
  localparam [ST_W-1:0] ST_WAIT = 3'd1;
  localparam [ST_W-1:0] ST_FILLED = 3'd2;
  localparam [ST_W-1:0] ST_INSTALL = 3'd3;
  localparam [ST_W-1:0] ST_ACK = 3'd4;

  localparam [IW:0] QUOTA_FULL = LK_MSHRS;
  localparam [IW:0] QUOTA_SHARED = LK_MSHR_QUOTA_SHARED;
  localparam [IW:0] LOAD_SPARE = 2;  // MSHRs of a quota that ownership requests leave to loads

  input wire clk;
  input wire rst_n;
  input wire [T-1:0] thread_active;
  input wire [P-1:0] s3_valid;
  input wire [P*LK_TID_W-1:0] s3_thread;
  input wire [P*LW-1:0] s3_line;
  input wire [P-1:0] s3_hit;
  input wire [P-1:0] ld_s3_alloc;
  output reg [P-1:0] out_miss;
  output reg [P*IW-1:0] out_mshr;
  output reg [P-1:0] out_rpl_bank;
  output reg [P-1:0] out_rpl_mshr;
  input wire own_alloc_valid;
  input wire [LK_TID_W-1:0] own_alloc_thread;
  input wire [LW-1:0] own_alloc_line;
  input wire own_alloc_upgrade;
  input wire [LK_DC_SET_W-1:0] own_alloc_set;
  input wire [LK_DC_WAY_W-1:0] own_alloc_way;
  output wire [T-1:0] own_alloc_busy;
  output wire [T*LW-1:0] own_pend_line;
  output reg [T*(IW+1)-1:0] own_space;
  input wire own_flag_valid;
  input wire [IW-1:0] own_flag_id;
  output reg own_done_valid;
  output reg [LW-1:0] own_done_line;
  output wire [M-1:0] mshr_valid;
  output wire [M*LW-1:0] mshr_line;
  output reg [PINS-1:0] pin_valid;
  output reg [PINS*LK_DC_SET_W-1:0] pin_set;
  output reg [PINS*LK_DC_WAY_W-1:0] pin_way;
  output reg [M-1:0] filled;
  input wire inst_start_valid;
  input wire [IW-1:0] inst_start_id;
  input wire [IW-1:0] inst_data_id;
  output wire [LINE_DATA_W-1:0] inst_data;
  output wire [LK_MESI_W-1:0] inst_grant;
  input wire inst_done_valid;
  input wire [IW-1:0] inst_done_id;
  input wire [LK_DC_SET_W-1:0] inst_done_set;
  input wire [LK_DC_WAY_W-1:0] inst_done_way;
  input wire [LK_WBUFS-1:0] wb_busy_valid;
  input wire [LK_WBUFS*LW-1:0] wb_busy_line;
  input wire wb_alloc_valid;
  input wire [LW-1:0] wb_alloc_line;
  output reg req_valid;
  output reg [IW-1:0] req_id;
  output reg [LK_L2_REQ_W-1:0] req_opcode;
  output reg [LW-1:0] req_line;
  input wire req_load;
  output reg ga_valid;
  output reg [IW-1:0] ga_id;
  input wire ga_load;
  input wire ga_taken;
  input wire [IW-1:0] ga_taken_id;
  input wire rsp_valid;
  input wire [LK_L2_RSP_W-1:0] rsp_opcode;
  input wire [LK_L2_ID_W-1:0] rsp_id;
  input wire [LK_MESI_W-1:0] rsp_grant;
  input wire [LK_BEAT_W-1:0] rsp_beat;
  input wire [LK_REFILL_W-1:0] rsp_data;
  output reg upg_we;
  output reg [LK_DC_SET_W-1:0] upg_set;
  output reg [LK_DC_WAY_W-1:0] upg_way;
  output reg [T*IW-1:0] mshr_count;
  output reg [T-1:0] mshr_free;
  output reg fill_done_valid;
  output reg [IW-1:0] fill_done_mshr;

  // ENTRY STATE
  reg [M-1:0] valid_q;
  reg [M*ST_W-1:0] state_q;
  reg [M-1:0] thread_q;
  reg [M*LW-1:0] line_q;
  reg [M*LK_L2_REQ_W-1:0] kind_q;
  reg [M-1:0] own_q;
  reg [M-1:0] own_alloc_q;  // taken by an ownership request
  reg [M*LK_DC_SET_W-1:0] set_q;
  reg [M*LK_DC_WAY_W-1:0] way_q;
  reg [M*LK_MESI_W-1:0] grant_q;
  reg [M*LK_REFILL_BEATS-1:0] beats_q;
  reg [M-1:0] first_ack_q;
  reg [M-1:0] ga_loaded_q;
  reg [M*LINE_DATA_W-1:0] data_q;

  // pending ownership allocation, one per thread
  reg [T-1:0] pend_valid_q;
  reg [T*LW-1:0] pend_line_q;
  reg [T-1:0] pend_upgrade_q;
  reg [T*LK_DC_SET_W-1:0] pend_set_q;
  reg [T*LK_DC_WAY_W-1:0] pend_way_q;
  reg pend_rr_q;  // thread offered last

  integer entry;
  integer pipe;
  integer thread;
  integer wbuf;

  assign mshr_valid = valid_q;
  assign mshr_line = line_q;
  assign own_alloc_busy = pend_valid_q;
  assign own_pend_line = pend_line_q;
  wire rsp_mshr = rsp_id < LK_MSHRS;
  wire [IW-1:0] rsp_entry = rsp_id[IW-1:0];

  // SELECTED ENTRIES
  // Selects are AND-OR over the twelve entries, because an index of four bits reaches past them.
  reg [LINE_DATA_W-1:0] inst_data_sel;
  reg [LK_MESI_W-1:0] inst_grant_sel;
  reg ga_own_q;
  reg [LK_MESI_W-1:0] ga_grant;
  reg [LW-1:0] ga_line_sel;
  reg ga_thread;
  reg [LK_REFILL_BEATS-1:0] rsp_beats;
  reg [LK_DC_SET_W-1:0] rsp_set;
  reg [LK_DC_WAY_W-1:0] rsp_way;

  always @(*) begin
    inst_data_sel = {LINE_DATA_W{1'b0}};
    inst_grant_sel = {LK_MESI_W{1'b0}};
    ga_own_q = 1'b0;
    ga_grant = {LK_MESI_W{1'b0}};
    ga_line_sel = {LW{1'b0}};
    ga_thread = 1'b0;
    rsp_beats = {LK_REFILL_BEATS{1'b0}};
    rsp_set = {LK_DC_SET_W{1'b0}};
    rsp_way = {LK_DC_WAY_W{1'b0}};
    for (entry = 0; entry < M; entry = entry + 1) begin
      if (inst_data_id == entry[IW-1:0]) begin
        inst_data_sel  = data_q[entry*LINE_DATA_W+:LINE_DATA_W];
        inst_grant_sel = grant_q[entry*LK_MESI_W+:LK_MESI_W];
      end
      if (ga_taken_id == entry[IW-1:0]) begin
        ga_own_q = own_q[entry];
        ga_grant = grant_q[entry*LK_MESI_W+:LK_MESI_W];
        ga_line_sel = line_q[entry*LW+:LW];
        ga_thread = thread_q[entry];
      end
      if (rsp_entry == entry[IW-1:0]) begin
        rsp_beats = beats_q[entry*LK_REFILL_BEATS+:LK_REFILL_BEATS];
        rsp_set   = set_q[entry*LK_DC_SET_W+:LK_DC_SET_W];
        rsp_way   = way_q[entry*LK_DC_WAY_W+:LK_DC_WAY_W];
      end
    end
  end

  assign inst_data  = inst_data_sel;
  assign inst_grant = inst_grant_sel;

  // COUNTS AND QUOTAS
  reg [IW:0] count[0:T-1];
  reg [IW:0] quota[0:T-1];
  reg [IW:0] own_count[0:T-1];

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      count[thread] = {(IW + 1) {1'b0}};
      own_count[thread] = {{IW{1'b0}}, pend_valid_q[thread]};
      for (entry = 0; entry < M; entry = entry + 1) begin
        if (valid_q[entry] && thread_q[entry] == thread[LK_TID_W-1:0]) begin
          count[thread] = count[thread] + 1'b1;
          if (own_alloc_q[entry]) own_count[thread] = own_count[thread] + 1'b1;
        end
      end
      quota[thread] = thread_active[T-1-thread] ? QUOTA_SHARED : QUOTA_FULL;
      mshr_count[thread*IW+:IW] = count[thread][IW-1:0];
      own_space[thread*(IW+1)+:IW+1] = (own_count[thread] < quota[thread] - LOAD_SPARE) ?
          quota[thread] - LOAD_SPARE - own_count[thread] : {(IW + 1) {1'b0}};
    end
  end

  // FREE PICKS
  // One allocation register is offered per cycle, the threads in turn while both are full. The
  // turn ignores the late quota from thread_active to keep the register select off that path,
  // so a thread at its quota can cost the other a cycle. The load picks are found both with and
  // without the lowest free MSHR, which an ownership allocation takes, for the same reason.
  reg [M-1:0] free_vec;
  reg [M-1:0] free_rest;  // without the lowest free MSHR
  reg pend_pick_found;
  reg [IW-1:0] pend_pick;
  reg pend_offer;
  reg pend_alloc;
  reg [LK_TID_W-1:0] pend_thread;
  reg second_found;
  reg [IW-1:0] second_pick;
  reg low_found;
  reg [IW-1:0] low_pick;
  reg high_found;
  reg [IW-1:0] high_pick;

  always @(*) begin
    free_vec = ~valid_q;
    pend_pick_found = 1'b0;
    pend_pick = {IW{1'b0}};
    for (entry = M - 1; entry >= 0; entry = entry - 1) begin
      if (free_vec[entry]) begin
        pend_pick_found = 1'b1;
        pend_pick = entry[IW-1:0];
      end
    end
    free_rest = free_vec;
    free_rest[pend_pick] = 1'b0;
    second_found = 1'b0;
    second_pick = {IW{1'b0}};
    for (entry = M - 1; entry >= 0; entry = entry - 1) begin
      if (free_rest[entry]) begin
        second_found = 1'b1;
        second_pick  = entry[IW-1:0];
      end
    end
    high_pick = {IW{1'b0}};
    for (entry = 0; entry < M; entry = entry + 1) begin
      if (free_vec[entry]) high_pick = entry[IW-1:0];
    end

    pend_thread = (pend_valid_q[0] && pend_valid_q[1]) ? !pend_rr_q : pend_valid_q[1];
    pend_offer = pend_pick_found && pend_valid_q[pend_thread];
    pend_alloc = pend_offer && count[pend_thread] < quota[pend_thread];
    low_found = pend_alloc ? second_found : pend_pick_found;
    low_pick = pend_alloc ? second_pick : pend_pick;
    high_found = low_found;
  end

  // STAGE 3 MISS OUTCOME
  // A line sits in at most one MSHR, so the match of each entry is ORed rather than chained, and
  // the quota checks are made for both outcomes of pipe 0 before that outcome is known.
  reg [M-1:0] mergeable;
  reg [P-1:0] line_match;
  reg [P-1:0] merge_found;
  reg [P*IW-1:0] merge_id;
  reg pipe0_new;  // pipe 0 takes a new MSHR this cycle
  reg [P-1:0] alloc_now;
  reg [IW:0] need;
  reg [P-1:0] over_quota;
  reg [P-1:0] over_quota_beside;  // with a new MSHR of the same thread in pipe 0
  reg over;

  always @(*) begin
    for (entry = 0; entry < M; entry = entry + 1) begin
      mergeable[entry] = valid_q[entry] &&
          (state_q[entry*ST_W+:ST_W] != ST_ACK || first_ack_q[entry]);
    end
    out_miss = {P{1'b0}};
    out_mshr = {P * IW{1'b0}};
    out_rpl_bank = {P{1'b0}};
    out_rpl_mshr = {P{1'b0}};
    pipe0_new = 1'b0;
    alloc_now = {P{1'b0}};
    over = 1'b0;
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      line_match[pipe] = 1'b0;
      merge_found[pipe] = 1'b0;
      merge_id[pipe*IW+:IW] = {IW{1'b0}};
      for (entry = 0; entry < M; entry = entry + 1) begin
        if (valid_q[entry] && line_q[entry*LW+:LW] == s3_line[pipe*LW+:LW]) begin
          line_match[pipe] = 1'b1;
          if (mergeable[entry]) begin
            merge_found[pipe] = 1'b1;
            merge_id[pipe*IW+:IW] = merge_id[pipe*IW+:IW] | entry[IW-1:0];
          end
        end
      end
      for (thread = 0; thread < T; thread = thread + 1) begin
        if (pend_valid_q[thread] && pend_line_q[thread*LW+:LW] == s3_line[pipe*LW+:LW])
          line_match[pipe] = 1'b1;
      end

      need = count[s3_thread[pipe*LK_TID_W+:LK_TID_W]] + 1'b1;
      // An offer at its quota counts too, as the load of that thread is refused anyway.
      if (pend_offer && pend_thread == s3_thread[pipe*LK_TID_W+:LK_TID_W]) need = need + 1'b1;
      over_quota[pipe] = need > quota[s3_thread[pipe*LK_TID_W+:LK_TID_W]];
      over_quota_beside[pipe] = need + 1'b1 > quota[s3_thread[pipe*LK_TID_W+:LK_TID_W]];
    end

    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (s3_valid[pipe] && !s3_hit[pipe]) begin
        if (merge_found[pipe]) begin
          out_miss[pipe] = 1'b1;
          out_mshr[pipe*IW+:IW] = merge_id[pipe*IW+:IW];
        end else if (line_match[pipe]) begin
          out_rpl_bank[pipe] = 1'b1;
        end else if (pipe == 1 && pipe0_new && s3_line[0+:LW] == s3_line[LW+:LW]) begin
          out_rpl_bank[pipe] = 1'b1;
        end else begin
          over = over_quota[pipe];
          if (pipe == 1 && pipe0_new && s3_thread[0+:LK_TID_W] == s3_thread[LK_TID_W+:LK_TID_W]) begin
            over = over_quota_beside[pipe];
          end
          if (over || (pipe == 0 && !low_found) || (pipe == 1 && !high_found) ||
              (pipe == 1 && pipe0_new && low_pick == high_pick)) begin
            out_rpl_mshr[pipe] = 1'b1;
          end else begin
            out_miss[pipe] = 1'b1;
            out_mshr[pipe*IW+:IW] = (pipe == 0) ? low_pick : high_pick;
            if (pipe == 0) pipe0_new = 1'b1;
            alloc_now[pipe] = ld_s3_alloc[pipe];
          end
        end
      end
    end
  end

  // WRITEBACK BLOCKS
  // A request waits while a writeback buffer holds its line, so that the L2 sees the PUTM first.
  // Every line an MSHR can hold after the edge is compared a cycle early and registered, to start
  // the request select from flops. A buffer that empties at that edge blocks a cycle more.
  localparam LINES = M + P + T;
  reg [LINES*LW-1:0] cand_line;  // the entries' lines, the stage 3 lines, the registers' lines
  reg [LINES-1:0] cand_blocked;
  reg [M-1:0] blocked_next;
  reg [M-1:0] blocked_q;

  always @(*) begin
    cand_line = {pend_line_q, s3_line, line_q};
    for (entry = 0; entry < LINES; entry = entry + 1) begin
      cand_blocked[entry] = wb_alloc_valid && wb_alloc_line == cand_line[entry*LW+:LW];
      for (wbuf = 0; wbuf < LK_WBUFS; wbuf = wbuf + 1) begin
        if (wb_busy_valid[wbuf] && wb_busy_line[wbuf*LW+:LW] == cand_line[entry*LW+:LW]) begin
          cand_blocked[entry] = 1'b1;
        end
      end
    end
    blocked_next = cand_blocked[M-1:0];
    if (pend_alloc) blocked_next[pend_pick] = cand_blocked[M+P+pend_thread];
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (alloc_now[pipe]) blocked_next[out_mshr[pipe*IW+:IW]] = cand_blocked[M+pipe];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocked_q <= {M{1'b0}};
    else blocked_q <= blocked_next;
  end

  // REQUEST AND GRANTACK SELECT
  always @(*) begin
    req_valid = 1'b0;
    req_id = {IW{1'b0}};
    req_opcode = LK_L2_GETS;
    req_line = {LW{1'b0}};
    ga_valid = 1'b0;
    ga_id = {IW{1'b0}};
    for (entry = M - 1; entry >= 0; entry = entry - 1) begin
      if (valid_q[entry] && state_q[entry*ST_W+:ST_W] == ST_REQ && !blocked_q[entry]) begin
        req_valid = 1'b1;
        req_id = entry[IW-1:0];
        req_opcode = kind_q[entry*LK_L2_REQ_W+:LK_L2_REQ_W];
        req_line = line_q[entry*LW+:LW];
      end
      if (valid_q[entry] && state_q[entry*ST_W+:ST_W] == ST_ACK && !ga_loaded_q[entry]) begin
        ga_valid = 1'b1;
        ga_id = entry[IW-1:0];
      end
    end
  end

  // PINS AND INSTALL CANDIDATES
  // A pending UPGRADE keeps its S way, and an installed line keeps its way until its GRANTACK
  // is taken, so no eviction falls between the grant and GRANTACK.
  always @(*) begin
    for (entry = 0; entry < M; entry = entry + 1) begin
      pin_valid[entry] = valid_q[entry] && (state_q[entry*ST_W+:ST_W] == ST_ACK ||
          (kind_q[entry*LK_L2_REQ_W+:LK_L2_REQ_W] == LK_L2_UPGRADE &&
          (state_q[entry*ST_W+:ST_W] == ST_REQ || state_q[entry*ST_W+:ST_W] == ST_WAIT)));
      pin_set[entry*LK_DC_SET_W+:LK_DC_SET_W] = set_q[entry*LK_DC_SET_W+:LK_DC_SET_W];
      pin_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] = way_q[entry*LK_DC_WAY_W+:LK_DC_WAY_W];
      filled[entry] = valid_q[entry] && state_q[entry*ST_W+:ST_W] == ST_FILLED;
    end
    for (thread = 0; thread < T; thread = thread + 1) begin
      pin_valid[M+thread] = pend_valid_q[thread] && pend_upgrade_q[thread];
      pin_set[(M+thread)*LK_DC_SET_W+:LK_DC_SET_W] = pend_set_q[thread*LK_DC_SET_W+:LK_DC_SET_W];
      pin_way[(M+thread)*LK_DC_WAY_W+:LK_DC_WAY_W] = pend_way_q[thread*LK_DC_WAY_W+:LK_DC_WAY_W];
    end
  end

  // OWNERSHIP DONE ON FREE
  wire ga_own = ga_own_q || (own_flag_valid && own_flag_id == ga_taken_id);
  wire ga_shared = ga_grant == LK_MESI_S;
  wire ga_free = ga_taken && !(ga_own && ga_shared);

  always @(*) begin
    own_done_valid = ga_free && ga_own;
    own_done_line  = ga_line_sel;
  end

  // ENTRY UPDATES

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {M{1'b0}};
      state_q <= {M * ST_W{1'b0}};
      own_q <= {M{1'b0}};
      own_alloc_q <= {M{1'b0}};
      beats_q <= {M * LK_REFILL_BEATS{1'b0}};
      first_ack_q <= {M{1'b0}};
      ga_loaded_q <= {M{1'b0}};
      pend_valid_q <= {T{1'b0}};
      pend_rr_q <= 1'b0;
      mshr_free <= {T{1'b0}};
      fill_done_valid <= 1'b0;
      fill_done_mshr <= {IW{1'b0}};
    end else begin
      first_ack_q <= {M{1'b0}};
      mshr_free <= {T{1'b0}};
      fill_done_valid <= inst_done_valid;
      fill_done_mshr <= inst_done_id;

      // pending ownership allocation
      if (pend_alloc) begin
        valid_q[pend_pick] <= 1'b1;
        state_q[pend_pick*ST_W+:ST_W] <= ST_REQ;
        thread_q[pend_pick] <= pend_thread;
        line_q[pend_pick*LW+:LW] <= pend_line_q[pend_thread*LW+:LW];
        kind_q[pend_pick*LK_L2_REQ_W+:LK_L2_REQ_W] <=
            pend_upgrade_q[pend_thread] ? LK_L2_UPGRADE : LK_L2_GETM;
        own_q[pend_pick] <= 1'b1;
        own_alloc_q[pend_pick] <= 1'b1;
        set_q[pend_pick*LK_DC_SET_W+:LK_DC_SET_W] <=
            pend_set_q[pend_thread*LK_DC_SET_W+:LK_DC_SET_W];
        way_q[pend_pick*LK_DC_WAY_W+:LK_DC_WAY_W] <=
            pend_way_q[pend_thread*LK_DC_WAY_W+:LK_DC_WAY_W];
        beats_q[pend_pick*LK_REFILL_BEATS+:LK_REFILL_BEATS] <= {LK_REFILL_BEATS{1'b0}};
        ga_loaded_q[pend_pick] <= 1'b0;
        pend_valid_q[pend_thread] <= 1'b0;
      end
      if (|pend_valid_q) pend_rr_q <= pend_thread;
      if (own_alloc_valid) begin
        pend_valid_q[own_alloc_thread] <= 1'b1;
        pend_line_q[own_alloc_thread*LW+:LW] <= own_alloc_line;
        pend_upgrade_q[own_alloc_thread] <= own_alloc_upgrade;
        pend_set_q[own_alloc_thread*LK_DC_SET_W+:LK_DC_SET_W] <= own_alloc_set;
        pend_way_q[own_alloc_thread*LK_DC_WAY_W+:LK_DC_WAY_W] <= own_alloc_way;
      end

      // load allocations
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (alloc_now[pipe]) begin
          valid_q[out_mshr[pipe*IW+:IW]] <= 1'b1;
          state_q[out_mshr[pipe*IW+:IW]*ST_W+:ST_W] <= ST_REQ;
          thread_q[out_mshr[pipe*IW+:IW]] <= s3_thread[pipe*LK_TID_W+:LK_TID_W];
          line_q[out_mshr[pipe*IW+:IW]*LW+:LW] <= s3_line[pipe*LW+:LW];
          kind_q[out_mshr[pipe*IW+:IW]*LK_L2_REQ_W+:LK_L2_REQ_W] <= LK_L2_GETS;
          own_q[out_mshr[pipe*IW+:IW]] <= 1'b0;
          own_alloc_q[out_mshr[pipe*IW+:IW]] <= 1'b0;
          beats_q[out_mshr[pipe*IW+:IW]*LK_REFILL_BEATS+:LK_REFILL_BEATS] <= {LK_REFILL_BEATS{1'b0}};
          ga_loaded_q[out_mshr[pipe*IW+:IW]] <= 1'b0;
        end
      end

      // ownership flag on a live MSHR
      if (own_flag_valid) own_q[own_flag_id] <= 1'b1;

      // request sent
      if (req_load) state_q[req_id*ST_W+:ST_W] <= ST_WAIT;

      // responses
      if (rsp_valid && rsp_mshr && rsp_opcode == LK_L2_DATA) begin
        data_q[(rsp_entry*LK_REFILL_BEATS+rsp_beat)*LK_REFILL_W+:LK_REFILL_W] <= rsp_data;
        beats_q[rsp_entry*LK_REFILL_BEATS+rsp_beat] <= 1'b1;
        grant_q[rsp_entry*LK_MESI_W+:LK_MESI_W] <= rsp_grant;
        if (rsp_beats != {LK_REFILL_BEATS{1'b0}}) begin
          state_q[rsp_entry*ST_W+:ST_W] <= ST_FILLED;
        end
      end
      if (rsp_valid && rsp_mshr && rsp_opcode == LK_L2_UPGRADEACK) begin
        grant_q[rsp_entry*LK_MESI_W+:LK_MESI_W] <= LK_MESI_M;
        state_q[rsp_entry*ST_W+:ST_W] <= ST_ACK;
      end

      // install
      if (inst_start_valid) state_q[inst_start_id*ST_W+:ST_W] <= ST_INSTALL;
      if (inst_done_valid) begin
        state_q[inst_done_id*ST_W+:ST_W] <= ST_ACK;
        first_ack_q[inst_done_id] <= 1'b1;
        set_q[inst_done_id*LK_DC_SET_W+:LK_DC_SET_W] <= inst_done_set;
        way_q[inst_done_id*LK_DC_WAY_W+:LK_DC_WAY_W] <= inst_done_way;
      end

      // GRANTACK
      if (ga_load) ga_loaded_q[ga_id] <= 1'b1;
      if (ga_taken) begin
        if (ga_free) begin
          valid_q[ga_taken_id] <= 1'b0;
          mshr_free[ga_thread] <= 1'b1;
        end else begin
          state_q[ga_taken_id*ST_W+:ST_W] <= ST_REQ;
          kind_q[ga_taken_id*LK_L2_REQ_W+:LK_L2_REQ_W] <= LK_L2_UPGRADE;
          beats_q[ga_taken_id*LK_REFILL_BEATS+:LK_REFILL_BEATS] <= {LK_REFILL_BEATS{1'b0}};
          ga_loaded_q[ga_taken_id] <= 1'b0;
          own_q[ga_taken_id] <= 1'b1;
        end
      end
    end
  end

  // UPGRADE GRANT
  always @(*) begin
    upg_we  = rsp_valid && rsp_mshr && rsp_opcode == LK_L2_UPGRADEACK;
    upg_set = rsp_set;
    upg_way = rsp_way;
  end

endmodule
