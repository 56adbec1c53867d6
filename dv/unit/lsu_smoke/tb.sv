// Directed bring-up test of lk_lsu at its ports with a simple L2 and bare translation.
`define LSU_ERROR(args) \
  begin \
    error_count++; \
    $error args; \
  end

module tb;

  `include "lk_defs.vh"
  `include "lk_regmap.vh"

  localparam int LQ_ENTRIES = 72;
  localparam int SQ_ENTRIES = 56;
  localparam int FLT_COUNTERS = 512;
  localparam int IW = $clog2(LQ_ENTRIES);
  localparam int JW = $clog2(SQ_ENTRIES);
  localparam int LW = LK_LINE_W;
  localparam int WB_TIMEOUT = 2000;
  localparam int WATCHDOG = 200000;

  int error_count = 0;
  int cycle = 0;
  int l2_latency = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [3:0] alloc_valid;
  logic [3:0] alloc_thread;
  logic [11:0] alloc_kind;
  logic [15:0] alloc_amo_op;
  logic [3:0] alloc_aq;
  logic [3:0] alloc_rl;
  logic [31:0] alloc_rob;
  logic [4*LK_PC_W-1:0] alloc_pc;
  wire [1:0] alloc_ready;
  wire [4*IW-1:0] alloc_lq;
  wire [4*JW-1:0] alloc_sq;
  wire [3:0] pred_valid;
  wire [4*JW-1:0] pred_sq;
  logic [1:0] ld_valid;
  logic [1:0] ld_thread;
  logic [2*IW-1:0] ld_lq;
  logic [127:0] ld_base;
  logic [23:0] ld_offset;
  logic [3:0] ld_size;
  logic [1:0] ld_signed;
  wire [3:0] ld_ready;
  logic sta_valid;
  logic sta_thread;
  logic [JW-1:0] sta_sq;
  logic [63:0] sta_base;
  logic [11:0] sta_offset;
  logic [1:0] sta_size;
  wire [1:0] sta_ready;
  logic std_valid;
  logic std_thread;
  logic [JW-1:0] std_sq;
  logic [63:0] std_data;
  wire [1:0] std_ready;
  wire [1:0] wb_valid;
  wire [1:0] wb_thread;
  wire [2*IW-1:0] wb_lq;
  wire [15:0] wb_rob;
  wire [127:0] wb_data;
  wire [5:0] wb_outcome;
  wire [2*JW-1:0] wb_fwd_sq;
  wire [5:0] wb_reason;
  wire [9:0] wb_cause;
  wire [127:0] wb_tval;
  wire stc_valid;
  wire stc_thread;
  wire [JW-1:0] stc_sq;
  wire [7:0] stc_rob;
  wire stc_except;
  wire [4:0] stc_cause;
  wire [63:0] stc_tval;
  wire ord_valid;
  wire ord_thread;
  wire [7:0] ord_rob;
  wire [63:0] ord_data;
  logic [3:0] cmt_valid;
  logic [3:0] cmt_thread;
  logic [31:0] cmt_rob;
  logic [11:0] cmt_kind;
  logic flush_valid;
  logic flush_thread;
  logic [7:0] flush_rob;
  wire viol_valid;
  wire viol_thread;
  wire [7:0] viol_rob;
  wire [LK_PC_W-1:0] viol_pc;
  logic [127:0] xlat_satp;
  logic [3:0] xlat_priv;
  logic [1:0] xlat_sum;
  logic [1:0] xlat_mxr;
  logic sfence_valid;
  logic sfence_thread;
  logic sfence_va_valid;
  logic [47:0] sfence_va;
  logic sfence_asid_valid;
  logic [15:0] sfence_asid;
  wire ptw_req_valid;
  logic ptw_req_ready;
  wire ptw_req_thread;
  wire [35:0] ptw_req_vpn;
  wire [63:0] ptw_req_satp;
  logic ptw_rsp_valid;
  logic ptw_rsp_thread;
  logic [63:0] ptw_rsp_pte;
  logic [1:0] ptw_rsp_level;
  logic [1:0] ptw_rsp_fault;
  wire l2_req_valid;
  logic l2_req_ready;
  wire [1:0] l2_req_opcode;
  wire [3:0] l2_req_id;
  wire [LW-1:0] l2_req_line;
  wire l2_req_beat;
  wire [255:0] l2_req_data;
  logic l2_rsp_valid;
  logic [1:0] l2_rsp_opcode;
  logic [3:0] l2_rsp_id;
  logic [1:0] l2_rsp_grant;
  logic l2_rsp_beat;
  logic [255:0] l2_rsp_data;
  logic snp_valid;
  wire snp_ready;
  logic snp_opcode;
  logic [LW-1:0] snp_line;
  wire snp_rsp_valid;
  logic snp_rsp_ready;
  wire [1:0] snp_rsp_opcode;
  wire [3:0] snp_rsp_id;
  wire snp_rsp_beat;
  wire [255:0] snp_rsp_data;
  logic reg_valid;
  logic reg_write;
  logic [11:0] reg_addr;
  logic [31:0] reg_wdata;
  wire [31:0] reg_rdata;

  lk_lsu #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .*
  );

  // MEMORY PATTERN
  // Every byte the L2 has not been told otherwise holds a fixed function of its address.
  bit [7:0] l2_bytes[bit [39:0]];

  function automatic bit [7:0] pattern_byte(bit [39:0] pa);
    return (pa[7:0] * 8'd29) ^ (pa[15:8] * 8'd7) ^ pa[23:16] ^ 8'h3c;
  endfunction

  function automatic bit [7:0] l2_byte(bit [39:0] pa);
    if (l2_bytes.exists(pa)) return l2_bytes[pa];
    return pattern_byte(pa);
  endfunction

  function automatic bit [255:0] l2_beat(bit [LW-1:0] line, bit beat);
    bit [255:0] value;
    for (int i = 0; i < 32; i++) value[8*i+:8] = l2_byte({line, 6'd0} + beat * 32 + i);
    return value;
  endfunction

  // EXPECTED MEMORY
  // The value a load should see: the pattern, overwritten by stores the test wrote.
  bit [7:0] expect_bytes[bit [39:0]];

  function automatic bit [7:0] expect_byte(bit [39:0] pa);
    if (expect_bytes.exists(pa)) return expect_bytes[pa];
    return pattern_byte(pa);
  endfunction

  function automatic bit [63:0] expect_load(bit [39:0] pa, int size, bit signed_load);
    bit [63:0] value = 0;
    int bytes = 1 << size;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = expect_byte(pa + i);
    if (signed_load && bytes < 8 && value[8*bytes-1]) value = value | ({64{1'b1}} << (8 * bytes));
    return value;
  endfunction

  // L2 RESPONDER
  // Grants E for GETS and M for GETM after a fixed latency, two beats per DATA.
  typedef struct {
    int due;
    bit [1:0] opcode;
    bit [3:0] id;
    bit [1:0] grant;
    bit beat;
    bit [255:0] data;
  } l2_beat_t;

  l2_beat_t l2_pending[$];
  bit l2_open[16];
  bit l2_ack_wait[16];
  bit [LW-1:0] putm_line;
  int getm_count = 0;
  int gets_count = 0;
  bit [LW-1:0] getm_lines[$];

  always @(posedge clk) begin
    if (rst_n && l2_req_valid && l2_req_ready) begin
      l2_beat_t rsp;
      rsp.due = cycle + l2_latency;
      rsp.id = l2_req_id;
      rsp.grant = LK_MESI_I;
      rsp.data = 0;
      rsp.beat = 0;
      case (l2_req_opcode)
        LK_L2_GETS, LK_L2_GETM: begin
          if (l2_open[l2_req_id]) `LSU_ERROR(("L2 request on open id %0d", l2_req_id))
          l2_open[l2_req_id] = 1'b1;
          if (l2_req_opcode == LK_L2_GETM) begin
            getm_count++;
            getm_lines.push_back(l2_req_line);
          end else begin
            gets_count++;
          end
          rsp.opcode = LK_L2_DATA;
          rsp.grant  = (l2_req_opcode == LK_L2_GETM) ? LK_MESI_M : LK_MESI_E;
          for (int beat = 0; beat < 2; beat++) begin
            rsp.beat = beat[0];
            rsp.data = l2_beat(l2_req_line, beat[0]);
            rsp.due  = cycle + l2_latency + beat;
            l2_pending.push_back(rsp);
          end
        end
        LK_L2_UPGRADE: begin
          l2_open[l2_req_id] = 1'b1;
          rsp.opcode = LK_L2_UPGRADEACK;
          l2_pending.push_back(rsp);
        end
        default: begin
          for (int i = 0; i < 32; i++)
            l2_bytes[{l2_req_line, 6'd0}+l2_req_beat*32+i] = l2_req_data[8*i+:8];
          if (l2_req_beat) begin
            rsp.opcode = LK_L2_PUTACK;
            l2_pending.push_back(rsp);
          end
        end
      endcase
    end

    if (rst_n && snp_rsp_valid && snp_rsp_ready) begin
      if (snp_rsp_opcode != LK_SNPRSP_GRANTACK)
        `LSU_ERROR(("snoop response %0d without a snoop", snp_rsp_opcode))
      else if (!l2_ack_wait[snp_rsp_id])
        `LSU_ERROR(("GRANTACK for id %0d without a grant", snp_rsp_id))
      else begin
        l2_ack_wait[snp_rsp_id] = 1'b0;
        l2_open[snp_rsp_id] = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    l2_rsp_valid = 1'b0;
    if (rst_n && l2_pending.size() > 0 && l2_pending[0].due <= cycle) begin
      l2_beat_t rsp;
      rsp = l2_pending.pop_front();
      l2_rsp_valid = 1'b1;
      l2_rsp_opcode = rsp.opcode;
      l2_rsp_id = rsp.id;
      l2_rsp_grant = rsp.grant;
      l2_rsp_beat = rsp.beat;
      l2_rsp_data = rsp.data;
      if ((rsp.opcode == LK_L2_DATA && rsp.beat) || rsp.opcode == LK_L2_UPGRADEACK)
        l2_ack_wait[rsp.id] = 1'b1;
    end
  end

  // PORT MONITORS
  typedef struct {
    int cycle;
    int pipe;
    bit thread;
    bit [IW-1:0] lq;
    bit [7:0] rob;
    bit [2:0] outcome;
    bit [2:0] reason;
    bit [JW-1:0] fwd_sq;
    bit [63:0] data;
  } wb_t;

  wb_t wb_seen[$];
  int final_loads[2] = '{0, 0};
  int miss_replays[2] = '{0, 0};
  int stc_cycle[bit [JW:0]];
  bit stc_except_seen[bit [JW:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (wb_valid[pipe]) begin
          wb_t wb;
          wb.cycle = cycle;
          wb.pipe = pipe;
          wb.thread = wb_thread[pipe];
          wb.lq = wb_lq[pipe*IW+:IW];
          wb.rob = wb_rob[pipe*8+:8];
          wb.outcome = wb_outcome[pipe*3+:3];
          wb.reason = wb_reason[pipe*3+:3];
          wb.fwd_sq = wb_fwd_sq[pipe*JW+:JW];
          wb.data = wb_data[pipe*64+:64];
          wb_seen.push_back(wb);
          if (wb.outcome <= LK_OUT_FWD_SB) final_loads[wb.thread]++;
          if (wb.outcome == LK_OUT_REPLAY && wb.reason == LK_RPL_MISS) miss_replays[wb.thread]++;
        end
      end
      if (stc_valid) begin
        stc_cycle[{stc_thread, stc_sq}] = cycle;
        stc_except_seen[{stc_thread, stc_sq}] = stc_except;
      end
      if (ptw_req_valid) `LSU_ERROR(("walk requested under bare translation"))
      if (viol_valid) `LSU_ERROR(("violation reported with no racing store"))
      if (ord_valid) `LSU_ERROR(("ordered completion with no ordered op"))
    end
  end

  // CORE SIDE
  bit [7:0] next_rob[2] = '{8'h10, 8'h80};
  bit [7:0] lq_rob[2][bit [IW-1:0]];

  task automatic idle_inputs();
    alloc_valid = 0;
    alloc_thread = 0;
    alloc_kind = 0;
    alloc_amo_op = 0;
    alloc_aq = 0;
    alloc_rl = 0;
    alloc_rob = 0;
    alloc_pc = 0;
    ld_valid = 0;
    ld_thread = 0;
    ld_lq = 0;
    ld_base = 0;
    ld_offset = 0;
    ld_size = 0;
    ld_signed = 0;
    sta_valid = 0;
    sta_thread = 0;
    sta_sq = 0;
    sta_base = 0;
    sta_offset = 0;
    sta_size = 0;
    std_valid = 0;
    std_thread = 0;
    std_sq = 0;
    std_data = 0;
    cmt_valid = 0;
    cmt_thread = 0;
    cmt_rob = 0;
    cmt_kind = 0;
    flush_valid = 0;
    flush_thread = 0;
    flush_rob = 0;
    xlat_satp = 0;
    xlat_priv = {LK_PRIV_S, LK_PRIV_M};
    xlat_sum = 0;
    xlat_mxr = 0;
    sfence_valid = 0;
    sfence_thread = 0;
    sfence_va_valid = 0;
    sfence_va = 0;
    sfence_asid_valid = 0;
    sfence_asid = 0;
    ptw_req_ready = 1;
    ptw_rsp_valid = 0;
    ptw_rsp_thread = 0;
    ptw_rsp_pte = 0;
    ptw_rsp_level = 0;
    ptw_rsp_fault = 0;
    l2_req_ready = 1;
    l2_rsp_valid = 0;
    l2_rsp_opcode = 0;
    l2_rsp_id = 0;
    l2_rsp_grant = 0;
    l2_rsp_beat = 0;
    l2_rsp_data = 0;
    snp_valid = 0;
    snp_opcode = 0;
    snp_line = 0;
    snp_rsp_ready = 1;
    reg_valid = 0;
    reg_write = 0;
    reg_addr = 0;
    reg_wdata = 0;
  endtask

  // Allocates one op on lane 0 and returns its queue entry and ROB id.
  task automatic alloc_op(input bit thread, input bit [2:0] kind, output int index,
                          output bit [7:0] rob);
    int waited = 0;
    @(negedge clk);
    while (!alloc_ready[thread]) begin
      if (++waited > WB_TIMEOUT) `LSU_ERROR(("alloc_ready of thread %0d stays low", thread))
      @(negedge clk);
    end
    rob = next_rob[thread];
    next_rob[thread]++;
    alloc_valid = 4'b0001;
    alloc_thread = {3'b0, thread};
    alloc_kind = {9'b0, kind};
    alloc_rob = {24'b0, rob};
    alloc_pc = {{(3 * LK_PC_W) {1'b0}}, 40'h0, rob};
    @(posedge clk);
    index = (kind == LK_KIND_LOAD) ? int'(alloc_lq[IW-1:0]) : int'(alloc_sq[JW-1:0]);
    if (kind == LK_KIND_LOAD) lq_rob[thread][index[IW-1:0]] = rob;
    @(negedge clk);
    alloc_valid = 0;
  endtask

  // Issues a load and returns the cycle of its transfer.
  task automatic issue_load(input int pipe, input bit thread, input int lq, input bit [63:0] va,
                            input int size, input bit signed_load, output int accept);
    int waited = 0;
    @(negedge clk);
    while (!ld_ready[pipe*2+thread]) begin
      if (++waited > WB_TIMEOUT)
        `LSU_ERROR(("ld_ready of pipe %0d thread %0d stays low", pipe, thread))
      @(negedge clk);
    end
    ld_valid[pipe] = 1'b1;
    ld_thread[pipe] = thread;
    ld_lq[pipe*IW+:IW] = lq[IW-1:0];
    ld_base[pipe*64+:64] = va - 64'd4;
    ld_offset[pipe*12+:12] = 12'd4;
    ld_size[pipe*2+:2] = size[1:0];
    ld_signed[pipe] = signed_load;
    accept = cycle;
    @(negedge clk);
    ld_valid[pipe] = 1'b0;
  endtask

  // Finds the writeback of a load in one cycle, or its next one from a cycle on.
  function automatic int find_wb(bit thread, int lq, int from_cycle, int exact_cycle);
    for (int i = 0; i < wb_seen.size(); i++) begin
      if (wb_seen[i].thread == thread && wb_seen[i].lq == lq[IW-1:0] &&
          (exact_cycle >= 0 ? wb_seen[i].cycle == exact_cycle : wb_seen[i].cycle >= from_cycle))
        return i;
    end
    return -1;
  endfunction

  // Waits for the final writeback of a load after a cycle and returns it.
  task automatic wait_final(input bit thread, input int lq, input int from_cycle, output wb_t wb);
    int start = cycle;
    int found;
    forever begin
      @(negedge clk);
      found = -1;
      for (int i = 0; i < wb_seen.size(); i++)
        if (wb_seen[i].thread == thread && wb_seen[i].lq == lq[IW-1:0] &&
            wb_seen[i].cycle >= from_cycle && wb_seen[i].outcome != LK_OUT_REPLAY)
          found = i;
      if (found >= 0) begin
        wb = wb_seen[found];
        return;
      end
      if (cycle - start > WB_TIMEOUT) begin
        `LSU_ERROR(("no final writeback for thread %0d LQ %0d", thread, lq))
        wb.outcome = LK_OUT_EXCEPT;
        return;
      end
    end
  endtask

  task automatic check_data(string what, wb_t wb, bit [2:0] outcome, bit [63:0] data);
    if (wb.outcome != outcome)
      `LSU_ERROR(("%s: outcome %0d (reason %0d), expected %0d", what, wb.outcome, wb.reason,
                  outcome))
    else if (wb.data != data)
      `LSU_ERROR(("%s: data %h, expected %h", what, wb.data, data))
    if (wb.rob != lq_rob[wb.thread][wb.lq])
      `LSU_ERROR(("%s: ROB id %h, expected %h", what, wb.rob, lq_rob[wb.thread][wb.lq]))
  endtask

  task automatic commit_op(input bit thread, input bit [7:0] rob, input bit [2:0] kind);
    @(negedge clk);
    cmt_valid = 4'b0001;
    cmt_thread = {3'b0, thread};
    cmt_rob = {24'b0, rob};
    cmt_kind = {9'b0, kind};
    @(negedge clk);
    cmt_valid = 0;
  endtask

  // A whole load: alloc, issue, final writeback checked against the expected memory, commit.
  // With check_first set the first writeback must come in c+3 (c+4 split) with this outcome.
  task automatic run_load(string what, int pipe, bit thread, bit [63:0] va, int size,
                          bit signed_load, bit [2:0] first_outcome, bit [2:0] first_reason,
                          bit check_first, bit [2:0] outcome, output wb_t wb);
    bit [7:0] rob;
    run_load_uncommitted(what, pipe, thread, va, size, signed_load, first_outcome, first_reason,
                         check_first, outcome, wb, rob);
    commit_op(thread, rob, LK_KIND_LOAD);
  endtask

  // The same without the commit, for a load younger than an op that commits later.
  task automatic run_load_uncommitted(string what, int pipe, bit thread, bit [63:0] va, int size,
                                      bit signed_load, bit [2:0] first_outcome,
                                      bit [2:0] first_reason, bit check_first, bit [2:0] outcome,
                                      output wb_t wb, output bit [7:0] rob);
    int lq;
    int accept;
    int index;
    int split;
    alloc_op(thread, LK_KIND_LOAD, lq, rob);
    issue_load(pipe, thread, lq, va, size, signed_load, accept);
    split = (va[2:0] + (1 << size)) > 8;
    repeat (6) @(negedge clk);
    index = find_wb(thread, lq, 0, accept + 3 + split);
    if (index < 0 || wb_seen[index].pipe != pipe) begin
      `LSU_ERROR(("%s: no writeback on pipe %0d in cycle %0d", what, pipe, accept + 3 + split))
    end else if (check_first) begin
      if (wb_seen[index].outcome != first_outcome ||
          (first_outcome == LK_OUT_REPLAY && wb_seen[index].reason != first_reason))
        `LSU_ERROR(("%s: first writeback outcome %0d reason %0d, expected %0d reason %0d", what,
                    wb_seen[index].outcome, wb_seen[index].reason, first_outcome, first_reason))
    end
    wait_final(thread, lq, accept, wb);
    check_data(what, wb, outcome, expect_load(va[39:0], size, signed_load));
  endtask

  // Store address and data, checked store complete.
  task automatic store_address_data(bit thread, int sq, bit [63:0] va, int size, bit [63:0] data);
    int accept;
    int waited = 0;
    @(negedge clk);
    while (!sta_ready[thread]) begin
      if (++waited > WB_TIMEOUT) `LSU_ERROR(("sta_ready of thread %0d stays low", thread))
      @(negedge clk);
    end
    sta_valid = 1'b1;
    sta_thread = thread;
    sta_sq = sq[JW-1:0];
    sta_base = va + 64'd16;
    sta_offset = -12'sd16;
    sta_size = size[1:0];
    accept = cycle;
    @(negedge clk);
    sta_valid = 1'b0;
    waited = 0;
    while (!std_ready[thread]) begin
      if (++waited > WB_TIMEOUT) `LSU_ERROR(("std_ready of thread %0d stays low", thread))
      @(negedge clk);
    end
    std_valid = 1'b1;
    std_thread = thread;
    std_sq = sq[JW-1:0];
    std_data = data;
    @(negedge clk);
    std_valid = 1'b0;
    repeat (6) @(negedge clk);
    if (!stc_cycle.exists({thread, sq[JW-1:0]}))
      `LSU_ERROR(("no store complete for thread %0d SQ %0d", thread, sq))
    else if (stc_cycle[{thread, sq[JW-1:0]}] != accept + 4)
      `LSU_ERROR(("store complete in cycle %0d, expected %0d", stc_cycle[{thread, sq[JW-1:0]}],
                  accept + 4))
    else if (stc_except_seen[{thread, sq[JW-1:0]}])
      `LSU_ERROR(("store complete with an exception"))
    stc_cycle.delete({thread, sq[JW-1:0]});
    for (int i = 0; i < (1 << size); i++) expect_bytes[va[39:0]+i] = data[8*i+:8];
  endtask

  task automatic wait_drain(bit thread, bit [7:0] rob);
    int start = cycle;
    forever begin
      @(posedge clk);
      if (dut.sb_drain_valid && dut.sb_drain_thread == thread && dut.sb_drain_rob == rob) return;
      if (cycle - start > WB_TIMEOUT) begin
        `LSU_ERROR(("store ROB %h of thread %0d never drained", rob, thread))
        return;
      end
    end
  endtask

  task automatic read_reg(bit [11:0] addr, output bit [31:0] value);
    @(negedge clk);
    reg_valid = 1'b1;
    reg_write = 1'b0;
    reg_addr  = addr;
    @(negedge clk);
    reg_valid = 1'b0;
    value = reg_rdata;
  endtask

  // RESET
  task automatic reset_and_check();
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // E1, E2 and E3 are the next three rising edges; the readies are checked after E3.
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (alloc_ready !== 2'b11) `LSU_ERROR(("alloc_ready %b after reset", alloc_ready))
    if (ld_ready !== 4'hf) `LSU_ERROR(("ld_ready %b after reset", ld_ready))
    if (sta_ready !== 2'b11) `LSU_ERROR(("sta_ready %b after reset", sta_ready))
    if (std_ready !== 2'b11) `LSU_ERROR(("std_ready %b after reset", std_ready))
    if (snp_ready !== 1'b1) `LSU_ERROR(("snp_ready %b after reset", snp_ready))
  endtask

  // CASES
  task automatic miss_then_hit();
    wb_t wb;
    for (int thread = 0; thread < 2; thread++) begin
      for (int pipe = 0; pipe < 2; pipe++) begin
        bit [63:0] base = 64'h0010_0000 + (thread * 2 + pipe) * 64'h1000 + 64'h40;
        run_load($sformatf("miss t%0d p%0d", thread, pipe), pipe, thread[0], base + 8, 3, 1'b0,
                 LK_OUT_REPLAY, LK_RPL_MISS, 1'b1, LK_OUT_HIT, wb);
        run_load($sformatf("hit t%0d p%0d", thread, pipe), pipe, thread[0], base + 22, 1, 1'b1,
                 LK_OUT_HIT, 0, 1'b1, LK_OUT_HIT, wb);
        run_load($sformatf("hit byte t%0d p%0d", thread, pipe), pipe, thread[0], base + 63, 0,
                 1'b1, LK_OUT_HIT, 0, 1'b1, LK_OUT_HIT, wb);
      end
    end
  endtask

  task automatic store_drain_then_load();
    wb_t wb;
    int sq;
    bit [7:0] rob;
    bit [63:0] va = 64'h0020_0088;
    int getm_before = getm_count;
    alloc_op(1'b0, LK_KIND_STORE, sq, rob);
    store_address_data(1'b0, sq, va, 3, 64'hfedc_ba98_7654_3210);
    commit_op(1'b0, rob, LK_KIND_STORE);
    wait_drain(1'b0, rob);
    if (getm_count != getm_before + 1) `LSU_ERROR(("drain sent %0d GETM", getm_count - getm_before))
    else if (getm_lines[$] != va[39:6]) `LSU_ERROR(("GETM for line %h", getm_lines[$]))
    repeat (2) @(negedge clk);
    run_load("drained store, own thread", 0, 1'b0, va, 3, 1'b0, LK_OUT_HIT, 0, 1'b1, LK_OUT_HIT,
             wb);
    run_load("drained store, other thread", 1, 1'b1, va + 4, 2, 1'b1, LK_OUT_HIT, 0, 1'b1,
             LK_OUT_HIT, wb);
    run_load("byte beside the drained store", 1, 1'b0, va - 8, 3, 1'b0, LK_OUT_HIT, 0, 1'b1,
             LK_OUT_HIT, wb);

    // Sub-word store into the now owned line, drained as a read-modify-write
    alloc_op(1'b0, LK_KIND_STORE, sq, rob);
    store_address_data(1'b0, sq, va + 3, 1, 64'h0000_0000_0000_a55a);
    commit_op(1'b0, rob, LK_KIND_STORE);
    wait_drain(1'b0, rob);
    repeat (2) @(negedge clk);
    run_load("sub-word drain", 0, 1'b0, va, 3, 1'b0, LK_OUT_HIT, 0, 1'b1, LK_OUT_HIT, wb);
  endtask

  task automatic forward_from_sq();
    wb_t wb;
    int sq;
    bit [7:0] rob;
    bit [63:0] va = 64'h0030_0110;
    bit [7:0] load_rob[2];
    alloc_op(1'b1, LK_KIND_STORE, sq, rob);
    store_address_data(1'b1, sq, va, 2, 64'h1122_3344_8899_aabb);
    for (int pipe = 0; pipe < 2; pipe++) begin
      run_load_uncommitted($sformatf("forward p%0d", pipe), pipe, 1'b1, va + pipe, 1 - pipe, 1'b0,
                           LK_OUT_FWD_SQ, 0, 1'b1, LK_OUT_FWD_SQ, wb, load_rob[pipe]);
      if (wb.fwd_sq != sq[JW-1:0])
        `LSU_ERROR(("forward p%0d: wb_fwd_sq %0d, expected %0d", pipe, wb.fwd_sq, sq))
    end
    commit_op(1'b1, rob, LK_KIND_STORE);
    for (int pipe = 0; pipe < 2; pipe++) commit_op(1'b1, load_rob[pipe], LK_KIND_LOAD);
    wait_drain(1'b1, rob);
  endtask

  // Two loads in one cycle, pipe 0 thread 0 and pipe 1 thread 1, to lines already present.
  task automatic load_pair(string what, bit [63:0] va0, bit [63:0] va1, bit [2:0] outcome1,
                           bit [2:0] reason1);
    int lq[2];
    bit [7:0] rob[2];
    bit [63:0] va[2];
    int accept;
    int index;
    int waited = 0;
    wb_t wb;
    va[0] = va0;
    va[1] = va1;
    for (int pipe = 0; pipe < 2; pipe++) alloc_op(pipe[0], LK_KIND_LOAD, lq[pipe], rob[pipe]);
    @(negedge clk);
    while (!ld_ready[0] || !ld_ready[3]) begin
      if (++waited > WB_TIMEOUT) `LSU_ERROR(("%s: ld_ready stays low", what))
      @(negedge clk);
    end
    for (int pipe = 0; pipe < 2; pipe++) begin
      ld_valid[pipe] = 1'b1;
      ld_thread[pipe] = pipe[0];
      ld_lq[pipe*IW+:IW] = lq[pipe][IW-1:0];
      ld_base[pipe*64+:64] = va[pipe];
      ld_offset[pipe*12+:12] = 12'd0;
      ld_size[pipe*2+:2] = LK_SIZE_DOUBLE;
      ld_signed[pipe] = 1'b0;
    end
    accept = cycle;
    @(negedge clk);
    ld_valid = 2'b00;
    repeat (5) @(negedge clk);
    for (int pipe = 0; pipe < 2; pipe++) begin
      index = find_wb(pipe[0], lq[pipe], 0, accept + 3);
      if (index < 0 || wb_seen[index].pipe != pipe)
        `LSU_ERROR(("%s: no writeback on pipe %0d in cycle %0d", what, pipe, accept + 3))
      else if (wb_seen[index].outcome != (pipe == 0 ? LK_OUT_HIT : outcome1) ||
               (pipe == 1 && outcome1 == LK_OUT_REPLAY && wb_seen[index].reason != reason1))
        `LSU_ERROR(("%s: pipe %0d outcome %0d reason %0d", what, pipe, wb_seen[index].outcome,
                    wb_seen[index].reason))
      wait_final(pipe[0], lq[pipe], accept, wb);
      check_data($sformatf("%s, pipe %0d", what, pipe), wb, LK_OUT_HIT, expect_load(va[pipe][39:0],
                 3, 1'b0));
      commit_op(pipe[0], rob[pipe], LK_KIND_LOAD);
    end
  endtask

  task automatic bank_conflicts();
    load_pair("same bank, other row", 64'h0010_0048, 64'h0010_1048, LK_OUT_REPLAY, LK_RPL_BANK);
    load_pair("same doubleword", 64'h0010_2048, 64'h0010_2048, LK_OUT_HIT, 0);
    load_pair("other banks", 64'h0010_3050, 64'h0010_0058, LK_OUT_HIT, 0);
  endtask

  // A load behind a store without data, and behind a store covering only part of it.
  task automatic store_waits();
    wb_t wb;
    int sq;
    int lq;
    int accept;
    int index;
    bit [7:0] store_rob;
    bit [7:0] load_rob;
    bit [63:0] va = 64'h0010_0060;

    // Store data missing: STDATA until the std, then forwarded
    alloc_op(1'b0, LK_KIND_STORE, sq, store_rob);
    alloc_op(1'b0, LK_KIND_LOAD, lq, load_rob);
    @(negedge clk);
    sta_valid = 1'b1;
    sta_thread = 1'b0;
    sta_sq = sq[JW-1:0];
    sta_base = va;
    sta_offset = 12'd0;
    sta_size = LK_SIZE_DOUBLE;
    @(negedge clk);
    sta_valid = 1'b0;
    repeat (4) @(negedge clk);
    issue_load(1, 1'b0, lq, va + 2, 2, 1'b0, accept);
    repeat (5) @(negedge clk);
    index = find_wb(1'b0, lq, 0, accept + 3);
    if (index < 0 || wb_seen[index].outcome != LK_OUT_REPLAY ||
        wb_seen[index].reason != LK_RPL_STDATA)
      `LSU_ERROR(("load before std: no STDATA replay in cycle %0d", accept + 3))
    repeat (10) @(negedge clk);
    if (find_wb(1'b0, lq, accept + 4, -1) >= 0) `LSU_ERROR(("load before std ran again early"))
    std_valid = 1'b1;
    std_thread = 1'b0;
    std_sq = sq[JW-1:0];
    std_data = 64'h0f1e_2d3c_4b5a_6978;
    @(negedge clk);
    std_valid = 1'b0;
    for (int i = 0; i < 8; i++) expect_bytes[va[39:0]+i] = std_data[8*i+:8];
    wait_final(1'b0, lq, accept + 4, wb);
    check_data("load after std", wb, LK_OUT_FWD_SQ, expect_load(va[39:0] + 2, 2, 1'b0));
    commit_op(1'b0, store_rob, LK_KIND_STORE);
    commit_op(1'b0, load_rob, LK_KIND_LOAD);

    // Partial overlap: PARTIAL until the store is written into the L1, then a hit
    alloc_op(1'b0, LK_KIND_STORE, sq, store_rob);
    store_address_data(1'b0, sq, va + 12, 1, 64'h0000_0000_0000_c3d2);
    alloc_op(1'b0, LK_KIND_LOAD, lq, load_rob);
    issue_load(0, 1'b0, lq, va + 8, 3, 1'b0, accept);
    repeat (5) @(negedge clk);
    index = find_wb(1'b0, lq, 0, accept + 3);
    if (index < 0 || wb_seen[index].outcome != LK_OUT_REPLAY ||
        wb_seen[index].reason != LK_RPL_PARTIAL)
      `LSU_ERROR(("partial overlap: no PARTIAL replay in cycle %0d", accept + 3))
    commit_op(1'b0, store_rob, LK_KIND_STORE);
    wait_final(1'b0, lq, accept + 4, wb);
    check_data("load after partial overlap", wb, LK_OUT_HIT, expect_load(va[39:0] + 8, 3, 1'b0));
    commit_op(1'b0, load_rob, LK_KIND_LOAD);
  endtask

  // A committed store waiting in the store buffer for its line forwards to a later load.
  task automatic forward_from_sb();
    wb_t wb;
    int sq;
    int waited = 0;
    bit [7:0] rob;
    bit [63:0] va = 64'h0050_0018;
    int getm_before = getm_count;
    alloc_op(1'b1, LK_KIND_STORE, sq, rob);
    store_address_data(1'b1, sq, va, 3, 64'h7766_5544_3322_1100);
    commit_op(1'b1, rob, LK_KIND_STORE);
    while (getm_count == getm_before) begin
      if (++waited > WB_TIMEOUT) `LSU_ERROR(("no GETM for the committed store"))
      @(negedge clk);
    end
    run_load("store buffer forward", 0, 1'b1, va + 4, 2, 1'b1, LK_OUT_FWD_SB, 0, 1'b1,
             LK_OUT_FWD_SB, wb);
    wait_drain(1'b1, rob);
  endtask

  // A flush of thread 0 over a load parked on its fill and a store with its address.
  task automatic flush_parked_load();
    wb_t wb;
    int lq;
    int sq;
    int accept;
    int index;
    int flush_cycle;
    int getm_before = getm_count;
    bit [7:0] load_rob;
    bit [7:0] store_rob;
    bit [63:0] va = 64'h0060_0020;
    alloc_op(1'b0, LK_KIND_LOAD, lq, load_rob);
    alloc_op(1'b0, LK_KIND_STORE, sq, store_rob);
    issue_load(0, 1'b0, lq, va, 3, 1'b0, accept);
    store_address_data(1'b0, sq, va + 64, 3, 64'hdead_beef_0bad_f00d);
    for (int i = 0; i < 8; i++) expect_bytes.delete(va[39:0] + 64 + i);
    index = find_wb(1'b0, lq, 0, accept + 3);
    if (index < 0 || wb_seen[index].outcome != LK_OUT_REPLAY)
      `LSU_ERROR(("flushed load: no replay in cycle %0d", accept + 3))
    @(negedge clk);
    flush_valid = 1'b1;
    flush_thread = 1'b0;
    flush_rob = load_rob;
    flush_cycle = cycle;
    @(negedge clk);
    flush_valid = 1'b0;
    next_rob[0] = load_rob;
    repeat (l2_latency + 60) @(negedge clk);
    if (find_wb(1'b0, lq, flush_cycle + 1, -1) >= 0)
      `LSU_ERROR(("writeback of a flushed load after the flush"))
    if (getm_count != getm_before) `LSU_ERROR(("the flushed store was written"))
    run_load("line filled for a flushed load", 1, 1'b0, va + 8, 3, 1'b0, LK_OUT_HIT, 0, 1'b1,
             LK_OUT_HIT, wb);
    run_load("line of the flushed store", 0, 1'b0, va + 64, 3, 1'b0, LK_OUT_REPLAY, LK_RPL_MISS,
             1'b1, LK_OUT_HIT, wb);
  endtask

  task automatic split_across_line();
    wb_t wb;
    bit [63:0] va = 64'h0040_007c;
    run_load("split, both lines missing", 0, 1'b0, va, 3, 1'b0, LK_OUT_REPLAY, LK_RPL_MISS, 1'b1,
             LK_OUT_HIT, wb);
    run_load("split, both lines present", 1, 1'b0, va + 2, 2, 1'b1, LK_OUT_HIT, 0, 1'b1,
             LK_OUT_HIT, wb);
    run_load("split, other thread", 0, 1'b1, va + 1, 3, 1'b0, LK_OUT_HIT, 0, 1'b1, LK_OUT_HIT, wb);
  endtask

  task automatic check_counters();
    bit [31:0] value;
    repeat (4) @(negedge clk);
    for (int thread = 0; thread < 2; thread++) begin
      read_reg(LK_REG_CNT_BASE + thread * LK_REG_CNT_THREAD_STRIDE + LK_CNT_LOADS * 4, value);
      if (value != final_loads[thread])
        `LSU_ERROR(("LOADS of thread %0d reads %0d, saw %0d", thread, value, final_loads[thread]))
      read_reg(LK_REG_CNT_BASE + thread * LK_REG_CNT_THREAD_STRIDE + LK_CNT_REPLAY_MISS * 4,
               value);
      if (value != miss_replays[thread])
        `LSU_ERROR(("REPLAY_MISS of thread %0d reads %0d, saw %0d", thread, value,
                    miss_replays[thread]))
    end
    for (int thread = 0; thread < 2; thread++) begin
      read_reg(LK_REG_CNT_BASE + thread * LK_REG_CNT_THREAD_STRIDE + LK_CNT_FLUSHES * 4, value);
      if (value != (thread == 0))
        `LSU_ERROR(("FLUSHES of thread %0d reads %0d, expected %0d", thread, value, thread == 0))
      read_reg(LK_REG_CNT_BASE + thread * LK_REG_CNT_THREAD_STRIDE + LK_CNT_MISSES * 4, value);
      if (value < miss_replays[thread] || value == 0)
        `LSU_ERROR(("MISSES of thread %0d reads %0d, below its %0d miss replays", thread, value,
                    miss_replays[thread]))
    end
    read_reg(LK_REG_CNT_BASE + LK_CNT_STORES * 4, value);
    if (value != 4) `LSU_ERROR(("STORES of thread 0 reads %0d, expected 4", value))
    read_reg(LK_REG_CNT_BASE + LK_REG_CNT_THREAD_STRIDE + LK_CNT_STORES * 4, value);
    if (value != 2) `LSU_ERROR(("STORES of thread 1 reads %0d, expected 2", value))
  endtask

  initial begin
    l2_latency = $urandom_range(40, 4);
    reset_and_check();
    miss_then_hit();
    store_drain_then_load();
    forward_from_sq();
    split_across_line();
    bank_conflicts();
    store_waits();
    forward_from_sb();
    flush_parked_load();
    check_counters();
    repeat (50) @(negedge clk);
    $display("%0d writebacks, %0d final loads, %0d miss replays, %0d GETS, %0d GETM, %0d cycles",
             wb_seen.size(), final_loads[0] + final_loads[1], miss_replays[0] + miss_replays[1],
             gets_count, getm_count, cycle);
    for (int id = 0; id < 16; id++)
      if (l2_open[id]) `LSU_ERROR(("L2 transaction %0d still open at the end", id))
    if (gets_count == 0) `LSU_ERROR(("no GETS was sent"))
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
