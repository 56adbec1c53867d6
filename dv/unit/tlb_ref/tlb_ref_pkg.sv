// Sv39 and Sv48 translation reference, walker partner and a state model of the data TLB.
package tlb_ref_pkg;

  // PTE FIELDS
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  localparam int PA_BITS = 40;
  localparam int PPN_BITS = PA_BITS - 12;

  // satp modes, privilege and causes as the RISC-V privileged specification numbers them
  localparam bit [3:0] MODE_BARE = 4'd0;
  localparam bit [3:0] MODE_SV39 = 4'd8;
  localparam bit [3:0] MODE_SV48 = 4'd9;
  localparam bit [1:0] PRIV_U = 2'd0;
  localparam bit [1:0] PRIV_S = 2'd1;
  localparam bit [1:0] PRIV_M = 2'd3;
  localparam int CAUSE_LD_ACCESS = 5;
  localparam int CAUSE_ST_ACCESS = 7;
  localparam int CAUSE_LD_PAGE = 13;
  localparam int CAUSE_ST_PAGE = 15;

  // Walk outcome as the walker port carries it
  localparam int WALK_OK = 0;
  localparam int WALK_PAGE_FAULT = 1;
  localparam int WALK_ACCESS_FAULT = 2;

  typedef struct {
    int        fault;  // WALK_*
    bit [63:0] pte;
    int        level;  // 0 for a 4K leaf up to 3 for a 512G leaf
  } walk_t;

  typedef struct {
    bit        fault;
    int        cause;
    bit [63:0] tval;
    bit [39:0] pa;
  } xlat_t;

  typedef struct {
    bit [3:0]  mode;
    bit [15:0] asid;
    bit [43:0] ppn;
  } satp_t;

  function automatic bit [63:0] satp_pack(satp_t s);
    return {s.mode, s.asid, s.ppn};
  endfunction

  function automatic satp_t satp_unpack(bit [63:0] v);
    satp_t s;
    s.mode = v[63:60];
    s.asid = v[59:44];
    s.ppn  = v[43:0];
    return s;
  endfunction

  function automatic int mode_levels(bit [3:0] mode);
    return (mode == MODE_SV48) ? 4 : 3;
  endfunction

  function automatic bit [8:0] vpn_index(bit [63:0] va, int level);
    return va[12+9*level+:9];
  endfunction

  function automatic bit [43:0] pte_ppn(bit [63:0] pte);
    return pte[53:10];
  endfunction

  function automatic bit [63:0] make_pte(bit [43:0] ppn, bit [7:0] flags);
    return {10'd0, ppn, 2'd0, flags};
  endfunction

  function automatic bit is_canonical(bit [3:0] mode, bit [63:0] va);
    int top;
    top = (mode == MODE_SV48) ? 47 : 38;
    for (int b = top + 1; b < 64; b++) if (va[b] != va[top]) return 0;
    return 1;
  endfunction

  // Leaf permission rules, in the order the privileged specification checks them
  // An AMO both reads and writes. Anything that does not write reads.
  function automatic bit leaf_permits(bit [63:0] pte, bit is_read, bit is_store, bit [1:0] priv,
                                      bit sum, bit mxr);
    bit readable;
    if (priv == PRIV_U && !pte[PTE_U]) return 0;
    if (priv == PRIV_S && pte[PTE_U] && !sum) return 0;
    readable = pte[PTE_R] || (mxr && pte[PTE_X]);
    if ((is_read || !is_store) && !readable) return 0;
    if (is_store && !pte[PTE_W]) return 0;
    if (!pte[PTE_A]) return 0;
    if (is_store && !pte[PTE_D]) return 0;
    return 1;
  endfunction

  function automatic bit superpage_misaligned(bit [63:0] pte, int level);
    bit [43:0] ppn;
    ppn = pte_ppn(pte);
    for (int b = 0; b < 9 * level; b++) if (ppn[b]) return 1;
    return 0;
  endfunction

  function automatic bit [39:0] leaf_pa(bit [63:0] pte, int level, bit [63:0] va);
    bit [43:0] ppn;
    bit [55:0] full;
    bit [43:0] low_mask;
    ppn = pte_ppn(pte);
    low_mask = (44'd1 << (9 * level)) - 1;
    full = {((ppn & ~low_mask) | (va[55:12] & low_mask)), va[11:0]};
    return full[39:0];
  endfunction

  // Complete a lookup from a leaf: permissions, superpage alignment, then the PA range
  function automatic xlat_t finish_leaf(bit [63:0] pte, int level, bit [63:0] va, bit is_read,
                                        bit is_store, bit [1:0] priv, bit sum, bit mxr);
    xlat_t r;
    r.fault = 0;
    r.cause = 0;
    r.tval = va;
    r.pa = '0;
    if (!leaf_permits(
            pte, is_read, is_store, priv, sum, mxr
        ) || superpage_misaligned(
            pte, level
        )) begin
      r.fault = 1;
      r.cause = is_store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
      return r;
    end
    if (pte_ppn(pte) >> PPN_BITS != 0) begin
      r.fault = 1;
      r.cause = is_store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
      return r;
    end
    r.pa = leaf_pa(pte, level, va);
    return r;
  endfunction

  // PAGE TABLE MEMORY
  class page_tables;
    bit [63:0] mem[bit [55:0]];
    bit [43:0] next_frame;

    function new(bit [43:0] first_frame);
      next_frame = first_frame;
    endfunction

    function bit [63:0] read(bit [55:0] addr);
      if (mem.exists(addr)) return mem[addr];
      return 64'd0;
    endfunction

    function bit [43:0] alloc_table();
      bit [43:0] ppn;
      ppn = next_frame;
      next_frame++;
      return ppn;
    endfunction

    // Structural walk as the walker performs it. Leaf checks are left to finish_leaf.
    function walk_t walk(bit [3:0] mode, bit [43:0] root, bit [63:0] va);
      walk_t w;
      bit [43:0] table_ppn;
      bit [63:0] pte;
      bit global_seen;
      w.fault = WALK_OK;
      w.pte = '0;
      w.level = 0;
      global_seen = 0;
      table_ppn = root;
      for (int level = mode_levels(mode) - 1; level >= 0; level--) begin
        if (table_ppn >> PPN_BITS != 0) begin
          w.fault = WALK_ACCESS_FAULT;
          return w;
        end
        pte = read({table_ppn, vpn_index(va, level), 3'b000});
        if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || pte[63:54] != 0) begin
          w.fault = WALK_PAGE_FAULT;
          w.pte   = pte;
          w.level = level;
          return w;
        end
        if (pte[PTE_R] || pte[PTE_X]) begin
          w.pte = pte;
          w.pte[PTE_G] = pte[PTE_G] | global_seen;
          w.level = level;
          return w;
        end
        global_seen |= pte[PTE_G];
        table_ppn = pte_ppn(pte);
      end
      w.fault = WALK_PAGE_FAULT;
      return w;
    endfunction

    // Address of the slot that holds the PTE of va at the given level, through existing tables
    function bit find_slot(bit [3:0] mode, bit [43:0] root, bit [63:0] va, int level,
                           output bit [55:0] slot);
      bit [43:0] table_ppn;
      bit [63:0] pte;
      table_ppn = root;
      for (int l = mode_levels(mode) - 1; l > level; l--) begin
        pte = read({table_ppn, vpn_index(va, l), 3'b000});
        if (!pte[PTE_V] || pte[PTE_R] || pte[PTE_W] || pte[PTE_X]) return 0;
        table_ppn = pte_ppn(pte);
      end
      slot = {table_ppn, vpn_index(va, level), 3'b000};
      return 1;
    endfunction

    // Address of the slot that holds the PTE of va at the given level, creating tables above it.
    // Returns 0 when a leaf above or a table at the level is in the way.
    function bit slot_for(bit [3:0] mode, bit [43:0] root, bit [63:0] va, int leaf_level,
                          output bit [55:0] slot);
      bit [43:0] table_ppn;
      bit [63:0] pte;
      bit [55:0] addr;
      table_ppn = root;
      for (int level = mode_levels(mode) - 1; level > leaf_level; level--) begin
        addr = {table_ppn, vpn_index(va, level), 3'b000};
        pte  = read(addr);
        if (!pte[PTE_V]) begin
          if (mem.exists(addr) && pte != 0) return 0;
          pte = make_pte(alloc_table(), 8'h01);
          mem[addr] = pte;
        end else if (pte[PTE_R] || pte[PTE_X] || pte[PTE_W] || pte[PTE_G]) begin
          // a global pointer would make the new page global in every space
          return 0;
        end
        table_ppn = pte_ppn(pte);
        if (table_ppn >> PPN_BITS != 0) return 0;
      end
      slot = {table_ppn, vpn_index(va, leaf_level), 3'b000};
      if (mem.exists(slot) && mem[slot] != 0) return 0;
      return 1;
    endfunction
  endclass

  // One page of an address space, as the generator made it
  typedef struct {
    bit [63:0] va;
    int        level;
    bit [55:0] slot;
    bit        global_page;
  } page_t;

  // ADDRESS SPACES
  class address_space;
    satp_t satp;
    page_t pages[$];

    function new(bit [3:0] mode, bit [15:0] asid, bit [43:0] root);
      satp.mode = mode;
      satp.asid = asid;
      satp.ppn  = root;
    endfunction
  endclass

  // TRANSLATION REFERENCE
  class xlat_ref;
    page_tables tables[2];

    function new();
      tables[0] = new(44'h0_1000);
      tables[1] = new(44'h0_9000);
    endfunction

    // Full translation of one access under the present control state of the thread
    function xlat_t translate(int thread, satp_t satp, bit [1:0] priv, bit sum, bit mxr,
                              bit [63:0] va, bit is_read, bit is_store);
      xlat_t r;
      walk_t w;
      r.fault = 0;
      r.cause = 0;
      r.tval  = va;
      r.pa    = va[39:0];
      if (priv == PRIV_M || (satp.mode != MODE_SV39 && satp.mode != MODE_SV48)) begin
        if (va[63:PA_BITS] != 0) begin
          r.fault = 1;
          r.cause = is_store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
        end
        return r;
      end
      if (!is_canonical(satp.mode, va)) begin
        r.fault = 1;
        r.cause = is_store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
        return r;
      end
      w = tables[thread].walk(satp.mode, satp.ppn, va);
      if (w.fault != WALK_OK) begin
        r.fault = 1;
        if (w.fault == WALK_ACCESS_FAULT) r.cause = is_store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
        else r.cause = is_store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
        return r;
      end
      return finish_leaf(w.pte, w.level, va, is_read, is_store, priv, sum, mxr);
    endfunction
  endclass

  // PAGE TABLE GENERATOR
  // Address spaces per thread share ASID numbers with the sibling, so a match that ignores the
  // thread shows up as a wrong PA. Global pages sit below 2^38 and are copied into every space of
  // the thread so that they fit both modes.
  class pt_builder;
    xlat_ref            ref_model;
    address_space       spaces      [2] [$];
    page_t              global_pages[2] [$];
    bit           [8:0] index_pool  [$];

    function new(xlat_ref ref_model);
      this.ref_model = ref_model;
      index_pool = '{9'd0, 9'd1, 9'd2, 9'd255, 9'd256, 9'd510, 9'd511};
    endfunction

    function bit [8:0] pick_index();
      if ($urandom_range(0, 3) == 0) return 9'($urandom);
      return index_pool[$urandom_range(0, index_pool.size()-1)];
    endfunction

    // Random VA aligned to a page of the level, canonical in the mode
    function bit [63:0] random_va(bit [3:0] mode, int level, bit low_half);
      bit [63:0] va;
      int top;
      va = '0;
      for (int l = mode_levels(mode) - 1; l >= level; l--) va[12+9*l+:9] = pick_index();
      top = (mode == MODE_SV48) ? 47 : 38;
      if (low_half) va[top] = 1'b0;
      for (int b = top + 1; b < 64; b++) va[b] = va[top];
      return va;
    endfunction

    function bit [43:0] random_leaf_ppn(int level);
      bit [43:0] ppn;
      ppn = 44'($urandom_range(0, 32'hffff_ffff)) & ((44'd1 << PPN_BITS) - 1);
      ppn = ppn & ~((44'd1 << (9 * level)) - 1);
      return ppn;
    endfunction

    // Leaf with usable permissions most of the time, and every faulting form now and then
    function bit [63:0] random_leaf(int level, bit global_page);
      bit [7:0] flags;
      bit [43:0] ppn;
      bit [63:0] pte;
      int shape;
      ppn = random_leaf_ppn(level);
      flags = 8'h01 | (8'(global_page) << PTE_G);
      flags[PTE_R] = 1'b1;
      flags[PTE_W] = $urandom_range(0, 1);
      flags[PTE_X] = $urandom_range(0, 1);
      flags[PTE_U] = $urandom_range(0, 1);
      flags[PTE_A] = 1'b1;
      flags[PTE_D] = flags[PTE_W] && ($urandom_range(0, 4) != 0);
      pte = make_pte(ppn, flags);
      shape = $urandom_range(0, 19);
      case (shape)
        0: pte[PTE_A] = 1'b0;
        1: pte[PTE_D] = 1'b0;
        2: begin
          pte[PTE_R] = 1'b0;
          pte[PTE_W] = 1'b0;
          pte[PTE_X] = 1'b1;
        end
        3: pte[PTE_R] = 1'b0;  // W without R is reserved when W is set
        4: pte[PTE_V] = 1'b0;
        5: pte[54+$urandom_range(0, 9)] = 1'b1;
        6: if (level > 0) pte[10+$urandom_range(0, 9*level-1)] = 1'b1;
        7: pte[10+PPN_BITS+$urandom_range(0, 43-PPN_BITS)] = 1'b1;
        default: ;
      endcase
      return pte;
    endfunction

    function bit place_in(int thread, address_space space, bit [63:0] va, int level, bit [63:0] pte,
                          bit global_page);
      page_t page;
      bit [55:0] slot;
      if (!ref_model.tables[thread].slot_for(space.satp.mode, space.satp.ppn, va, level, slot))
        return 0;
      ref_model.tables[thread].mem[slot] = pte;
      page.va = va;
      page.level = level;
      page.slot = slot;
      page.global_page = global_page;
      space.pages.push_back(page);
      return 1;
    endfunction

    function void build(int spaces_per_thread, int pages_per_space, int global_per_thread);
      bit [3:0] mode;
      bit [63:0] va;
      bit [63:0] pte;
      int level;
      int placed;
      address_space space;
      for (int t = 0; t < 2; t++) begin
        for (int s = 0; s < spaces_per_thread; s++) begin
          mode  = (s % 2 == 0) ? MODE_SV39 : MODE_SV48;
          space = new(mode, 16'(s * 3 + 1), ref_model.tables[t].alloc_table());
          spaces[t].push_back(space);
        end

        // global pages, the same leaf in every space of the thread
        placed = 0;
        for (int tries = 0; tries < 200 && placed < global_per_thread; tries++) begin
          bit ok;
          level = $urandom_range(0, 2);
          va = random_va(MODE_SV39, level, 1'b1);
          pte = random_leaf(level, 1'b1);
          pte[PTE_V] = 1'b1;
          pte[PTE_A] = 1'b1;
          ok = 1;
          for (int s = 0; s < spaces[t].size(); s++) begin
            bit [55:0] slot;
            if (!ref_model.tables[t].slot_for(
                    spaces[t][s].satp.mode, spaces[t][s].satp.ppn, va, level, slot
                ))
              ok = 0;
          end
          if (!ok) continue;
          for (int s = 0; s < spaces[t].size(); s++)
          void'(place_in(t, spaces[t][s], va, level, pte, 1'b1));
          global_pages[t].push_back(spaces[t][0].pages[$]);
          placed++;
        end

        // private pages, plus a pointer past the PA range now and then
        for (int s = 0; s < spaces[t].size(); s++) begin
          space  = spaces[t][s];
          placed = 0;
          for (
              int tries = 0; tries < 20 * pages_per_space && placed < pages_per_space; tries++
          ) begin
            level = $urandom_range(0, 9);
            level = (level < 5) ? 0 : (level < 7) ? 1 : (level < 9) ? 2 : 3;
            if (space.satp.mode == MODE_SV39 && level == 3) level = 2;
            va = random_va(space.satp.mode, level, $urandom_range(0, 1));
            if (level > 0 && $urandom_range(0, 11) == 0)
              pte = make_pte(44'd1 << (PPN_BITS + $urandom_range(0, 43 - PPN_BITS)), 8'h01);
            else pte = random_leaf(level, 1'b0);
            if (place_in(t, space, va, level, pte, 1'b0)) placed++;
          end
        end
      end
    endfunction
  endclass

  // DATA TLB STATE MODEL
  // Entries, held faults, walks in progress, waiting misses, the registered walker response and
  // the request arbiter, stepped once a cycle.
  typedef struct {
    bit        valid;
    int        thread;
    bit [15:0] asid;
    bit        global_page;
    bit [35:0] vpn;
    int        level;
    bit [27:0] ppn;
    bit        beyond;
    bit [7:0]  flags;
    bit        referenced;
  } entry_t;

  typedef enum int {
    OUT_NONE,
    OUT_HIT,
    OUT_MISS,
    OUT_FAULT
  } outcome_e;

  typedef struct {
    outcome_e  outcome;
    int        cause;
    bit [39:0] pa;
    int        entry;    // matching entry or -1
    int        rule;     // rule of the lookup outcome list that decided, 0 with translation off
  } lookup_t;

  typedef enum int {
    WALK_IDLE,
    WALK_WAITING,  // captured, request not yet accepted
    WALK_ACCEPTED
  } walk_state_e;

  typedef struct {
    walk_state_e state;
    bit [35:0]   vpn;
    bit [63:0]   satp;
    bit          stale;
    int          stale_cause;    // 1 fence, 2 translation control change
    int          capture_cycle;
  } walk_t_state;

  typedef struct {
    bit        valid;
    int        thread;
    bit [63:0] va;
    bit        read;
    bit        write;
  } lookup_req_t;

  typedef struct {
    bit        valid;
    int        thread;
    bit [63:0] pte;
    int        level;
    int        fault;
    bit        injected;  // walker broke its own rules on purpose
  } response_t;

  typedef struct {
    bit        valid;
    int        thread;
    bit        va_valid;
    bit [47:0] va;
    bit        asid_valid;
    bit [15:0] asid;
  } sfence_t;

  localparam int ENTRIES = 48;
  localparam int THREAD_MAX = 40;

  class tlb_model;
    entry_t entries[ENTRIES];
    bit held_valid[2];
    bit [35:0] held_vpn[2];
    bit held_access[2];
    bit held_injected[2];
    walk_t_state walks[2];
    bit done_next[2];  // walk_done pulse due in the next cycle
    response_t rsp_q;  // response presented in the previous cycle, acting in this one

    // waiting misses per thread and lookup port, and the port each thread's capture starts from
    bit wait_valid[2][3];
    bit [35:0] wait_vpn[2][3];
    int start_port[2];

    // registered translation controls, which are the previous cycle's inputs
    bit [63:0] satp_q[2];
    bit [1:0] priv_q[2];
    bit sum_q[2];
    bit mxr_q[2];

    // request port: -1 when nothing was presented and left unaccepted
    int presenting;
    int last_winner;  // 1 after reset, so thread 0 goes first

    // events of the cycle being stepped, kept for coverage
    int installed_entry;
    int install_rule;
    bit stale_response;
    bit response_fault;
    int response_kind;  // 0 installed, 1 held page fault, 2 held access fault, 3 leaf recheck fault
    bit fenced[ENTRIES];  // invalidated by this cycle's fence
    bit install_beat_fence;  // the fence also named the entry this cycle's install took
    int overlap_dropped;  // entries this cycle's install invalidated
    bit stray_response;  // a response ignored for want of an accepted request
    bit stray_beside_capture;  // ... while its thread had a walk captured, not yet accepted
    int capture_port[2];  // winner of this cycle's capture or -1
    int capture_start[2];  // start port the capture searched from
    int capture_candidates[2];
    bit capture_from_waiting[2];  // winner's VPN came from its waiting miss
    bit capture_loads_missing[2];  // both load pipes missed for the thread
    bit any_miss;  // some lookup missed this cycle
    int waits_cleared_by_advance;
    int waits_cleared_by_capture;  // rule 4, equal to the captured VPN
    int waits_replaced;  // rule 3 over a different older waiting miss

    function new();
      reset();
      foreach (satp_q[t]) begin
        satp_q[t] = '0;
        priv_q[t] = PRIV_M;
        sum_q[t]  = 0;
        mxr_q[t]  = 0;
      end
    endfunction

    function void reset();
      foreach (entries[i]) begin
        entries[i].valid = 0;
        entries[i].referenced = 0;
      end
      for (int t = 0; t < 2; t++) begin
        held_valid[t]  = 0;
        walks[t].state = WALK_IDLE;
        walks[t].stale = 0;
        done_next[t]   = 0;
        start_port[t]  = 0;
        for (int p = 0; p < 3; p++) wait_valid[t][p] = 0;
      end
      rsp_q.valid = 0;
      presenting  = -1;
      last_winner = 1;
    endfunction

    function bit xlat_on(int t);
      return (satp_q[t][63:60] == MODE_SV39 || satp_q[t][63:60] == MODE_SV48) && priv_q[t] != PRIV_M;
    endfunction

    function bit entry_matches(int i, int t, bit [63:0] va);
      bit [35:0] mask;
      if (!entries[i].valid || entries[i].thread != t) return 0;
      if (!entries[i].global_page && entries[i].asid != satp_q[t][59:44]) return 0;
      mask = ~((36'd1 << (9 * entries[i].level)) - 1);
      return (entries[i].vpn & mask) == (va[47:12] & mask);
    endfunction

    function int match_index(int t, bit [63:0] va);
      int found;
      found = -1;
      foreach (entries[i]) begin
        if (entry_matches(i, t, va)) begin
          if (found >= 0) $error("TLB model: two entries match va=%h thread %0d", va, t);
          found = i;
        end
      end
      return found;
    endfunction

    function bit entry_permits(int i, int t, bit rd, bit wr);
      bit [7:0] f;
      bit reads;
      f = entries[i].flags;
      reads = !wr || rd;
      if (priv_q[t] == PRIV_U && !f[PTE_U]) return 0;
      if (priv_q[t] == PRIV_S && f[PTE_U] && !sum_q[t]) return 0;
      if (reads && !f[PTE_R] && !(mxr_q[t] && f[PTE_X])) return 0;
      if (wr && !f[PTE_W]) return 0;
      if (!f[PTE_A]) return 0;
      if (wr && !f[PTE_D]) return 0;
      return 1;
    endfunction

    function lookup_t lookup(lookup_req_t q);
      lookup_t r;
      int i;
      bit [43:0] low_mask;
      r.outcome = OUT_NONE;
      r.cause = 0;
      r.pa = '0;
      r.entry = -1;
      r.rule = 0;
      if (!q.valid) return r;
      if (!xlat_on(q.thread)) begin
        if (q.va[63:40] != 0) begin
          r.outcome = OUT_FAULT;
          r.cause   = q.write ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
        end else begin
          r.outcome = OUT_HIT;
          r.pa = q.va[39:0];
        end
        return r;
      end
      i = match_index(q.thread, q.va);
      r.entry = i;
      if (!is_canonical(satp_q[q.thread][63:60], q.va)) begin
        r.outcome = OUT_FAULT;
        r.cause = q.write ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
        r.rule = 1;
      end else if (i >= 0 && !entry_permits(i, q.thread, q.read, q.write)) begin
        r.outcome = OUT_FAULT;
        r.cause = q.write ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
        r.rule = 2;
      end else if (i >= 0 && entries[i].beyond) begin
        r.outcome = OUT_FAULT;
        r.cause = q.write ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
        r.rule = 3;
      end else if (i >= 0) begin
        r.outcome = OUT_HIT;
        low_mask = (44'd1 << (9 * entries[i].level)) - 1;
        r.pa = {((entries[i].ppn & ~low_mask[27:0]) | (q.va[39:12] & low_mask[27:0])), q.va[11:0]};
        r.rule = 4;
      end else if (held_valid[q.thread] && held_vpn[q.thread] == q.va[47:12]) begin
        r.outcome = OUT_FAULT;
        if (held_access[q.thread]) r.cause = q.write ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
        else r.cause = q.write ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
        r.rule = 5;
      end else begin
        r.outcome = OUT_MISS;
        r.rule = 6;
      end
      return r;
    endfunction

    // Request the unit presents in this cycle, from the state at its start
    function int expected_request();
      bit waiting[2];
      if (presenting >= 0) return presenting;
      for (int t = 0; t < 2; t++) waiting[t] = walks[t].state == WALK_WAITING;
      if (waiting[0] && waiting[1]) return 1 - last_winner;
      if (waiting[0]) return 0;
      if (waiting[1]) return 1;
      return -1;
    endfunction

    // Entry an install of thread t takes, from the state at the start of the cycle
    function int victim(int t, output int rule);
      int own;
      int first_clear;
      int first;
      own = 0;
      foreach (entries[i]) if (entries[i].valid && entries[i].thread == t) own++;
      if (own < THREAD_MAX) begin
        foreach (entries[i]) begin
          if (!entries[i].valid) begin
            rule = 2;
            return i;
          end
        end
      end
      rule = (own >= THREAD_MAX) ? 1 : 3;
      first_clear = -1;
      first = -1;
      foreach (entries[i]) begin
        if (rule == 1 && !(entries[i].valid && entries[i].thread == t)) continue;
        if (first < 0) first = i;
        if (first_clear < 0 && !entries[i].referenced) first_clear = i;
      end
      return (first_clear >= 0) ? first_clear : first;
    endfunction

    // Leaf checks of a fresh response with no walker fault: 0 install, 1 held page fault
    function bit leaf_rejected(bit [63:0] pte, int level, bit [3:0] mode);
      if (!pte[PTE_V]) return 1;
      if (!pte[PTE_R] && !pte[PTE_X]) return 1;
      if (pte[PTE_W] && !pte[PTE_R]) return 1;
      if (pte[63:54] != 0) return 1;
      if (level == 3 && mode == MODE_SV39) return 1;
      if (superpage_misaligned(pte, level)) return 1;
      return 0;
    endfunction

    // One cycle. Lookups see the state at the start; everything else lands at the end. The
    // response presented in this cycle (rsp) only acts in the next one.
    function void step(int cycle, lookup_req_t q[3], lookup_t r[3], sfence_t fence, response_t rsp,
                       bit req_valid, int req_thread, bit req_ready, bit [63:0] satp_in[2],
                       bit [1:0] priv_in[2], bit sum_in[2], bit mxr_in[2]);
      bit advance[2];
      bit matched[ENTRIES];
      bit install_now[ENTRIES];
      bit all_set;
      bit any_valid;
      bit busy[2];
      bit [35:0] busy_vpn[2];
      int rule;
      entry_t start[ENTRIES];

      installed_entry = -1;
      install_beat_fence = 0;
      overlap_dropped = 0;
      install_rule = 0;
      stale_response = 0;
      response_fault = 0;
      response_kind = -1;
      stray_response = 0;
      stray_beside_capture = 0;
      any_miss = 0;
      waits_cleared_by_advance = 0;
      waits_cleared_by_capture = 0;
      waits_replaced = 0;
      start = entries;

      // a walk is in progress from the cycle after its capture through its response cycle
      for (int t = 0; t < 2; t++) begin
        busy[t] = walks[t].state != WALK_IDLE;
        busy_vpn[t] = walks[t].vpn;
      end
      foreach (matched[i]) begin
        matched[i] = 0;
        install_now[i] = 0;
        fenced[i] = 0;
      end

      // generation advances of this cycle
      for (int t = 0; t < 2; t++) begin
        advance[t] = (fence.valid && fence.thread == t) || satp_in[t] != satp_q[t] ||
            priv_in[t] != priv_q[t] || sum_in[t] != sum_q[t] || mxr_in[t] != mxr_q[t];
        if (advance[t] && walks[t].state != WALK_IDLE && !walks[t].stale) begin
          walks[t].stale = 1;
          walks[t].stale_cause = (fence.valid && fence.thread == t) ? 1 : 2;
        end
      end

      // referenced bits from this cycle's lookups
      for (int p = 0; p < 3; p++)
      if (q[p].valid && xlat_on(q[p].thread) && r[p].entry >= 0) matched[r[p].entry] = 1;

      // registered walker response, judged against the walks at the start of its response cycle
      for (int t = 0; t < 2; t++) done_next[t] = 0;
      if (rsp_q.valid && walks[rsp_q.thread].state != WALK_ACCEPTED) begin
        stray_response = 1;
        stray_beside_capture = walks[rsp_q.thread].state == WALK_WAITING;
      end
      if (rsp_q.valid && walks[rsp_q.thread].state == WALK_ACCEPTED) begin
        int t;
        response_t rsp_act;
        rsp_act = rsp_q;
        t = rsp_act.thread;
        done_next[t] = 1;
        if (walks[t].stale) begin
          stale_response = 1;
        end else if (rsp_act.fault != WALK_OK) begin
          held_valid[t] = 1;
          held_vpn[t] = walks[t].vpn;
          held_access[t] = rsp_act.fault != WALK_PAGE_FAULT;
          held_injected[t] = rsp_act.injected;
          response_kind = held_access[t] ? 2 : 1;
        end else if (leaf_rejected(rsp_act.pte, rsp_act.level, walks[t].satp[63:60])) begin
          held_valid[t] = 1;
          held_vpn[t] = walks[t].vpn;
          held_access[t] = 0;
          held_injected[t] = rsp_act.injected;
          response_kind = 3;
        end else begin
          int v;
          v = victim(t, rule);
          install_rule = rule;
          installed_entry = v;
          install_now[v] = 1;
          entries[v].valid = 1;
          entries[v].thread = t;
          entries[v].asid = walks[t].satp[59:44];
          entries[v].global_page = rsp_act.pte[PTE_G];
          entries[v].vpn = walks[t].vpn;
          entries[v].level = rsp_act.level;
          entries[v].ppn = rsp_act.pte[37:10];
          entries[v].beyond = rsp_act.pte[53:38] != 0;
          entries[v].flags = rsp_act.pte[7:0];
          response_kind = 0;

          // an install drops every other entry of the thread that could match the same VA
          foreach (entries[i]) begin
            int top;
            bit [35:0] mask;
            if (i == v || !entries[i].valid || entries[i].thread != t) continue;
            if (!entries[i].global_page && !entries[v].global_page &&
                entries[i].asid != entries[v].asid)
              continue;
            top  = (entries[i].level > entries[v].level) ? entries[i].level : entries[v].level;
            mask = ~((36'd1 << (9 * top)) - 1);
            if ((entries[i].vpn & mask) != (entries[v].vpn & mask)) continue;
            entries[i].valid = 0;
            overlap_dropped++;
          end
        end
        walks[t].state = WALK_IDLE;
        walks[t].stale = 0;
      end

      // request handshake
      if (req_valid) begin
        if (req_ready) begin
          walks[req_thread].state = WALK_ACCEPTED;
          last_winner = req_thread;
          presenting = -1;
        end else begin
          presenting = req_thread;
        end
      end

      for (int p = 0; p < 3; p++) if (q[p].valid && r[p].outcome == OUT_MISS) any_miss = 1;

      // walk capture, rotating from the thread's start port, then its waiting misses
      for (int t = 0; t < 2; t++) begin
        bit miss_now[3];
        bit [35:0] captured;
        int winner;
        for (int p = 0; p < 3; p++)
        miss_now[p] = q[p].valid && q[p].thread == t && r[p].outcome == OUT_MISS;
        winner = -1;
        captured = '0;
        capture_start[t] = start_port[t];
        capture_candidates[t] = 0;
        capture_from_waiting[t] = 0;
        capture_loads_missing[t] = miss_now[0] && miss_now[1];
        if (!busy[t]) begin
          for (int k = 0; k < 3; k++) begin
            int p;
            p = (start_port[t] + k) % 3;
            if (!miss_now[p] && !wait_valid[t][p]) continue;
            capture_candidates[t]++;
            if (winner < 0) winner = p;
          end
        end
        capture_port[t] = winner;
        if (winner >= 0) begin
          capture_from_waiting[t] = !miss_now[winner];
          captured = miss_now[winner] ? q[winner].va[47:12] : wait_vpn[t][winner];
          walks[t].state = WALK_WAITING;
          walks[t].vpn = captured;
          walks[t].satp = satp_q[t];
          walks[t].stale = advance[t];
          walks[t].stale_cause = (fence.valid && fence.thread == t) ? 1 : 2;
          walks[t].capture_cycle = cycle;
          start_port[t] = (winner + 1) % 3;
        end

        // waiting misses, first rule wins
        for (int p = 0; p < 3; p++) begin
          bit shares;
          shares = miss_now[p] && ((busy[t] && q[p].va[47:12] == busy_vpn[t]) ||
                                   (winner >= 0 && q[p].va[47:12] == captured));
          if (advance[t]) begin
            if (wait_valid[t][p]) waits_cleared_by_advance++;
            wait_valid[t][p] = 0;
          end else if (p == winner) begin
            wait_valid[t][p] = 0;
          end else if (miss_now[p] && !shares) begin
            if (wait_valid[t][p] && wait_vpn[t][p] != q[p].va[47:12]) waits_replaced++;
            wait_valid[t][p] = 1;
            wait_vpn[t][p]   = q[p].va[47:12];
          end else if (winner >= 0 && wait_valid[t][p] && wait_vpn[t][p] == captured) begin
            waits_cleared_by_capture++;
            wait_valid[t][p] = 0;
          end
        end
      end

      // held faults drop on an advance
      for (int t = 0; t < 2; t++) if (advance[t]) held_valid[t] = 0;

      // fence, against the state at the start of the cycle; an install of the other thread wins
      if (fence.valid) begin
        foreach (start[i]) begin
          bit [35:0] mask;
          if (!start[i].valid || start[i].thread != fence.thread) continue;
          if (fence.asid_valid && (start[i].global_page || start[i].asid != fence.asid)) continue;
          mask = ~((36'd1 << (9 * start[i].level)) - 1);
          if (fence.va_valid && (start[i].vpn & mask) != (fence.va[47:12] & mask)) continue;
          if (install_now[i]) begin
            install_beat_fence = 1;
            continue;
          end
          entries[i].valid = 0;
          entries[i].referenced = 0;
          fenced[i] = 1;
        end
      end

      // not-recently-used bits
      all_set   = 1;
      any_valid = 0;
      foreach (entries[i]) begin
        if (!entries[i].valid) begin
          entries[i].referenced = 0;
          continue;
        end
        any_valid = 1;
        entries[i].referenced = entries[i].referenced | matched[i] | install_now[i];
        if (!entries[i].referenced) all_set = 0;
      end
      if (any_valid && all_set)
        foreach (entries[i])
        entries[i].referenced = entries[i].valid && (matched[i] || install_now[i]);

      for (int t = 0; t < 2; t++) begin
        satp_q[t] = satp_in[t];
        priv_q[t] = priv_in[t];
        sum_q[t]  = sum_in[t];
        mxr_q[t]  = mxr_in[t];
      end
      rsp_q = rsp;
    endfunction

    function int count(int t);
      int n;
      n = 0;
      foreach (entries[i]) if (entries[i].valid && entries[i].thread == t) n++;
      return n;
    endfunction
  endclass

  // WALKER PARTNER
  // Reads the page tables when it accepts a request, so a walk that spans a PTE change returns
  // the old leaf, which is what a stale walk looks like to the TLB.
  typedef struct {
    int        thread;
    bit [35:0] vpn;
    bit [63:0] satp;
    int        due;
    walk_t     result;
  } pending_walk_t;

  class walker_model;
    xlat_ref       ref_model;
    pending_walk_t pending                                                            [$];
    int            long_percent;
    int            recheck_percent;  // leaf faults passed through for the TLB to find

    function new(xlat_ref ref_model);
      this.ref_model = ref_model;
      long_percent = 8;
      recheck_percent = 10;
    endfunction

    function void reset();
      pending.delete();
    endfunction

    function void accept(int cycle, int thread, bit [35:0] vpn, bit [63:0] satp);
      pending_walk_t w;
      bit [63:0] va;
      satp_t s;
      s = satp_unpack(satp);
      va = {{16{vpn[35]}}, vpn, 12'd0};
      w.thread = thread;
      w.vpn = vpn;
      w.satp = satp;
      w.result = ref_model.tables[thread].walk(s.mode, s.ppn, va);
      if ($urandom_range(0, 99) < long_percent) w.due = cycle + $urandom_range(20, 90);
      else w.due = cycle + $urandom_range(1, 12);
      pending.push_back(w);
    endfunction

    // At most one response a cycle, oldest due first
    function response_t respond(int cycle);
      response_t r;
      r.valid = 0;
      r.thread = 0;
      r.pte = '0;
      r.level = 0;
      r.fault = WALK_OK;
      r.injected = 0;
      foreach (pending[i]) begin
        if (pending[i].due <= cycle) begin
          r.valid = 1;
          r.thread = pending[i].thread;
          r.pte = pending[i].result.pte;
          r.level = pending[i].result.level;
          r.fault = pending[i].result.fault;
          r.injected = 0;
          if (r.fault == WALK_PAGE_FAULT && r.pte != 0 && $urandom_range(0, 99) < recheck_percent)
            r.fault = WALK_OK;
          if (r.fault == WALK_OK && pending[i].satp[63:60] == MODE_SV39 && $urandom_range(
                  0, 99
              ) < recheck_percent / 2) begin
            r.level = 3;
            r.injected = 1;
          end
          pending.delete(i);
          return r;
        end
      end
      return r;
    endfunction
  endclass

endpackage
