class lk_ptw_walk;
  bit busy;
  longint due;
  bit [63:0] pte;
  int level;
  int fault;
  bit [35:0] vpn;
  bit held;  // answered once the env releases it, or at the hold limit
  bit outlived;  // the thread's levels changed while the walk was open
endclass

class lk_ptw_model;
  localparam bit [39:0] TABLE_BASE = 40'hF0_0000_0000;
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_G = 5;

  virtual lk_ptw_if vif;
  lk_mem mem;

  // SETTINGS
  int latency = 12;
  int req_stall_pct = 0;
  int extra_delay_max = 0;  // random cycles added to each walk
  // A leaf with reserved bits or a misaligned superpage faults in the walker, as the
  // privileged specification has it. Clear this to hand such leaves to the LSU,
  // whose own leaf check must then raise the fault.
  bit check_leaf = 1;
  bit [39:0] refused_pages[$];  // 4 KiB pages whose PTE reads are refused
  int pte_faults[bit [39:0]];  // PTE addresses whose read ends the walk with this fault
  int hold_pct = 0;  // walks held until the env releases them
  int hold_max = 1000;

  // STATE
  longint now;
  bit [39:0] next_table = TABLE_BASE;
  lk_ptw_walk walks[LK_THREADS];
  bit req_ready_q;
  int rsp_thread;  // thread answered in the current cycle, or -1
  int count[string];
  int errors;
  bit injected;  // the last walk ended on an entry of pte_faults

  function new(virtual lk_ptw_if vif, lk_mem mem);
    this.vif = vif;
    this.mem = mem;
    for (int t = 0; t < LK_THREADS; t++) walks[t] = new();
    reset_state();
  endfunction

  function void fail(string msg);
    errors++;
    $error("cycle %0d: walker model: %s", lk_cycle, msg);
  endfunction

  function void bump(string name);
    if (count.exists(name)) count[name]++;
    else count[name] = 1;
  endfunction

  // PAGE TABLES
  function bit [43:0] new_table();
    bit [43:0] ppn = 44'(next_table >> 12);
    for (int offset = 0; offset < 4096; offset += 64)
    mem.write_line(40'(next_table + offset) >> 6, '1, '0);
    next_table += 4096;
    return ppn;
  endfunction

  function bit [63:0] satp(int mode, bit [15:0] asid, bit [43:0] root_ppn);
    return {4'(mode), asid, root_ppn};
  endfunction

  function int levels_of(int mode);
    return mode == LK_SATP_SV48 ? 4 : 3;
  endfunction

  // Address of the PTE for va at level, with tables created on the way down.
  function bit [39:0] entry_addr(bit [43:0] root_ppn, int mode, bit [47:0] va, int level);
    bit [55:0] table_pa = {root_ppn, 12'h0};
    bit [39:0] addr;
    bit [63:0] pte;
    for (int i = levels_of(mode) - 1; i > level; i--) begin
      addr = 40'(table_pa) + 40'(va[12+i*9+:9]) * 8;
      pte  = mem.read_dword(addr);
      if (!pte[PTE_V]) begin
        pte = {10'h0, new_table(), 2'b00, 8'h01};
        mem.write_dword(addr, 8'hff, pte);
      end else if (pte[PTE_R] || pte[PTE_X]) begin
        fail($sformatf("map of va %h at level %0d meets a leaf at level %0d", va, level, i));
      end
      table_pa = {pte[53:10], 12'h0};
    end
    return 40'(table_pa) + 40'(va[12+level*9+:9]) * 8;
  endfunction

  function void map(bit [43:0] root_ppn, int mode, bit [47:0] va, bit [39:0] pa, int level,
                    bit [7:0] flags);
    map_pte(root_ppn, mode, va, level, {10'h0, 16'h0, pa[39:12], 2'b00, flags});
  endfunction

  // Any PTE at all, for leaves that must fault.
  function void map_pte(bit [43:0] root_ppn, int mode, bit [47:0] va, int level, bit [63:0] pte);
    if (level >= levels_of(mode)) begin
      fail($sformatf("map at level %0d under satp mode %0d", level, mode));
      return;
    end
    mem.write_dword(entry_addr(root_ppn, mode, va, level), 8'hff, pte);
  endfunction

  function bit refused(bit [55:0] pa);
    if (pa >= 56'h100_0000_0000) return 1;
    foreach (refused_pages[i]) if (refused_pages[i][39:12] == pa[39:12]) return 1;
    return 0;
  endfunction

  // WALK
  function int walk(bit [43:0] root_ppn, int mode, bit [35:0] vpn, output bit [63:0] leaf,
                    output int level);
    bit [55:0] table_pa = {root_ppn, 12'h0};
    bit [55:0] addr;
    bit [63:0] pte;
    bit global_seen = 0;
    leaf = '0;
    level = 0;
    injected = 0;
    if (mode != LK_SATP_SV39 && mode != LK_SATP_SV48) return LK_PTW_PAGE_FAULT;
    for (int i = levels_of(mode) - 1; i >= 0; i--) begin
      addr = table_pa + 56'(vpn[i*9+:9]) * 8;
      if (refused(addr)) return LK_PTW_ACCESS_FAULT;
      if (pte_faults.exists(addr[39:0])) begin
        injected = 1;
        return pte_faults[addr[39:0]];
      end
      pte = mem.read_dword(addr[39:0]);
      global_seen |= pte[PTE_G];
      if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W])) return LK_PTW_PAGE_FAULT;
      if (pte[PTE_R] || pte[PTE_X]) begin
        if (check_leaf && (pte[63:54] != 0 || (i > 0 && (pte[53:10] & ((44'h1 << (i * 9)) - 1)) != 0))) begin
          return LK_PTW_PAGE_FAULT;
        end
        leaf = pte;
        leaf[PTE_G] = global_seen;
        level = i;
        return LK_PTW_OK;
      end
      if (pte[63:54] != 0) return LK_PTW_PAGE_FAULT;
      table_pa = {pte[53:10], 12'h0};
    end
    return LK_PTW_PAGE_FAULT;
  endfunction

  // True when a walk finds a leaf that the LSU's leaf and PPN checks accept. The
  // permission bits are not judged.
  function bit translate(bit [43:0] root_ppn, int mode, bit [47:0] va, output bit [39:0] pa);
    bit [63:0] leaf;
    int level;
    bit [55:0] page_mask;
    pa = '0;
    if (walk(root_ppn, mode, va[47:12], leaf, level) != LK_PTW_OK) return 0;
    if (leaf[63:54] != 0 || leaf[53:38] != 0 || (!leaf[PTE_R] && leaf[PTE_W])) return 0;
    page_mask = (56'h1 << (12 + level * 9)) - 1;
    if ((56'({leaf[53:10], 12'h0}) & page_mask) != 0) return 0;
    pa = 40'(({leaf[53:10], 12'h0} & ~page_mask) | (56'(va) & page_mask));
    return 1;
  endfunction

  // PORT
  function void reset_state();
    foreach (walks[t]) begin
      walks[t].busy = 0;
      walks[t].held = 0;
    end
    req_ready_q = 0;
    rsp_thread  = -1;
  endfunction

  function void drive_idle();
    vif.ptw_req_ready <= 1'b0;
    vif.ptw_rsp_valid <= 1'b0;
    vif.ptw_rsp_thread <= '0;
    vif.ptw_rsp_pte <= '0;
    vif.ptw_rsp_level <= '0;
    vif.ptw_rsp_fault <= '0;
  endfunction

  function void sample ();
    int t;
    bit [63:0] satp_value;
    if (rsp_thread >= 0) walks[rsp_thread].busy = 0;
    if (vif.ptw_req_valid && req_ready_q) begin
      t = vif.ptw_req_thread;
      satp_value = vif.ptw_req_satp;
      if (walks[t].busy) begin
        fail($sformatf("walk request of thread %0d while its walk is open", t));
        return;
      end
      if (satp_value[63:60] != LK_SATP_SV39 && satp_value[63:60] != LK_SATP_SV48) begin
        fail($sformatf("walk request of thread %0d under satp mode %0d", t, satp_value[63:60]));
      end
      walks[t].busy = 1;
      walks[t].due = now + latency + $urandom_range(0, extra_delay_max);
      walks[t].fault =
          walk(satp_value[43:0], satp_value[63:60], vif.ptw_req_vpn, walks[t].pte, walks[t].level);
      bump(
          walks[t].fault == LK_PTW_OK ? "WALK_OK" :
           walks[t].fault == LK_PTW_PAGE_FAULT ? "WALK_PAGE_FAULT" : "WALK_ACCESS_FAULT");
      if (injected) bump("WALK_INJECTED_FAULT");
      walks[t].vpn = vif.ptw_req_vpn;
      walks[t].held = 0;
      walks[t].outlived = 0;
      if (hold_pct != 0 && $urandom_range(99) < hold_pct) begin
        walks[t].held = 1;
        walks[t].due  = now + hold_max;
        bump("WALK_HELD");
      end
    end
  endfunction

  // The testbench changed the thread's levels, so an open walk is of an older
  // generation.
  function void level_changed(int t);
    if (walks[t].busy) walks[t].outlived = 1;
  endfunction

  // Answers a held walk delay cycles after the current one.
  function void answer_held(int t, int delay, string why);
    if (!walks[t].busy || !walks[t].held) return;
    walks[t].held = 0;
    walks[t].due  = now + 1 + delay;
    bump(why);
  endfunction

  function void drive();
    rsp_thread = -1;
    for (int t = 0; t < LK_THREADS; t++) begin
      if (walks[t].busy && walks[t].due <= now + 1 && (rsp_thread < 0 || walks[t].due < walks[rsp_thread].due)) begin
        rsp_thread = t;
      end
    end
    vif.ptw_rsp_valid <= rsp_thread >= 0;
    if (rsp_thread >= 0 && walks[rsp_thread].held) begin
      walks[rsp_thread].held = 0;
      bump("WALK_HELD_TO_LIMIT");
    end
    if (rsp_thread >= 0) begin
      if (walks[rsp_thread].outlived) bump("WALK_AFTER_LEVEL_CHANGE");
      vif.ptw_rsp_thread <= LK_TID_W'(rsp_thread);
      vif.ptw_rsp_pte <= walks[rsp_thread].pte;
      vif.ptw_rsp_level <= LK_PTW_LEVEL_W'(walks[rsp_thread].level);
      vif.ptw_rsp_fault <= LK_PTW_FAULT_W'(walks[rsp_thread].fault);
    end
    req_ready_q = $urandom_range(0, 99) >= req_stall_pct;
    vif.ptw_req_ready <= req_ready_q;
  endfunction

  task run();
    drive_idle();
    fork
      forever begin
        @(negedge vif.rst_n);
        drive_idle();
      end
    join_none
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        reset_state();
        drive_idle();
      end else begin
        sample ();
        drive();
      end
    end
  endtask

  function bit idle();
    foreach (walks[t]) if (walks[t].busy) return 0;
    return 1;
  endfunction

  function void report();
    string line = "walker model:";
    foreach (count[name]) line = {line, $sformatf(" %s %0d", name, count[name])};
    $display("%s", line);
    if (errors != 0) $error("walker model: %0d protocol errors", errors);
  endfunction
endclass
