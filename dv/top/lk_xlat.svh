class lk_xlat_page;
  bit [63:0] va;
  bit [39:0] pa;
  int level;
  bit [63:0] pte;
  bit own;  // a page of the thread's own pool, which may be remapped
  int walk_fault;  // LK_PTW_* the walker answers for the leaf PTE read
endclass

typedef class lk_xlat_faults;

// Each thread has four roots: Sv39 and Sv48, each twice, all mapping the same
// pages. Switching between the two copies of a mode changes satp without
// changing any translation, so it can happen while walks are in flight.
class lk_xlat;
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  // VA AND PA REGIONS
  localparam bit [63:0] MEGA_VA = 64'h10_0000_0000;  // 2 MiB leaves
  localparam bit [39:0] MEGA_PA = 40'hA_0000_0000;
  localparam bit [63:0] GIGA_VA = 64'h20_0000_0000;  // 1 GiB leaves
  localparam bit [39:0] GIGA_PA = 40'hC0_0000_0000;
  localparam bit [63:0] TERA_VA = 64'h1000_0000_0000;  // 512 GiB leaf, Sv48 only
  localparam bit [39:0] TERA_PA = 40'h80_0000_0000;
  localparam bit [63:0] REFUSED_VA = 64'h30_0000_0000;  // leaf table reads refused
  localparam bit [39:0] REFUSED_PA = 40'hB_0000_0000;

  lk_core core;
  lk_gen gen;
  lk_ptw_model ptw;

  // KNOBS
  int change_per_mille = 4;  // level changes and remaps at quiet points
  int satp_per_mille = 6;  // switches between the copies of a mode
  int sfence_per_mille = 6;
  // Pages whose leaf PTE read the walker answers with an access or page fault,
  // rolled for every page at build and again for a page at each remap.
  int walk_error_pct = 0;
  // Changes while accesses are in flight (+XLAT_LIVE), half of them serializing.
  int live_per_mille = 0;

  // TABLES
  bit [43:0] roots[2][2][2];  // thread, Sv48, copy
  int copy[2];
  int sv48[2];
  lk_xlat_page pages[2][$];

  // CHANGE IN PROGRESS
  bit holding[2];
  longint release_at[2];
  bit remap_due[2];  // a serializing change remaps a page in the next cycle
  int changes;
  int remaps;
  int satp_switches;
  int sfences;

  // CHANGES WITH ACCESSES IN FLIGHT
  int live_changes;
  int live_in_flight;  // with issued accesses of the thread not yet complete
  int serial_changes;
  int serial_flushed;  // flushing issued accesses
  int serial_undrained;  // with committed stores not yet written into the L1
  int serial_walking;  // with a walk of the thread open
  int serial_remaps;

  function new(lk_core core, lk_gen gen, lk_ptw_model ptw);
    this.core = core;
    this.gen  = gen;
    this.ptw  = ptw;
    void'($value$plusargs("XLAT_LIVE=%d", live_per_mille));
  endfunction

  static function bit [15:0] asid_of(int t, int copy_index);
    return 16'(1 + t + 2 * copy_index);
  endfunction

  // Flags of a 4 KiB page or superpage: mostly usable, with every way to fault.
  function bit [63:0] pick_pte(bit [39:0] pa, int level, bit misalign);
    bit [7:0] flags;
    bit [63:0] pte;
    int roll = $urandom_range(99);
    bit [39:0] frame = misalign ? pa + 40'h1000 : pa;
    if (roll < 45) flags = 8'hc7;  // D A W R V
    else if (roll < 52) flags = 8'he7;  // global
    else if (roll < 62) flags = 8'hd7;  // user
    else if (roll < 67) flags = 8'hc3;  // read-only
    else if (roll < 71) flags = 8'h87;  // A clear
    else if (roll < 75) flags = 8'h47;  // D clear
    else if (roll < 80) flags = 8'hc9;  // execute-only
    else if (roll < 84) flags = 8'hcb;  // read and execute
    else if (roll < 87) flags = 8'hc5;  // W without R
    else if (roll < 90) flags = 8'h00;  // invalid
    else flags = 8'hc7;
    pte = {10'h0, 16'h0, frame[39:12], 2'b00, flags};
    if (roll >= 90 && roll < 95) pte[60] = 1'b1;  // reserved bits
    else if (roll >= 95) pte[50] = 1'b1;  // PPN above the PA
    return pte;
  endfunction

  function void add(int t, bit [63:0] va, bit [39:0] pa, int level, bit own, bit misalign = 0);
    lk_xlat_page page = new();
    page.va = va;
    page.pa = pa;
    page.level = level;
    page.own = own;
    page.pte = pick_pte(pa, level, misalign);
    if (walk_error_pct != 0) pick_walk_fault(page);
    pages[t].push_back(page);
  endfunction

  function void pick_walk_fault(lk_xlat_page page);
    page.walk_fault = LK_PTW_OK;
    if ($urandom_range(99) < walk_error_pct)
      page.walk_fault = $urandom_range(1) ? LK_PTW_ACCESS_FAULT : LK_PTW_PAGE_FAULT;
  endfunction

  function void write_page(int t, lk_xlat_page page);
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 2; c++) begin
        int mode = s ? LK_SATP_SV48 : LK_SATP_SV39;
        bit [39:0] entry;
        if (page.level >= ptw.levels_of(mode) || !canonical(page.va, mode)) continue;
        ptw.map_pte(roots[t][s][c], mode, page.va[47:0], page.level, page.pte);
        entry = ptw.entry_addr(roots[t][s][c], mode, page.va[47:0], page.level);
        if (page.walk_fault != LK_PTW_OK) ptw.pte_faults[entry] = page.walk_fault;
        else ptw.pte_faults.delete(entry);
      end
    end
  endfunction

  static function bit canonical(bit [63:0] va, int mode);
    if (mode == LK_SATP_SV39) return va[63:38] == '0 || va[63:38] == '1;
    return va[63:47] == '0 || va[63:47] == '1;
  endfunction

  // BUILD
  function void build();
    ptw.check_leaf = 0;
    gen.xlat = 1;
    gen.pages = 6;
    core.xlat = 1;
    for (int t = 0; t < 2; t++) begin
      for (int s = 0; s < 2; s++) for (int c = 0; c < 2; c++) roots[t][s][c] = ptw.new_table();

      // Pool pages, the last one only reached across a page end.
      for (int page = 0; page <= gen.pages; page++) begin
        add(t, gen.pool_page_va(t, page), gen.pool_page_pa(t, page), LK_PG_4K, 1);
        add(t, gen.pool_page_va(2, page), gen.pool_page_pa(2, page), LK_PG_4K, 0);
      end

      // Superpages, one of them misaligned, and a page whose leaf table is refused.
      add(t, MEGA_VA, MEGA_PA + 40'(t) * 40'h20_0000, LK_PG_2M, 0);
      add(t, MEGA_VA + 64'h40_0000, MEGA_PA + 40'h100_0000 + 40'(t) * 40'h20_0000, LK_PG_2M, 0, 1);
      add(t, GIGA_VA, GIGA_PA + 40'(t) * 40'h4000_0000, LK_PG_1G, 0);
      add(t, TERA_VA, TERA_PA, LK_PG_512G, 0);
      add(t, REFUSED_VA, REFUSED_PA + 40'(t) * 40'h1000, LK_PG_4K, 0);
      pages[t][pages[t].size()-1].pte = {10'h0, 16'h0, 28'((REFUSED_PA >> 12) + t), 2'b00, 8'hc7};
      foreach (pages[t][i]) write_page(t, pages[t][i]);
      for (int s = 0; s < 2; s++) begin
        for (int c = 0; c < 2; c++) begin
          bit [39:0] entry = ptw.entry_addr(
              roots[t][s][c], s ? LK_SATP_SV48 : LK_SATP_SV39, REFUSED_VA[47:0], 0
          );
          ptw.refused_pages.push_back({entry[39:12], 12'h0});
        end
      end

      // The generator reaches the superpages and the refused page through windows
      // of two pages each. Windows start 4 KiB apart, so every access stays in its
      // leaf.
      gen.extra_pages[t].push_back(MEGA_VA + 64'h3000);
      gen.extra_pages[t].push_back(MEGA_VA + 64'h40_0000);
      gen.extra_pages[t].push_back(GIGA_VA + 64'(t) * 64'h10_0000);
      gen.extra_pages[t].push_back(TERA_VA + 64'(t) * 64'h10_0000);
      gen.extra_pages[t].push_back(REFUSED_VA);

      sv48[t] = t;
      copy[t] = 0;
      apply_satp(t);
      core.priv[t] = LK_PRIV_S;
    end
  endfunction

  function void apply_satp(int t);
    core.mode[t] = sv48[t] ? LK_SATP_SV48 : LK_SATP_SV39;
    core.root[t] = roots[t][sv48[t]][copy[t]];
    core.satp[t] = ptw.satp(core.mode[t], asid_of(t, copy[t]), core.root[t]);
  endfunction

  // CHANGES, at the falling edge before the core drives
  function void step();
    bit serialized = 0;
    for (int t = 0; t < 2; t++) begin
      if (!core.driving) begin
        holding[t] = 0;
        remap_due[t] = 0;
        core.hold_issue[t] = 0;
        continue;
      end
      if (remap_due[t]) begin
        remap_due[t] = 0;
        remap(t);
      end
      if (core.hold_issue[t] && !holding[t] && lk_cycle >= release_at[t]) core.hold_issue[t] = 0;
      if (holding[t] && !core.in_flight(t)) begin
        change(t);
        holding[t] = 0;
        release_at[t] = lk_cycle + 2;
      end
      if (!core.hold_issue[t] && $urandom_range(999) < change_per_mille) begin
        holding[t] = 1;
        core.hold_issue[t] = 1;
      end
      if (!core.hold_issue[t] && $urandom_range(999) < live_per_mille)
        serialized |= live_change(t, serialized);
      if (!core.hold_issue[t] && $urandom_range(999) < satp_per_mille) begin
        copy[t] ^= 1;
        apply_satp(t);
        ptw.level_changed(t);
        satp_switches++;
      end
      if (core.sfences.size() == 0 && $urandom_range(999) < sfence_per_mille) noise_sfence(t);
    end
  endfunction

  // A change of the levels that can change an access's outcome, made while the
  // thread has no access in flight, so that every access sees one set of levels.
  function void change(int t);
    int roll = $urandom_range(99);
    changes++;
    if (roll < 30) begin
      remap(t);
      return;
    end
    new_levels(t);
  endfunction

  function void new_levels(int t);
    int roll = $urandom_range(99);
    core.priv[t] = roll < 50 ? LK_PRIV_S : roll < 90 ? LK_PRIV_U : LK_PRIV_M;
    core.sum_enable[t] = $urandom_range(1);
    core.mxr_enable[t] = $urandom_range(1);
    sv48[t] = $urandom_range(1);
    copy[t] = $urandom_range(1);
    apply_satp(t);
    ptw.level_changed(t);
  endfunction

  // A change with accesses in flight. Only one thread serializes in a cycle, as
  // the core flushes one thread at a time, and none in the cycle of its own
  // violation. A thread running bare always serializes, because an access in
  // flight across a change into translation would have two frames.
  function bit live_change(int t, bit serialized);
    if (!core.translating(t) || $urandom_range(1)) begin
      if (serialized || core.violation_now(t)) return 0;
      serializing_change(t);
      return 1;
    end
    flip_levels(t);
    return 0;
  endfunction

  // The core flushes every uncommitted op of the thread in the cycle of the
  // change. Committed stores drain to the frames they translated to, and walks
  // in flight belong to the old generation. A remap, when chosen, is written in
  // the next cycle, so that the completions of this cycle are judged against
  // the tables their lookups saw. Issue then waits for its SFENCE.VMA.
  function void serializing_change(int t);
    bit flushed = 0;
    bit undrained = 0;
    foreach (core.live[t][i]) flushed |= lk_core::translation_open(core.live[t][i]);
    foreach (core.model.pending[t][i]) undrained |= core.model.pending[t][i].kind != LK_KIND_FENCE;
    serial_changes++;
    serial_flushed += flushed;
    serial_undrained += undrained;
    serial_walking += ptw.walks[t].busy;
    core.serialize[t] = 1;
    new_levels(t);
    if ($urandom_range(99) < 30) begin
      remap_due[t] = 1;
      core.hold_issue[t] = 1;
      release_at[t] = lk_cycle + 2;
      serial_remaps++;
    end
  endfunction

  // One or more of the levels change with translation kept on, and no flush.
  // Every translating set maps a page to the same frame, so the accesses in
  // flight keep their frames and only their outcomes may differ.
  function void flip_levels(int t);
    bit [4:0] flips = 5'($urandom_range(31, 1));
    live_changes++;
    live_in_flight += core.in_flight(t);
    if (flips[0]) core.priv[t] = core.priv[t] == LK_PRIV_S ? LK_PRIV_U : LK_PRIV_S;
    if (flips[1]) core.sum_enable[t] ^= 1;
    if (flips[2]) core.mxr_enable[t] ^= 1;
    if (flips[3]) sv48[t] ^= 1;
    if (flips[4]) copy[t] ^= 1;
    apply_satp(t);
    ptw.level_changed(t);
  endfunction

  // New flags for one of the thread's own pool pages, followed by an SFENCE.VMA
  // that removes every entry the old flags could be cached in.
  function void remap(int t);
    lk_xlat_page candidates[$];
    lk_xlat_page page;
    bit [63:0] old;
    bit global_page;
    lk_sfence f;
    int form;
    foreach (pages[t][i]) if (pages[t][i].own) candidates.push_back(pages[t][i]);
    page = candidates[$urandom_range(candidates.size()-1)];
    old = page.pte;
    page.pte = pick_pte(page.pa, page.level, 0);
    if (walk_error_pct != 0) pick_walk_fault(page);
    write_page(t, page);
    remaps++;
    global_page = old[PTE_G] || page.pte[PTE_G];
    form = $urandom_range(global_page ? 1 : 3);
    for (int c = 0; c < (form >= 2 ? 2 : 1); c++) begin
      f = new();
      f.thread = t;
      f.va_valid = form == 1 || form == 3;
      f.va = page.va[47:0] + 48'($urandom_range(12'hfff));
      f.asid_valid = form >= 2;
      f.asid = asid_of(t, c);
      core.sfences.push_back(f);
      sfences++;
    end
    release_at[t] = lk_cycle + 2 + core.sfences.size();
  endfunction

  // SFENCE.VMA that changes no outcome, because no mapping changed since the last
  // remap's own SFENCE.VMA.
  function void noise_sfence(int t);
    lk_sfence f = new();
    lk_xlat_page page = pages[t][$urandom_range(pages[t].size()-1)];
    f.thread = t;
    f.va_valid = $urandom_range(1);
    f.va = page.va[47:0];
    f.asid_valid = $urandom_range(1);
    f.asid = asid_of(t, $urandom_range(1));
    core.sfences.push_back(f);
    sfences++;
  endfunction

  function void report();
    lk_xlat_faults faults;
    $display("xlat: %0d level changes, %0d remaps, %0d satp switches, %0d SFENCE.VMA", changes,
             remaps, satp_switches, sfences);
    if (live_per_mille == 0) return;
    $display("xlat: %0d changes without a flush, %0d of them with accesses in flight",
             live_changes, live_in_flight);
    $display(
        "xlat: %0d serializing changes, %0d flushing issued accesses, %0d with committed stores not yet written, %0d with a walk open, %0d followed by a remap",
        serial_changes, serial_flushed, serial_undrained, serial_walking, serial_remaps);
    if (live_in_flight == 0)
      core.fail("+XLAT_LIVE: no change without a flush met an access in flight");
    if (serial_flushed == 0)
      core.fail("+XLAT_LIVE: no serializing change flushed an issued access");
    if (serial_undrained == 0)
      core.fail("+XLAT_LIVE: no serializing change met a committed store not yet written");
    if (serial_walking == 0) core.fail("+XLAT_LIVE: no serializing change met an open walk");
    if ($cast(faults, core.model.fault_hook) && faults.across_changes == 0)
      core.fail("+XLAT_LIVE: no access was judged under more than one set of levels");
  endfunction
endclass

// Predicts every exception from the page tables and the levels an access may
// have looked up with, by the exception table and priority rules of the
// interface specification.
class lk_xlat_faults extends lk_rvwmo_fault_hook;
  lk_core core;
  lk_ptw_model ptw;
  int predicted[int];  // by cause
  int upper_faults;  // split accesses whose upper half faults
  int across_changes;  // accesses judged under more than one set of levels
  int open_outcomes;  // of those, accesses with more than one legal outcome
  int later_outcomes;  // ending with an outcome the issue cycle's levels do not give

  function new(lk_core core, lk_ptw_model ptw);
    this.core = core;
    this.ptw  = ptw;
  endfunction

  // Cause of one half under the thread's current levels, or 0.
  function int half_fault(int t, int kind, bit [63:0] va);
    return half_fault_under(core.levels_now(t), kind, va);
  endfunction

  function int half_fault_under(lk_levels levels, int kind, bit [63:0] va);
    bit load = kind == LK_KIND_LOAD || kind == LK_KIND_LR;
    int page_fault = load ? LK_CAUSE_LD_PAGE : LK_CAUSE_ST_PAGE;
    int access_fault = load ? LK_CAUSE_LD_ACCESS : LK_CAUSE_ST_ACCESS;
    int mode = levels.mode;
    int level;
    int walked;
    bit [63:0] leaf;
    bit [43:0] ppn;
    if (!levels.translating) return va[63:40] != 0 ? access_fault : 0;
    if (!lk_xlat::canonical(va, mode)) return page_fault;
    walked = ptw.walk(levels.root, mode, va[47:12], leaf, level);
    if (walked == LK_PTW_ACCESS_FAULT) return access_fault;
    if (walked != LK_PTW_OK) return page_fault;

    // Leaf check
    ppn = leaf[53:10];
    if (!leaf[lk_xlat::PTE_V] || !(leaf[lk_xlat::PTE_R] || leaf[lk_xlat::PTE_X])) return page_fault;
    if (leaf[lk_xlat::PTE_W] && !leaf[lk_xlat::PTE_R]) return page_fault;
    if (leaf[63:54] != 0) return page_fault;
    if (mode == LK_SATP_SV39 && level == 3) return page_fault;
    if (level > 0 && (ppn & ((44'h1 << (9 * level)) - 1)) != 0) return page_fault;

    // Permission check
    if (!leaf[lk_xlat::PTE_A]) return page_fault;
    if (levels.priv == LK_PRIV_U && !leaf[lk_xlat::PTE_U]) return page_fault;
    if (levels.priv == LK_PRIV_S && leaf[lk_xlat::PTE_U] && !levels.sum_enable) return page_fault;
    if (load && !leaf[lk_xlat::PTE_R] && !(leaf[lk_xlat::PTE_X] && levels.mxr_enable))
      return page_fault;
    if (!load && (!leaf[lk_xlat::PTE_W] || !leaf[lk_xlat::PTE_D])) return page_fault;
    if (kind == LK_KIND_AMO && !leaf[lk_xlat::PTE_R]) return page_fault;

    // PPN range
    if (leaf[53:38] != 0) return access_fault;
    return 0;
  endfunction

  // The sets of levels the completing access may have looked up with: the one
  // of its issue cycle and each later one driven early enough for its last
  // lookup, which is in stage 2 of a load's final pass (the completion two
  // cycles on) or in S2 of a store (three cycles on). Without a known access,
  // the thread's current levels.
  function void level_sets(int t, bit [63:0] va, ref lk_levels sets[$]);
    lk_op   op = core.reporting;
    longint last;
    if (op == null || op.thread != t || op.va != va || op.levels.size() == 0) begin
      sets.push_back(core.levels_now(t));
      return;
    end
    last = lk_cycle - (op.kind == LK_KIND_LOAD ? 2 : 3);
    foreach (op.levels[i]) if (i == 0 || op.levels[i].from <= last) sets.push_back(op.levels[i]);
  endfunction

  static function void add_outcome(ref int causes[$], ref bit [63:0] tvals[$], input int cause,
                                   input bit [63:0] tval);
    foreach (causes[i]) if (causes[i] == cause && tvals[i] == tval) return;
    causes.push_back(cause);
    tvals.push_back(tval);
  endfunction

  // Each half takes its outcome under any of the sets, on its own, and the lower
  // half's fault wins. Where several outcomes are legal, the one the access
  // reported is handed to the model when it is among them, and otherwise the
  // outcome under the levels of its issue cycle, which the model then rejects.
  virtual function bit predict(int t, int kind, bit [63:0] va, int size, output bit fault,
                               output int cause, output bit [63:0] tval);
    bit load = kind == LK_KIND_LOAD || kind == LK_KIND_LR;
    int bytes = 1 << size;
    bit [63:0] upper = (va & ~64'd7) + 64'd8;
    bit split = int'(va[2:0]) + bytes > 8;
    lk_op op = core.reporting;
    lk_levels sets[$];
    int causes[$];
    bit [63:0] tvals[$];
    int pick = 0;

    level_sets(t, va, sets);
    if (kind != LK_KIND_LOAD && kind != LK_KIND_STORE && (va % bytes) != 0) begin
      add_outcome(causes, tvals, load ? LK_CAUSE_LD_MISALIGN : LK_CAUSE_ST_MISALIGN, va);
    end else begin
      foreach (sets[i]) begin
        int lower = half_fault_under(sets[i], kind, va);
        if (lower != 0) add_outcome(causes, tvals, lower, va);
        else if (!split) add_outcome(causes, tvals, 0, 0);
        else
          foreach (sets[j]) begin
            int upper_cause = half_fault_under(sets[j], kind, upper);
            add_outcome(causes, tvals, upper_cause, upper_cause != 0 ? upper : 0);
          end
      end
    end

    if (op != null && op.thread == t && op.va == va) begin
      pick = -1;
      foreach (causes[i]) begin
        if (pick < 0 && (causes[i] != 0) == op.except &&
            (!op.except || (causes[i] == op.cause && tvals[i] == op.tval)))
          pick = i;
      end
      if (pick < 0) begin
        pick = 0;
        if (causes.size() > 1) show_outcomes(op, sets, causes, tvals);
      end
    end
    if (sets.size() > 1) across_changes++;
    if (causes.size() > 1) open_outcomes++;
    if (pick != 0) later_outcomes++;

    fault = causes[pick] != 0;
    cause = causes[pick];
    tval  = tvals[pick];
    if (fault) begin
      if (tval == upper && split) upper_faults++;
      if (predicted.exists(cause)) predicted[cause]++;
      else predicted[cause] = 1;
    end
    return 1;
  endfunction

  function void show_outcomes(lk_op op, lk_levels sets[$], int causes[$], bit [63:0] tvals[$]);
    $display("xlat: %s issued in cycle %0d may have looked up with:", op.describe(),
             op.kind == LK_KIND_LOAD ? op.ld_cycle : op.sta_cycle);
    foreach (sets[i]) $display("xlat:   from cycle %0d %s", sets[i].from, sets[i].describe());
    foreach (causes[i])
    $display("xlat:   legal outcome: cause %0d tval 0x%016h", causes[i], tvals[i]);
  endfunction

  function void report();
    string line = "xlat: faults predicted by cause:";
    foreach (predicted[cause]) line = {line, $sformatf(" %0d:%0d", cause, predicted[cause])};
    $display("%s, %0d of them in the upper half of a split access", line, upper_faults);
    $display(
        "xlat: %0d accesses judged under more than one set of levels, %0d with more than one legal outcome, %0d ending with an outcome the levels of their issue cycle do not give",
        across_changes, open_outcomes, later_outcomes);
  endfunction
endclass
