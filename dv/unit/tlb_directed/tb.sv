// Directed cases of the data TLB against a translation reference built from page tables.
module tb;

  parameter WATCHDOG_CYCLES = 200000;

  localparam logic [7:0] F_V = 8'h01;
  localparam logic [7:0] F_R = 8'h02;
  localparam logic [7:0] F_W = 8'h04;
  localparam logic [7:0] F_X = 8'h08;
  localparam logic [7:0] F_U = 8'h10;
  localparam logic [7:0] F_G = 8'h20;
  localparam logic [7:0] F_A = 8'h40;
  localparam logic [7:0] F_D = 8'h80;
  localparam logic [7:0] F_RWAD = F_V | F_R | F_W | F_A | F_D;

  localparam logic [3:0] BARE = 4'd0;
  localparam logic [3:0] SV39 = 4'd8;
  localparam logic [3:0] SV48 = 4'd9;
  localparam logic [1:0] PRIV_U = 2'd0;
  localparam logic [1:0] PRIV_S = 2'd1;
  localparam logic [1:0] PRIV_M = 2'd3;

  localparam int WALK_OK = 0;
  localparam int WALK_PAGE = 1;
  localparam int WALK_ACCESS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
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
  logic [2:0] lookup_valid;
  logic [2:0] lookup_thread;
  logic [191:0] lookup_va;
  logic [2:0] lookup_read;
  logic [2:0] lookup_write;
  wire [119:0] tlb_pa;
  wire [2:0] tlb_hit;
  wire [2:0] tlb_miss;
  wire [2:0] tlb_fault;
  wire [14:0] tlb_cause;
  wire [1:0] walk_done;

  lk_tlb dut (
      .clk(clk),
      .rst_n(rst_n),
      .xlat_satp(xlat_satp),
      .xlat_priv(xlat_priv),
      .xlat_sum(xlat_sum),
      .xlat_mxr(xlat_mxr),
      .sfence_valid(sfence_valid),
      .sfence_thread(sfence_thread),
      .sfence_va_valid(sfence_va_valid),
      .sfence_va(sfence_va),
      .sfence_asid_valid(sfence_asid_valid),
      .sfence_asid(sfence_asid),
      .ptw_req_valid(ptw_req_valid),
      .ptw_req_ready(ptw_req_ready),
      .ptw_req_thread(ptw_req_thread),
      .ptw_req_vpn(ptw_req_vpn),
      .ptw_req_satp(ptw_req_satp),
      .ptw_rsp_valid(ptw_rsp_valid),
      .ptw_rsp_thread(ptw_rsp_thread),
      .ptw_rsp_pte(ptw_rsp_pte),
      .ptw_rsp_level(ptw_rsp_level),
      .ptw_rsp_fault(ptw_rsp_fault),
      .tlb_lookup_valid_s2(lookup_valid),
      .tlb_lookup_thread_s2(lookup_thread),
      .tlb_lookup_va_s2(lookup_va),
      .tlb_lookup_read_s2(lookup_read),
      .tlb_lookup_write_s2(lookup_write),
      .tlb_pa_s2(tlb_pa),
      .tlb_hit_s2(tlb_hit),
      .tlb_miss_s2(tlb_miss),
      .tlb_fault_s2(tlb_fault),
      .tlb_cause_s2(tlb_cause),
      .tlb_walk_done(walk_done)
  );

  // The held faults are state of the unit and have no port.
  wire [1:0] fault_held = dut.held_valid;
  wire [71:0] fault_vpn = dut.held_vpn;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // PAGE TABLES
  // PTE words by physical address. Tables take PPNs from a bump allocator.
  bit [63:0] mem[longint unsigned];
  longint unsigned next_table = 64'h1000;

  typedef struct {
    int fault;
    bit [63:0] pte;
    int level;
  } walk_t;

  function automatic bit [63:0] satp_of(bit [3:0] mode, bit [15:0] asid, bit [43:0] root);
    return {mode, asid, root};
  endfunction

  function automatic bit [63:0] leaf(bit [43:0] ppn, bit [7:0] flags);
    return {10'd0, ppn, 2'd0, flags};
  endfunction

  function automatic bit [43:0] new_root();
    next_table++;
    return 44'(next_table);
  endfunction

  function automatic void map(bit [63:0] satp, bit [47:0] va, int level, bit [63:0] pte);
    longint unsigned node = satp[43:0];
    longint unsigned addr;
    int levels = (satp[63:60] == SV48) ? 4 : 3;
    for (int i = levels - 1; i > level; i--) begin
      addr = (node << 12) + 8 * va[12+9*i+:9];
      if (!mem.exists(addr) || !mem[addr][0] || mem[addr][1] || mem[addr][3]) begin
        next_table++;
        mem[addr] = {10'd0, 44'(next_table), 10'h001};
      end
      node = mem[addr][53:10];
    end
    addr = (node << 12) + 8 * va[12+9*level+:9];
    mem[addr] = pte;
  endfunction

  // Sv39 and Sv48 walk as the privileged specification describes it, leaving
  // leaf checks to the TLB. G of any level is carried into the leaf.
  function automatic walk_t walk(bit [63:0] satp, bit [35:0] vpn);
    walk_t w;
    longint unsigned node = satp[43:0];
    longint unsigned addr;
    bit [63:0] pte;
    bit global_seen = 1'b0;
    int levels = (satp[63:60] == SV48) ? 4 : 3;
    w.fault = WALK_PAGE;
    w.pte = 64'd0;
    w.level = 0;
    for (int i = levels - 1; i >= 0; i--) begin
      addr = (node << 12) + 8 * vpn[9*i+:9];
      if (addr >= (64'd1 << 40)) begin
        w.fault = WALK_ACCESS;
        return w;
      end
      pte = mem.exists(addr) ? mem[addr] : 64'd0;
      if (!pte[0] || (!pte[1] && pte[2])) return w;
      if (pte[1] || pte[3]) begin
        w.fault = WALK_OK;
        w.pte = pte | (64'(global_seen) << 5);
        w.level = i;
        return w;
      end
      if (i == 0) return w;
      global_seen |= pte[5];
      node = pte[53:10];
    end
    return w;
  endfunction

  // TRANSLATION REFERENCE
  typedef struct {
    bit hit;
    bit miss;
    bit fault;
    int cause;
    bit [39:0] pa;
  } result_t;

  function automatic result_t reference(int thread, bit [63:0] va, bit read, bit write);
    result_t r;
    walk_t w;
    bit [63:0] satp = xlat_satp[thread*64+:64];
    bit [1:0] priv = xlat_priv[thread*2+:2];
    bit on = (satp[63:60] == SV39 || satp[63:60] == SV48) && priv != PRIV_M;
    bit page = 1'b0;
    bit access = 1'b0;
    r = '{default: 0};
    if (!on) begin
      access = va[63:40] != 0;
      r.pa = va[39:0];
    end else if (satp[63:60] == SV48 ? !(&va[63:47] || !(|va[63:47])) :
                                       !(&va[63:38] || !(|va[63:38]))) begin
      page = 1'b1;
    end else begin
      w = walk(satp, va[47:12]);
      if (w.fault == WALK_PAGE) page = 1'b1;
      else if (w.fault == WALK_ACCESS) access = 1'b1;
      else begin
        bit [63:0] pte = w.pte;
        bit [43:0] ppn = pte[53:10];
        bit [43:0] low = (44'd1 << (9 * w.level)) - 1;
        bit user = priv == PRIV_U;
        bit reads = read || !write;
        bit readable = pte[1] || (xlat_mxr[thread] && pte[3]);
        if (pte[63:54] != 0 || (satp[63:60] == SV39 && w.level == 3) || (ppn & low) != 0) page = 1'b1;
        else if ((user && !pte[4]) || (!user && pte[4] && !xlat_sum[thread]) || (reads && !readable) ||
                 (write && !pte[2]) || !pte[6] || (write && !pte[7]))
          page = 1'b1;
        else if (ppn[43:28] != 0) access = 1'b1;
        else r.pa = {(ppn[27:0] & ~low[27:0]) | (va[39:12] & low[27:0]), va[11:0]};
      end
    end
    r.fault = page || access;
    r.hit = !r.fault;
    r.cause = page ? (write ? 15 : 13) : (write ? 7 : 5);
    return r;
  endfunction

  // WALKER PARTNER
  // Reads the page tables when it accepts a request. In manual mode it
  // accepts but never answers, and the case drives the response itself.
  typedef struct {
    bit thread;
    walk_t result;
    longint due;
  } pending_t;

  pending_t walker_queue[$];
  walk_t override_queue[$];
  bit walker_manual = 1'b0;
  bit walker_hold = 1'b0;
  int ready_percent = 100;
  int accepted[2];
  int accept_order[$];
  bit [35:0] accepted_vpns[2][$];
  int done_seen[2];
  bit [35:0] last_vpn[2];
  bit [63:0] last_satp[2];

  pending_t entry;
  bit manual_rsp = 1'b0;
  bit manual_thread;
  walk_t manual_result;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_queue.delete();
      ptw_rsp_valid <= 1'b0;
      ptw_req_ready <= 1'b0;
    end else begin
      if (ptw_req_valid && ptw_req_ready) begin
        entry.thread = ptw_req_thread;
        entry.result = override_queue.size() ? override_queue.pop_front() : walk(ptw_req_satp, ptw_req_vpn);
        entry.due = cycle + $urandom_range(1, 6);
        accepted[ptw_req_thread]++;
        accept_order.push_back(ptw_req_thread);
        accepted_vpns[ptw_req_thread].push_back(ptw_req_vpn);
        last_vpn[ptw_req_thread] = ptw_req_vpn;
        last_satp[ptw_req_thread] = ptw_req_satp;
        if (!walker_manual) walker_queue.push_back(entry);
      end
      ptw_req_ready <= $urandom_range(0, 99) < ready_percent;

      ptw_rsp_valid <= 1'b0;
      if (manual_rsp) begin
        ptw_rsp_valid  <= 1'b1;
        ptw_rsp_thread <= manual_thread;
        ptw_rsp_pte    <= manual_result.pte;
        ptw_rsp_level  <= 2'(manual_result.level);
        ptw_rsp_fault  <= 2'(manual_result.fault);
      end else if (!walker_hold && walker_queue.size() && walker_queue[0].due <= cycle) begin
        entry = walker_queue.pop_front();
        ptw_rsp_valid  <= 1'b1;
        ptw_rsp_thread <= entry.thread;
        ptw_rsp_pte    <= entry.result.pte;
        ptw_rsp_level  <= 2'(entry.result.level);
        ptw_rsp_fault  <= 2'(entry.result.fault);
      end
      for (int t = 0; t < 2; t++) if (walk_done[t]) done_seen[t]++;
    end
  end

  // STIMULUS HELPERS
  // Inputs change one time unit after a rising edge, and outputs are read
  // in the middle of the cycle.
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic idle_ports();
    lookup_valid = 3'b000;
    lookup_read  = 3'b000;
    lookup_write = 3'b000;
  endtask

  task automatic set_xlat(input int thread, input bit [63:0] satp, input bit [1:0] priv, input bit sum = 1'b0,
                          input bit mxr = 1'b0);
    xlat_satp[thread*64+:64] = satp;
    xlat_priv[thread*2+:2] = priv;
    xlat_sum[thread] = sum;
    xlat_mxr[thread] = mxr;
    step();
  endtask

  task automatic sfence(input int thread, input bit va_valid, input bit [47:0] va, input bit asid_valid,
                        input bit [15:0] asid);
    sfence_valid = 1'b1;
    sfence_thread = thread[0];
    sfence_va_valid = va_valid;
    sfence_va = va;
    sfence_asid_valid = asid_valid;
    sfence_asid = asid;
    step();
    sfence_valid = 1'b0;
  endtask

  task automatic drive(input int port, input int thread, input bit [63:0] va, input bit read, input bit write);
    lookup_valid[port] = 1'b1;
    lookup_thread[port] = thread[0];
    lookup_va[port*64+:64] = va;
    lookup_read[port] = read;
    lookup_write[port] = write;
  endtask

  function automatic result_t seen(input int port);
    result_t r;
    r.hit = tlb_hit[port];
    r.miss = tlb_miss[port];
    r.fault = tlb_fault[port];
    r.cause = tlb_cause[port*5+:5];
    r.pa = tlb_pa[port*40+:40];
    return r;
  endfunction

  // One lookup in one cycle.
  task automatic lookup(input int port, input int thread, input bit [63:0] va, input bit read, input bit write,
                        output result_t r);
    drive(port, thread, va, read, write);
    #4;
    r = seen(port);
    step();
    idle_ports();
  endtask

  task automatic wait_done(input int thread);
    int waited = 0;
    while (1) begin
      #4;
      if (walk_done[thread]) break;
      step();
      waited++;
      if (waited > 500) begin
        fail($sformatf("thread %0d: no walk done within 500 cycles", thread));
        break;
      end
    end
    step();
  endtask

  // Looks up until the outcome is not a miss, as the replay queue would.
  task automatic access(input int port, input int thread, input bit [63:0] va, input bit read, input bit write,
                        output result_t r, output int misses);
    misses = 0;
    forever begin
      lookup(port, thread, va, read, write, r);
      if (!r.miss) break;
      misses++;
      if (misses > 8) begin
        fail($sformatf("thread %0d va %h: still missing after 8 walks", thread, va));
        break;
      end
      wait_done(thread);
    end
  endtask

  function automatic string show(result_t r);
    if (r.miss) return "miss";
    if (r.fault) return $sformatf("fault %0d", r.cause);
    if (r.hit) return $sformatf("hit pa %h", r.pa);
    return "nothing";
  endfunction

  task automatic compare(input string label, input result_t got, input result_t want);
    checks++;
    if (got.hit != want.hit || got.fault != want.fault || got.miss != want.miss ||
        (want.fault && got.cause != want.cause) || (want.hit && got.pa != want.pa))
      fail($sformatf("%s: expected %s, seen %s", label, show(want), show(got)));
  endtask

  // Access through walks and compare with the reference; max_misses bounds the walks.
  task automatic check_access(input string label, input int port, input int thread, input bit [63:0] va,
                              input bit read, input bit write, input int min_misses, input int max_misses);
    result_t got;
    result_t want;
    int misses;
    access(port, thread, va, read, write, got, misses);
    want = reference(thread, va, read, write);
    compare($sformatf("%s (t%0d p%0d va %h r%0d w%0d)", label, thread, port, va, read, write), got, want);
    if (misses < min_misses || misses > max_misses)
      fail($sformatf("%s: %0d misses, expected %0d to %0d", label, misses, min_misses, max_misses));
  endtask

  task automatic expect_fault(input string label, input int port, input int thread, input bit [63:0] va,
                              input bit write, input int cause);
    result_t got;
    int misses;
    access(port, thread, va, 1'b1, write, got, misses);
    checks++;
    if (!got.fault || got.cause != cause)
      fail($sformatf("%s: expected fault %0d, seen %s", label, cause, show(got)));
  endtask

  // Presence of a translation, without letting a walk finish.
  task automatic probe(input int port, input int thread, input bit [63:0] va, output bit present);
    result_t r;
    lookup(port, thread, va, 1'b1, 1'b0, r);
    present = r.hit;
  endtask

  task automatic do_reset(input int cycles = 3);
    idle_ports();
    sfence_valid = 1'b0;
    manual_rsp = 1'b0;
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  task automatic drain_walks();
    step(20);
    walker_queue.delete();
  endtask

  `include "tlb_directed_cases.svh"

  initial begin
    idle_ports();
    lookup_thread = 3'b000;
    lookup_va = 192'd0;
    sfence_valid = 1'b0;
    sfence_thread = 1'b0;
    sfence_va_valid = 1'b0;
    sfence_va = 48'd0;
    sfence_asid_valid = 1'b0;
    sfence_asid = 16'd0;
    xlat_satp = 128'd0;
    xlat_priv = {PRIV_S, PRIV_S};
    xlat_sum = 2'b00;
    xlat_mxr = 2'b00;
    step(2);

    case_first_cycle_bare();
    case_first_cycle_sv39();
    case_page_sizes();
    case_asid_global_thread();
    case_permissions();
    case_access_faults();
    case_leaf_faults();
    case_canonical();
    case_sfence();
    case_stale_sfence();
    case_stale_satp();
    case_stale_same_cycle();
    case_held_fault_drop();
    case_sharing();
    case_capture_bound();
    case_thread_limit();
    case_reset_mid_walk();
    case_miss_during_walk();
    case_overlap();
    case_arbitration();
    case_limit_consecutive();
    case_stray_response();
    case_random(20000);

    step(5);
    $display("tlb_directed: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "tlb_directed failed");
    $finish;
  end

endmodule
