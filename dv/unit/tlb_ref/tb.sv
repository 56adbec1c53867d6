// Random lookups, fences and walks on the data TLB, checked by the state and translation models.
module tb;
  import tlb_ref_pkg::*;

  parameter int CYCLES = 100000;
  parameter int WATCHDOG = 200000;
  parameter int STARVE_LIMIT = 3000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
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
  logic [2:0] tlb_lookup_valid_s2;
  logic [2:0] tlb_lookup_thread_s2;
  logic [191:0] tlb_lookup_va_s2;
  logic [2:0] tlb_lookup_read_s2;
  logic [2:0] tlb_lookup_write_s2;
  wire [119:0] tlb_pa_s2;
  wire [2:0] tlb_hit_s2;
  wire [2:0] tlb_miss_s2;
  wire [2:0] tlb_fault_s2;
  wire [14:0] tlb_cause_s2;
  wire [1:0] tlb_walk_done;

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
      .tlb_lookup_valid_s2(tlb_lookup_valid_s2),
      .tlb_lookup_thread_s2(tlb_lookup_thread_s2),
      .tlb_lookup_va_s2(tlb_lookup_va_s2),
      .tlb_lookup_read_s2(tlb_lookup_read_s2),
      .tlb_lookup_write_s2(tlb_lookup_write_s2),
      .tlb_pa_s2(tlb_pa_s2),
      .tlb_hit_s2(tlb_hit_s2),
      .tlb_miss_s2(tlb_miss_s2),
      .tlb_fault_s2(tlb_fault_s2),
      .tlb_cause_s2(tlb_cause_s2),
      .tlb_walk_done(tlb_walk_done)
  );

  // The held faults are state of the unit and have no port.
  wire [1:0] tlb_fault_held = dut.held_valid;
  wire [71:0] tlb_fault_vpn = dut.held_vpn;

  // OPS
  // An op is presented until it hits or faults. A miss parks it until its thread's walk ends.
  class op_t;
    int        id;
    int        port;
    int        thread;
    bit [63:0] va;
    bit        read;
    bit        write;
    int        born;
    bit        parked;
    int        ready_at;
  endclass

  // Weighted choice of what a new op touches. Drawn with $urandom because randomize() is too
  // slow for one call per op in the coverage build.
  class op_choice;
    int unsigned source;  // 0 own space, 1 global, 2 sibling space, 3 other thread, 4 odd
    int unsigned kind;  // port 2 only: 0 store, 1 SC, 2 LR, 3 AMO
    bit          reuse;
    int unsigned reuse_percent;

    function void pick();
      int unsigned roll;
      roll   = $urandom_range(0, 99);
      source = (roll < 60) ? 0 : (roll < 72) ? 1 : (roll < 82) ? 2 : (roll < 90) ? 3 : 4;
      kind   = $urandom_range(0, 3);
      reuse  = $urandom_range(0, 99) < reuse_percent;
    endfunction
  endclass

  // COVERAGE
  int unsigned hits_by_level[4];
  int unsigned covered[string];

  function automatic void note(string what);
    if (covered.exists(what)) covered[what]++;
    else covered[what] = 1;
  endfunction

  covergroup lookup_cg with function sample (int port, int rule, int level, bit global_page);
    coverpoint port {bins pipe[] = {[0 : 2]};}
    coverpoint rule {bins rules[] = {[0 : 6]};}
    coverpoint level iff (rule == 4) {bins size[] = {[0 : 3]};}
    coverpoint global_page iff (rule == 4);
    port_x_rule: cross port, rule;
  endgroup

  // BENCH STATE
  xlat_ref ref_model;
  pt_builder builder;
  tlb_model model;
  walker_model walker;
  op_choice choice;
  lookup_cg cg;
  lookup_req_t q_now[3];
  sfence_t fence_now;
  response_t rsp_now;
  op_t on_port[3];

  op_t waiting[$];
  bit [63:0] recent[2][$];
  int next_id;
  int cycle;
  int errors;
  int lookups_done;
  int in_reset;
  bit first_after_reset;
  int last_miss_cycle[2];

  int cur_space[2];  // index into builder.spaces, -1 for bare
  bit [63:0] satp_now[2];
  bit [1:0] priv_now[2];
  bit sum_now[2];
  bit mxr_now[2];

  // pending PTE change, written at the end of the fence cycle
  bit change_pending;
  int change_thread;
  bit [55:0] change_slots[$];
  bit [63:0] change_pte;

  // remaps without a fence, cleared by a full fence of the thread
  bit unfenced[2];
  int full_fence_at[2];

  // phase knobs
  int busy_percent;
  int fence_per_mille;
  int xlat_per_mille;
  int pressure;  // thread 1 takes a few pages (1), thread 0 floods alone (2), both (3)

  // +trace_from=N +trace_to=M print every transaction of those cycles
  int trace_from = -1;
  int trace_to = -1;

  function automatic bit tracing();
    return cycle >= trace_from && cycle <= trace_to;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // VA GENERATION
  function automatic bit [63:0] page_va(page_t page);
    bit [63:0] va;
    bit [63:0] span;
    span = 64'd1 << (12 + 9 * page.level);
    va   = page.va | ({$urandom, $urandom} & (span - 1));
    return va;
  endfunction

  function automatic bit [63:0] pick_va(int t);
    address_space space;
    int s;
    int other;
    bit [63:0] va;
    choice.pick();
    // in the last pressure phase thread 1 takes new pages from a full TLB
    if (pressure == 3 && t == 1) begin
      space = builder.spaces[1][cur_space[1]<0?0 : cur_space[1]];
      return page_va(space.pages[$urandom_range(0, space.pages.size()-1)]);
    end
    if (pressure) begin
      if (t == 1) return recent[1][$urandom_range(0, recent[1].size()-1)];
      space = builder.spaces[0][cur_space[0]<0?0 : cur_space[0]];
      return page_va(space.pages[$urandom_range(0, space.pages.size()-1)]);
    end
    if (choice.reuse && recent[t].size() > 0)
      return recent[t][$urandom_range(0, recent[t].size()-1)];
    s = cur_space[t] < 0 ? $urandom_range(0, builder.spaces[t].size() - 1) : cur_space[t];
    case (choice.source)
      0: begin
        space = builder.spaces[t][s];
        va = page_va(space.pages[$urandom_range(0, space.pages.size()-1)]);
      end
      1: va = page_va(builder.global_pages[t][$urandom_range(0, builder.global_pages[t].size()-1)]);
      2: begin
        space = builder.spaces[t][$urandom_range(0, builder.spaces[t].size()-1)];
        va = page_va(space.pages[$urandom_range(0, space.pages.size()-1)]);
      end
      3: begin
        other = 1 - t;
        space = builder.spaces[other][$urandom_range(0, builder.spaces[other].size()-1)];
        va = page_va(space.pages[$urandom_range(0, space.pages.size()-1)]);
      end
      default: begin
        space = builder.spaces[t][s];
        va = page_va(space.pages[$urandom_range(0, space.pages.size()-1)]);
        case ($urandom_range(
            0, 3
        ))
          0: va[48+$urandom_range(0, 15)] = ~va[48+$urandom_range(0, 15)];
          1: va[39+$urandom_range(0, 8)] ^= 1'b1;
          2: va = {$urandom, $urandom};
          default: va[63:40] = 24'($urandom_range(1, 255));
        endcase
      end
    endcase
    recent[t].push_back(va);
    if (recent[t].size() > 24) recent[t].delete(0);
    return va;
  endfunction

  function automatic op_t new_op(int port);
    op_t op;
    op = new;
    op.id = next_id++;
    op.port = port;
    op.thread = (pressure == 2) ? 0 : $urandom_range(0, 1);
    op.va = pick_va(op.thread);
    if (port < 2) begin
      op.read  = 1;
      op.write = 0;
    end else begin
      op.read  = choice.kind >= 2;
      op.write = choice.kind != 2;
    end
    op.born   = cycle;
    op.parked = 0;
    return op;
  endfunction

  // The pipes stop issuing a thread whose replay entries fill up, and so does the bench.
  function automatic int waiting_of(int t);
    int n;
    n = 0;
    foreach (waiting[i]) if (waiting[i].thread == t) n++;
    return n;
  endfunction

  // The core's window stops issuing a thread whose oldest op has waited long.
  function automatic bit window_full(int t);
    foreach (waiting[i]) if (waiting[i].thread == t && cycle - waiting[i].born > 300) return 1;
    return 0;
  endfunction

  // TRANSLATION CONTROL CHANGES
  function automatic void change_xlat(int t);
    int what;
    what = $urandom_range(0, 9);
    if (what < 5) begin
      if ($urandom_range(0, 9) == 0) begin
        bit [3:0] odd_modes[3] = '{MODE_BARE, 4'd1, 4'd10};
        cur_space[t] = -1;
        satp_now[t]  = {odd_modes[$urandom_range(0, 2)], 16'($urandom), 44'($urandom)};
      end else if ($urandom_range(0, 19) == 0) begin
        // root table outside memory, so every walk ends in an access fault
        cur_space[t] = -1;
        satp_now[t] = {
          ($urandom_range(0, 1) ? MODE_SV39 : MODE_SV48), 16'd13, 44'd1 << $urandom_range(28, 43)
        };
        note("root outside memory");
      end else begin
        cur_space[t] = $urandom_range(0, builder.spaces[t].size() - 1);
        satp_now[t]  = satp_pack(builder.spaces[t][cur_space[t]].satp);
      end
      note("satp change");
    end else if (what < 8) begin
      case ($urandom_range(
          0, 9
      ))
        0: priv_now[t] = PRIV_M;
        1, 2, 3, 4: priv_now[t] = PRIV_U;
        default: priv_now[t] = PRIV_S;
      endcase
      note("privilege change");
    end else if (what == 8) begin
      sum_now[t] = ~sum_now[t];
    end else begin
      mxr_now[t] = ~mxr_now[t];
    end
  endfunction

  function automatic bit is_pointer(bit [63:0] pte);
    return pte[PTE_V] && !pte[PTE_R] && !pte[PTE_W] && !pte[PTE_X];
  endfunction

  // FENCES AND PTE CHANGES
  // A changed leaf is always fenced in the same cycle, so the page tables and every translation
  // the TLB may still use agree from the next cycle on.
  function automatic sfence_t make_fence();
    sfence_t f;
    address_space space;
    page_t page;
    int t;
    int variant;
    f.valid = 1;
    t = $urandom_range(0, 1);
    f.thread = t;
    space = builder.spaces[t][$urandom_range(0, builder.spaces[t].size()-1)];
    page = space.pages[$urandom_range(0, space.pages.size()-1)];
    variant = $urandom_range(0, 3);
    if (page.global_page && variant == 1) variant = 0;
    if (page.global_page && variant == 3) variant = 2;
    f.va_valid = variant >= 2;
    f.asid_valid = variant == 1 || variant == 3;
    f.va = page_va(page);
    f.asid = space.satp.asid;
    if ($urandom_range(0, 2) == 0) begin
      change_pending = 1;
      change_thread  = t;
      change_slots.delete();
      change_pte = builder.random_leaf(page.level, page.global_page);

      // A slot that points to a table on either side of the change is a non-leaf update,
      // which a fence with an address does not cover, so fence the whole thread.
      if (is_pointer(change_pte) || is_pointer(ref_model.tables[t].read(page.slot))) begin
        f.va_valid   = 0;
        f.asid_valid = 0;
        note("non-leaf pte change");
      end
      if (page.global_page) begin
        for (int s = 0; s < builder.spaces[t].size(); s++)
        foreach (builder.spaces[t][s].pages[i])
        if (builder.spaces[t][s].pages[i].va == page.va && builder.spaces[t][s].pages[i].global_page)
          change_slots.push_back(builder.spaces[t][s].pages[i].slot);
      end else begin
        change_slots.push_back(page.slot);
      end
      note("pte change");
    end else if ($urandom_range(0, 3) == 0) begin
      f.asid = 16'($urandom_range(0, 15));
      f.va   = {$urandom, $urandom};
    end
    note($sformatf("sfence va=%0d asid=%0d", f.va_valid, f.asid_valid));
    return f;
  endfunction

  // Software may remap without a fence. The TLB can then hold both mappings of a VA until an
  // install of one drops the other, so a full fence of the thread follows a little later.
  function automatic void remap_unfenced();
    address_space space;
    page_t page;
    bit [63:0] pte;
    bit [55:0] slot;
    bit [43:0] frame;
    bit [63:0] target;
    bit done;
    int t;
    int how;
    t = $urandom_range(0, 1);
    if (cur_space[t] >= 0) space = builder.spaces[t][cur_space[t]];
    else space = builder.spaces[t][$urandom_range(0, builder.spaces[t].size()-1)];
    page = space.pages[$urandom_range(0, space.pages.size()-1)];
    how  = $urandom_range(0, 2);

    // a cached 4K page and its neighbours become one 2M leaf
    done = 0;
    if (how == 1) begin
      foreach (model.entries[e]) begin
        if (model.entries[e].valid && model.entries[e].thread == t && model.entries[e].level == 0 &&
            !model.entries[e].global_page && model.entries[e].asid == space.satp.asid) begin
          target = {{16{model.entries[e].vpn[35]}}, model.entries[e].vpn, 12'd0};
          done = !near_global(t, target, 1) &&
              ref_model.tables[t].find_slot(space.satp.mode, space.satp.ppn, target, 1, slot);
          break;
        end
      end
    end
    if (done) begin
      ref_model.tables[t].mem[slot] = make_pte(builder.random_leaf_ppn(1), 8'hdf);
      note("remap 4K pages into a 2M page");

      // the old 4K entry stays until a lookup elsewhere in the 2M page installs the new leaf
      recent[t].push_back(target | 64'($urandom_range(0, 4095)));
      repeat (4) recent[t].push_back(target ^ (64'($urandom_range(1, 511)) << 12));

      // a 2M leaf becomes a table of 4K leaves
    end else if (how == 2 && page.level == 1 && !page.global_page) begin
      frame = ref_model.tables[t].alloc_table();
      pte = builder.random_leaf(0, 1'b0);
      pte[PTE_V] = 1'b1;
      pte[PTE_R] = 1'b1;
      for (int i = 0; i < 512; i++)
      ref_model.tables[t].mem[{frame, 9'(i), 3'b000}] = pte + (64'(i) << 10);
      ref_model.tables[t].mem[page.slot] = make_pte(frame, 8'h01);
      note("remap a 2M page into 4K pages");

    end else begin
      pte = builder.random_leaf(page.level, page.global_page);
      if (page.global_page) begin
        for (int s = 0; s < builder.spaces[t].size(); s++)
        foreach (builder.spaces[t][s].pages[i])
        if (builder.spaces[t][s].pages[i].va == page.va && builder.spaces[t][s].pages[i].global_page)
          ref_model.tables[t].mem[builder.spaces[t][s].pages[i].slot] = pte;
      end else begin
        ref_model.tables[t].mem[page.slot] = pte;
      end
    end
    if (!unfenced[t]) full_fence_at[t] = cycle + $urandom_range(50, 300);
    unfenced[t] = 1;
    note("remap without a fence");
  endfunction

  // A global page inside the region of the given level around va
  function automatic bit near_global(int t, bit [63:0] va, int level);
    int shift;
    for (int i = 0; i < builder.global_pages[t].size(); i++) begin
      page_t page;
      page  = builder.global_pages[t][i];
      shift = 12 + 9 * ((page.level > level) ? page.level : level);
      if ((page.va[47:0] >> shift) == (va[47:0] >> shift)) return 1;
    end
    return 0;
  endfunction

  // Generation advance of a thread in the cycle being checked
  function automatic bit advancing(int t, bit [63:0] satp_in[2], bit [1:0] priv_in[2],
                                   bit sum_in[2], bit mxr_in[2]);
    return (fence_now.valid && fence_now.thread == t) || satp_in[t] != model.satp_q[t] ||
        priv_in[t] != model.priv_q[t] || sum_in[t] != model.sum_q[t] || mxr_in[t] != model.mxr_q[t];
  endfunction

  // CHECKS OF ONE CYCLE
  function automatic void check_cycle(lookup_req_t q[3], output lookup_t r[3]);
    int exp_thread;
    xlat_t x;

    // walk request
    exp_thread = model.expected_request();
    if (exp_thread < 0) begin
      if (ptw_req_valid !== 1'b0) fail("ptw_req_valid high with no walk waiting");
    end else begin
      if (ptw_req_valid !== 1'b1)
        fail($sformatf("expected walk request of thread %0d, none seen", exp_thread));
      else begin
        if (ptw_req_thread !== 1'(exp_thread))
          fail($sformatf("walk request thread expected %0d seen %0d", exp_thread, ptw_req_thread));
        else if (ptw_req_vpn !== model.walks[exp_thread].vpn || ptw_req_satp !== model.walks[exp_thread].satp)
          fail($sformatf(
               "walk request t%0d expected vpn=%h satp=%h seen vpn=%h satp=%h",
               exp_thread,
               model.walks[exp_thread].vpn,
               model.walks[exp_thread].satp,
               ptw_req_vpn,
               ptw_req_satp
               ));
      end
    end

    // walk done and held faults
    for (int t = 0; t < 2; t++) begin
      if (tlb_walk_done[t] !== model.done_next[t])
        fail($sformatf(
             "tlb_walk_done[%0d] expected %0d seen %b", t, model.done_next[t], tlb_walk_done[t]));
      if (tlb_fault_held[t] !== model.held_valid[t])
        fail($sformatf(
             "tlb_fault_held[%0d] expected %0d seen %b", t, model.held_valid[t], tlb_fault_held[t]
             ));
      else if (model.held_valid[t] && tlb_fault_vpn[36*t+:36] !== model.held_vpn[t])
        fail($sformatf(
             "tlb_fault_vpn[%0d] expected %h seen %h", t, model.held_vpn[t], tlb_fault_vpn[36*t+:36]
             ));
    end

    // lookups
    for (int p = 0; p < 3; p++) begin
      bit [2:0] seen;
      r[p] = model.lookup(q[p]);
      seen = {tlb_fault_s2[p], tlb_miss_s2[p], tlb_hit_s2[p]};
      if (!q[p].valid) begin
        if (seen !== 3'b000) fail($sformatf("port %0d outcome %b with no lookup", p, seen));
        continue;
      end
      case (r[p].outcome)
        OUT_HIT: begin
          if (seen !== 3'b001)
            fail($sformatf(
                 "port %0d t%0d va=%h rd=%0d wr=%0d: expected hit pa=%h (rule %0d), seen hit/miss/fault=%b%b%b cause=%0d",
                 p,
                 q[p].thread,
                 q[p].va,
                 q[p].read,
                 q[p].write,
                 r[p].pa,
                 r[p].rule,
                 tlb_hit_s2[p],
                 tlb_miss_s2[p],
                 tlb_fault_s2[p],
                 tlb_cause_s2[5*p+:5]
                 ));
          else if (tlb_pa_s2[40*p+:40] !== r[p].pa)
            fail($sformatf(
                 "port %0d t%0d va=%h: expected pa=%h seen %h",
                 p,
                 q[p].thread,
                 q[p].va,
                 r[p].pa,
                 tlb_pa_s2[40*p+:40]
                 ));
        end
        OUT_MISS: begin
          if (seen !== 3'b010)
            fail($sformatf(
                 "port %0d t%0d va=%h rd=%0d wr=%0d: expected miss, seen hit/miss/fault=%b%b%b pa=%h cause=%0d",
                 p,
                 q[p].thread,
                 q[p].va,
                 q[p].read,
                 q[p].write,
                 tlb_hit_s2[p],
                 tlb_miss_s2[p],
                 tlb_fault_s2[p],
                 tlb_pa_s2[40*p+:40],
                 tlb_cause_s2[5*p+:5]
                 ));
        end
        default: begin
          if (seen !== 3'b100 || tlb_cause_s2[5*p+:5] !== 5'(r[p].cause))
            fail($sformatf(
                 "port %0d t%0d va=%h rd=%0d wr=%0d: expected fault cause %0d (rule %0d), seen hit/miss/fault=%b%b%b cause=%0d pa=%h",
                 p,
                 q[p].thread,
                 q[p].va,
                 q[p].read,
                 q[p].write,
                 r[p].cause,
                 r[p].rule,
                 tlb_hit_s2[p],
                 tlb_miss_s2[p],
                 tlb_fault_s2[p],
                 tlb_cause_s2[5*p+:5],
                 tlb_pa_s2[40*p+:40]
                 ));
        end
      endcase

      // the state model against a walk of the page tables as they stand
      if (r[p].outcome == OUT_HIT || r[p].outcome == OUT_FAULT) begin
        int t;
        t = q[p].thread;
        // Global pages are missing from the space whose root lies outside memory, a held fault
        // from a walker that broke its rules on purpose has no page table behind it, and after
        // a remap without a fence the TLB may still use the old mapping.
        if (!(r[p].rule == 5 && model.held_injected[t]) && !unfenced[t] &&
            !(r[p].entry >= 0 && model.entries[r[p].entry].global_page && model.satp_q[t][43:28] != 0)) begin
          x = ref_model.translate(
              t,
              satp_unpack(
                  model.satp_q[t]
              ),
              model.priv_q[t],
              model.sum_q[t],
              model.mxr_q[t],
              q[p].va,
              q[p].read,
              q[p].write
          );
          if (x.fault != (r[p].outcome == OUT_FAULT) || (x.fault && x.cause != r[p].cause) ||
              (!x.fault && x.pa != r[p].pa))
            fail($sformatf(
                 "port %0d t%0d va=%h: TLB state gives %s cause=%0d pa=%h, page tables give fault=%0d cause=%0d pa=%h",
                 p,
                 t,
                 q[p].va,
                 r[p].outcome.name(),
                 r[p].cause,
                 r[p].pa,
                 x.fault,
                 x.cause,
                 x.pa
                 ));
        end
      end
    end
  endfunction

  function automatic void trace(lookup_t r[3], bit [63:0] satp_in[2], bit [1:0] priv_in[2],
                                bit sum_in[2], bit mxr_in[2]);
    for (int t = 0; t < 2; t++)
    if (satp_in[t] != model.satp_q[t] || priv_in[t] != model.priv_q[t] ||
          sum_in[t] != model.sum_q[t] || mxr_in[t] != model.mxr_q[t])
      $display(
          "[%0d] xlat t%0d satp=%h priv=%0d sum=%0d mxr=%0d",
          cycle,
          t,
          satp_in[t],
          priv_in[t],
          sum_in[t],
          mxr_in[t]
      );
    for (int p = 0; p < 3; p++)
    if (q_now[p].valid)
      $display(
          "[%0d] lookup p%0d t%0d va=%h rd=%0d wr=%0d: model %s rule %0d entry %0d pa=%h cause=%0d",
          cycle,
          p,
          q_now[p].thread,
          q_now[p].va,
          q_now[p].read,
          q_now[p].write,
          r[p].outcome.name(),
          r[p].rule,
          r[p].entry,
          r[p].pa,
          r[p].cause
      );
    if (fence_now.valid)
      $display(
          "[%0d] sfence t%0d va_valid=%0d va=%h asid_valid=%0d asid=%h",
          cycle,
          fence_now.thread,
          fence_now.va_valid,
          fence_now.va,
          fence_now.asid_valid,
          fence_now.asid
      );
    if (ptw_req_valid === 1'b1)
      $display(
          "[%0d] walk request t%0d vpn=%h satp=%h ready=%b",
          cycle,
          ptw_req_thread,
          ptw_req_vpn,
          ptw_req_satp,
          ptw_req_ready
      );
    if (rsp_now.valid)
      $display(
          "[%0d] walk response t%0d fault=%0d level=%0d pte=%h",
          cycle,
          rsp_now.thread,
          rsp_now.fault,
          rsp_now.level,
          rsp_now.pte
      );
  endfunction

  // Coverage of one lookup outcome
  function automatic void cover_lookup(int p, lookup_req_t q, lookup_t r);
    int level;
    bit g;
    entry_t e;
    level = 0;
    g = 0;
    if (r.entry >= 0) begin
      e = model.entries[r.entry];
      level = e.level;
      g = e.global_page;
    end
    cg.sample(p, r.rule, level, g);
    if (r.rule == 4) begin
      hits_by_level[level]++;
      if (g) note("global hit");
      if (g && e.asid != model.satp_q[q.thread][59:44]) note("global hit under another ASID");
      if (!g) note("ASID hit");
      if (q.read && !q.write && !e.flags[PTE_R]) note("MXR read of execute-only page");
      if (model.priv_q[q.thread] == PRIV_S && e.flags[PTE_U]) note("S access to U page with SUM");
    end
    if (r.rule == 2) begin
      bit reads;
      reads = !q.write || q.read;
      if (model.priv_q[q.thread] == PRIV_U && !e.flags[PTE_U]) note("fault U on S page");
      else if (model.priv_q[q.thread] == PRIV_S && e.flags[PTE_U] && !model.sum_q[q.thread])
        note("fault S on U page");
      else if (reads && !e.flags[PTE_R] && !(model.mxr_q[q.thread] && e.flags[PTE_X]))
        note("fault read without R");
      else if (q.write && !e.flags[PTE_W]) note("fault write without W");
      else if (!e.flags[PTE_A]) note("fault A clear");
      else if (q.write && !e.flags[PTE_D]) note("fault D clear");
    end
    if (r.rule == 1) note("fault non-canonical");
    if (r.rule == 3) note("fault PPN beyond PA");
    if (r.rule == 5) note(model.held_access[q.thread] ? "held access fault" : "held page fault");
    if (r.rule == 0 && r.outcome == OUT_FAULT) note("bare access fault");
    if (r.rule == 0 && r.outcome == OUT_HIT) note("bare hit");
    if (q.read && q.write) note("AMO lookup");
    if (first_after_reset) note("lookup in first cycle after reset");
  endfunction

  // MAIN LOOP
  initial begin
    ref_model = new;
    builder = new(ref_model);
    model = new;
    walker = new(ref_model);
    choice = new;
    choice.reuse_percent = 50;
    cg = new;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    builder.build(4, 64, 4);
    foreach (recent[t]) recent[t].push_back(page_va(builder.spaces[t][0].pages[0]));
    next_id = 0;
    cycle = 0;
    errors = 0;
    in_reset = 4;
    busy_percent = 70;
    fence_per_mille = 12;
    xlat_per_mille = 8;
    pressure = 0;
    change_pending = 0;
    for (int t = 0; t < 2; t++) begin
      cur_space[t] = 0;
      satp_now[t] = satp_pack(builder.spaces[t][0].satp);
      priv_now[t] = PRIV_S;
      sum_now[t] = 0;
      mxr_now[t] = 0;
      last_miss_cycle[t] = -1;
    end
    foreach (q_now[p]) q_now[p].valid = 0;
    fence_now.valid = 0;
    rsp_now.valid   = 0;
    drive();
  end

  function automatic void drive();
    sfence_t none;
    rst_n <= (in_reset == 0);
    xlat_satp <= {satp_now[1], satp_now[0]};
    xlat_priv <= {priv_now[1], priv_now[0]};
    xlat_sum <= {sum_now[1], sum_now[0]};
    xlat_mxr <= {mxr_now[1], mxr_now[0]};
    for (int p = 0; p < 3; p++) begin
      tlb_lookup_valid_s2[p] <= q_now[p].valid;
      tlb_lookup_thread_s2[p] <= q_now[p].valid ? 1'(q_now[p].thread) : 1'($urandom);
      tlb_lookup_va_s2[64*p+:64] <= q_now[p].valid ? q_now[p].va : {$urandom, $urandom};
      tlb_lookup_read_s2[p] <= q_now[p].valid ? q_now[p].read : 1'($urandom);
      tlb_lookup_write_s2[p] <= q_now[p].valid ? q_now[p].write : 1'($urandom);
    end
    sfence_valid <= fence_now.valid;
    sfence_thread <= 1'(fence_now.thread);
    sfence_va_valid <= fence_now.va_valid;
    sfence_va <= fence_now.va;
    sfence_asid_valid <= fence_now.asid_valid;
    sfence_asid <= fence_now.asid;
    ptw_rsp_valid <= rsp_now.valid;
    ptw_rsp_thread <= 1'(rsp_now.thread);
    ptw_rsp_pte <= rsp_now.pte;
    ptw_rsp_level <= 2'(rsp_now.level);
    ptw_rsp_fault <= 2'(rsp_now.fault);
    ptw_req_ready <= (in_reset == 0) && ($urandom_range(0, 3) != 0);
  endfunction

  always @(posedge clk) begin
    lookup_t r[3];
    bit [63:0] satp_in[2];
    bit [1:0] priv_in[2];
    bit sum_in[2];
    bit mxr_in[2];
    bit this_reset;
    bit start_reset;

    this_reset = (rst_n !== 1'b1);
    for (int t = 0; t < 2; t++) begin
      satp_in[t] = xlat_satp[64*t+:64];
      priv_in[t] = xlat_priv[2*t+:2];
      sum_in[t]  = xlat_sum[t];
      mxr_in[t]  = xlat_mxr[t];
    end

    // check and step the models for the cycle that ends here
    if (this_reset) begin
      if (ptw_req_valid !== 1'b0) fail("ptw_req_valid high in reset");
      if (model.rsp_q.valid) note("reset drops a registered response");
      model.reset();
      walker.reset();
      for (int t = 0; t < 2; t++) begin
        model.satp_q[t] = satp_in[t];
        model.priv_q[t] = priv_in[t];
        model.sum_q[t] = sum_in[t];
        model.mxr_q[t] = mxr_in[t];
        last_miss_cycle[t] = -1;
        unfenced[t] = 0;
      end
      waiting.delete();
      foreach (on_port[p]) on_port[p] = null;
    end else begin
      check_cycle(q_now, r);
      for (int t = 0; t < 2; t++) begin
        if (tlb_walk_done[t] === 1'b1) begin
          last_miss_cycle[t] = -1;
          foreach (waiting[i])
          if (waiting[i].thread == t && waiting[i].parked) begin
            waiting[i].parked   = 0;
            waiting[i].ready_at = cycle + $urandom_range(1, 4);
          end
        end
        if (last_miss_cycle[t] >= 0 && cycle - last_miss_cycle[t] > 600)
          fail($sformatf(
               "thread %0d missed in cycle %0d and saw no walk done", t, last_miss_cycle[t]));
      end
      for (int p = 0; p < 3; p++) begin
        if (!q_now[p].valid) continue;
        cover_lookup(p, q_now[p], r[p]);
        if (tlb_miss_s2[p] === 1'b1) begin
          on_port[p].parked = 1;
          waiting.push_back(on_port[p]);
          if (last_miss_cycle[q_now[p].thread] < 0) last_miss_cycle[q_now[p].thread] = cycle;
        end else begin
          lookups_done++;
        end
        on_port[p] = null;
      end
      if (ptw_req_valid === 1'b1 && ptw_req_ready === 1'b1) begin
        walker.accept(cycle, ptw_req_thread, ptw_req_vpn, ptw_req_satp);
        if (model.walks[ptw_req_thread].stale) note("walk stale before acceptance");
      end
      if (rsp_now.valid && model.walks[rsp_now.thread].state == WALK_ACCEPTED &&
          !model.walks[rsp_now.thread].stale && advancing(
              rsp_now.thread, satp_in, priv_in, sum_in, mxr_in
          ))
        note("walk made stale in the cycle its response was presented");

      // the response presented last cycle acts in this one
      if (model.rsp_q.valid && model.walks[model.rsp_q.thread].state == WALK_ACCEPTED) begin
        int t;
        bit late;
        bit by_fence;
        t = model.rsp_q.thread;
        late = !model.walks[t].stale && advancing(t, satp_in, priv_in, sum_in, mxr_in);
        by_fence = model.walks[t].stale ? model.walks[t].stale_cause == 1 :
            fence_now.valid && fence_now.thread == t;
        if (late) note("walk made stale in its response cycle");
        if (model.walks[t].stale || late) begin
          note(model.rsp_q.fault == WALK_OK ? "stale leaf dropped" : "stale fault dropped");
          note(by_fence ? "walk outlived a fence" : "walk outlived a control change");
          if (change_pending && change_thread == t) note("response in the cycle of a PTE change");
        end else if (model.rsp_q.fault == WALK_OK && model.rsp_q.level > 0 && superpage_misaligned(
                model.rsp_q.pte, model.rsp_q.level
            ))
          note("misaligned superpage held as page fault");
      end
      if (tracing()) trace(r, satp_in, priv_in, sum_in, mxr_in);
      if (fence_now.valid && !fence_now.va_valid && !fence_now.asid_valid && unfenced[fence_now.thread] &&
          cycle >= full_fence_at[fence_now.thread])
        unfenced[fence_now.thread] = 0;
      model.step(cycle, q_now, r, fence_now, rsp_now, ptw_req_valid === 1'b1, ptw_req_thread,
                 ptw_req_ready === 1'b1, satp_in, priv_in, sum_in, mxr_in);
      if (tracing()) begin
        if (model.installed_entry >= 0)
          $display(
              "[%0d] model installs entry %0d (rule %0d) t%0d vpn=%h level=%0d",
              cycle,
              model.installed_entry,
              model.install_rule,
              model.entries[model.installed_entry].thread,
              model.entries[model.installed_entry].vpn,
              model.entries[model.installed_entry].level
          );
        foreach (model.fenced[i])
        if (model.fenced[i]) $display("[%0d] model fences entry %0d", cycle, i);
      end
      if (model.installed_entry >= 0) note($sformatf("install rule %0d", model.install_rule));
      if (model.install_beat_fence) note("install and sibling fence on one entry");
      if (model.overlap_dropped > 0) note("install dropped an overlapping entry");
      for (int p = 0; p < 3; p++)
      if (q_now[p].valid && r[p].entry >= 0 && model.fenced[r[p].entry])
        note("lookup on an entry fenced in the same cycle");
      if (model.response_kind == 3) note("leaf recheck fault");
      if (model.stray_response) note("stray response ignored");
      if (model.stray_beside_capture) note("stray response beside a captured walk");
      for (int t = 0; t < 2; t++) begin
        int p;
        p = model.capture_port[t];
        if (p < 0) continue;
        if (tracing())
          $display(
              "[%0d] model captures t%0d vpn=%h from port %0d (start %0d, %0d candidates)",
              cycle,
              t,
              model.walks[t].vpn,
              p,
              model.capture_start[t],
              model.capture_candidates[t]
          );
        note($sformatf("capture won by port %0d", p));
        if (model.capture_candidates[t] > 1 && model.capture_start[t] == p)
          note($sformatf("rotation gives port %0d a contended capture", p));
        if (model.capture_from_waiting[t]) note("waiting miss starts a walk");
        if (model.capture_from_waiting[t] && !model.any_miss)
          note("waiting miss starts a walk with no lookup miss");
        if (p == 2 && model.capture_loads_missing[t])
          note("store port wins a capture while both load pipes miss");
      end
      if (model.waits_cleared_by_advance > 0) note("waiting miss cleared by an advance");
      if (model.waits_cleared_by_capture > 0) note("waiting miss cleared by an equal capture");
      if (model.waits_replaced > 0) note("waiting miss replaced by a newer miss");
      if (model.count(1) > 0 && model.count(0) >= THREAD_MAX)
        note("thread 0 at its limit beside thread 1");
      if (change_pending) begin
        foreach (change_slots[i]) ref_model.tables[change_thread].mem[change_slots[i]] = change_pte;
        change_pending = 0;
      end
      foreach (waiting[i])
      if (cycle - waiting[i].born > STARVE_LIMIT) begin
        fail($sformatf(
             "op %0d t%0d va=%h waited since cycle %0d",
             waiting[i].id,
             waiting[i].thread,
             waiting[i].va,
             waiting[i].born
             ));
        waiting.delete(i);
        break;
      end
    end
    first_after_reset = 0;
    cycle++;

    // phases
    if (cycle == CYCLES / 3) begin
      pressure = 1;
      recent[1].delete();
      for (int i = 0; i < 6; i++)
      recent[1].push_back(page_va(builder.global_pages[1][i%builder.global_pages[1].size()]));
      for (int i = 0; i < 4; i++)
      recent[1].push_back(page_va(builder.spaces[1][0].pages[$urandom_range(4, 60)]));
      fence_per_mille = 0;
      xlat_per_mille  = 0;
      for (int t = 0; t < 2; t++) begin
        cur_space[t] = 1 - t;
        satp_now[t]  = satp_pack(builder.spaces[t][1-t].satp);
        priv_now[t]  = PRIV_S;
        sum_now[t]   = 1;
      end
    end
    if (cycle == CYCLES / 3 + 400) pressure = 2;
    if (cycle == CYCLES / 3 + 2600) pressure = 3;
    if (cycle == CYCLES / 3 + 3600) begin
      pressure = 0;
      fence_per_mille = 12;
      xlat_per_mille = 8;
    end
    if (cycle == 2 * CYCLES / 3) begin
      walker.long_percent = 50;
      fence_per_mille = 30;
      xlat_per_mille = 20;
    end
    if (cycle >= CYCLES) finish();

    // resets in mid-traffic, some in the response cycle of a registered response
    start_reset = $urandom_range(0, 3999) == 0;
    if (model.rsp_q.valid && $urandom_range(0, 1999) == 0) start_reset = 1;
    if (in_reset > 0) begin
      in_reset--;
      if (in_reset == 0) first_after_reset = 1;
    end else if (!pressure && start_reset) begin
      in_reset = $urandom_range(1, 4);
      note("reset in traffic");
    end

    // next cycle's inputs
    fence_now.valid = 0;
    rsp_now.valid   = 0;
    if (in_reset == 0) begin
      for (int t = 0; t < 2; t++) if ($urandom_range(0, 999) < xlat_per_mille) change_xlat(t);
      if ($urandom_range(0, 999) < fence_per_mille) fence_now = make_fence();
      if (!pressure && $urandom_range(0, 249) == 0) remap_unfenced();
      for (int t = 0; t < 2; t++) begin
        if (unfenced[t] && cycle >= full_fence_at[t] && !fence_now.valid && !change_pending) begin
          fence_now.valid = 1;
          fence_now.thread = t;
          fence_now.va_valid = 0;
          fence_now.asid_valid = 0;
          fence_now.va = '0;
          fence_now.asid = '0;
        end
      end
      rsp_now = walker.respond(cycle);

      // A stray response for a thread with no walk in progress is ignored in its response cycle.
      if (!rsp_now.valid && $urandom_range(0, 199) == 0) begin
        int t;
        t = $urandom_range(0, 1);
        if (model.walks[t].state == WALK_IDLE) begin
          rsp_now.valid = 1;
          rsp_now.thread = t;
          rsp_now.pte = {$urandom, $urandom} | 64'h0c7;
          rsp_now.level = $urandom_range(0, 2);
          rsp_now.fault = $urandom_range(0, 3);
          rsp_now.injected = 0;
        end
      end

      // A full TLB may take the install's victim from the sibling, so fence that entry in the
      // response cycle, which is the next one for the response the model has registered.
      if (model.rsp_q.valid && !fence_now.valid && (pressure == 0 || pressure == 3) && $urandom_range(
              0, 1
          ) == 0) begin
        int rule;
        int v;
        v = model.victim(model.rsp_q.thread, rule);
        if (rule == 3 && model.entries[v].valid && model.entries[v].thread != model.rsp_q.thread) begin
          fence_now.valid = 1;
          fence_now.thread = model.entries[v].thread;
          fence_now.va_valid = 1;
          fence_now.asid_valid = 0;
          fence_now.va = {model.entries[v].vpn, 12'd0};
          fence_now.asid = '0;
          note("sibling fence beside a response");
        end
      end
    end
    for (int p = 0; p < 3; p++) begin
      q_now[p].valid = 0;
      if (in_reset != 0) continue;
      foreach (waiting[i]) begin
        if (waiting[i].port == p && !waiting[i].parked && waiting[i].ready_at <= cycle) begin
          on_port[p] = waiting[i];
          waiting.delete(i);
          break;
        end
      end
      if (on_port[p] == null && (first_after_reset || $urandom_range(0, 99) < busy_percent)) begin
        on_port[p] = new_op(p);
        if (!first_after_reset && (waiting_of(
                on_port[p].thread
            ) >= 8 || window_full(
                on_port[p].thread
            )))
          on_port[p] = null;
      end
      if (on_port[p] != null) begin
        q_now[p].valid = 1;
        q_now[p].thread = on_port[p].thread;
        q_now[p].va = on_port[p].va;
        q_now[p].read = on_port[p].read;
        q_now[p].write = on_port[p].write;
      end
    end
    drive();
  end

  // END OF TEST
  function automatic void finish();
    string required[$];
    required = '{
        "global hit",
        "global hit under another ASID",
        "ASID hit",
        "fault U on S page",
        "fault S on U page",
        "fault read without R",
        "fault write without W",
        "fault A clear",
        "fault D clear",
        "fault non-canonical",
        "fault PPN beyond PA",
        "held page fault",
        "held access fault",
        "bare access fault",
        "bare hit",
        "AMO lookup",
        "MXR read of execute-only page",
        "S access to U page with SUM",
        "lookup in first cycle after reset",
        "reset in traffic",
        "install rule 1",
        "install rule 2",
        "install rule 3",
        "stale leaf dropped",
        "stale fault dropped",
        "leaf recheck fault",
        "pte change",
        "sfence va=0 asid=0",
        "sfence va=0 asid=1",
        "sfence va=1 asid=0",
        "sfence va=1 asid=1",
        "thread 0 at its limit beside thread 1",
        "satp change",
        "privilege change",
        "walk outlived a fence",
        "walk outlived a control change",
        "lookup on an entry fenced in the same cycle",
        "root outside memory",
        "walk stale before acceptance",
        "misaligned superpage held as page fault",
        "install and sibling fence on one entry",
        "remap without a fence",
        "install dropped an overlapping entry",
        "reset drops a registered response",
        "walk made stale in the cycle its response was presented",
        "walk made stale in its response cycle",
        "stray response ignored",
        "stray response beside a captured walk",
        "capture won by port 0",
        "capture won by port 1",
        "capture won by port 2",
        "rotation gives port 0 a contended capture",
        "rotation gives port 1 a contended capture",
        "rotation gives port 2 a contended capture",
        "waiting miss starts a walk",
        "waiting miss starts a walk with no lookup miss",
        "store port wins a capture while both load pipes miss",
        "waiting miss cleared by an advance",
        "waiting miss cleared by an equal capture",
        "waiting miss replaced by a newer miss"
    };
    foreach (hits_by_level[l]) $display("hits at level %0d: %0d", l, hits_by_level[l]);
    foreach (covered[k]) $display("cover %s: %0d", k, covered[k]);
    foreach (hits_by_level[l])
    if (hits_by_level[l] == 0) fail($sformatf("no hit on a level %0d page", l));
    foreach (required[i])
    if (!covered.exists(required[i])) fail($sformatf("cover point never reached: %s", required[i]));
    $display("lookups completed %0d, lookup coverage %0.1f%%", lookups_done, cg.get_coverage());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endfunction

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WATCHDOG);
  end

endmodule
