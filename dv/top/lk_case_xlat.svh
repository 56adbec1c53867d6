// Page tables and translation levels of a case file.
class lk_case_xlat;
  lk_case script;
  lk_core core;
  lk_ptw_model ptw;
  lk_xlat_faults faults;
  bit [63:0] table_satp[2];
  bit [43:0] table_root[2];
  bit has_table[2];
  bit [63:0] alt_satp[2];  // a second table of the thread, under its own ASID
  bit [43:0] alt_root[2];
  int alt_mode[2];
  bit has_alt[2];
  int relearned;  // loads given a new frame by a stale walk

  function new(lk_case script);
    this.script = script;
    core = script.core;
    ptw = core.ptw;
    core.xlat = 1;
  endfunction

  // The reference model predicts every fault from the same tables and levels.
  // The hook goes in once the run starts, after the test has chosen its own.
  function void attach();
    faults = new(core, ptw);
    core.model.fault_hook = faults;
  endfunction

  function void report();
    if (faults != null) faults.report();
    if (relearned != 0)
      $display("case xlat: %0d loads walked again into a remapped page", relearned);
  endfunction

  static function int level_of(string name);
    string names[4] = '{"4k", "2m", "1g", "512g"};
    foreach (names[i]) if (names[i] == name) return i;
    return -1;
  endfunction

  // SETUP LINES
  // table tT sv39|sv48 asid=N [alt]
  // map tT va=VA (pa=PA [flags=F] | pte=PTE) [level=4k|2m|1g|512g] [alt]
  // walkfault tT va=VA access|page [level=...] [alt]
  // A table line with alt gives the thread a second table, which a level line
  // switches to with satp=alt, and map and walkfault lines with alt write it.
  // walker [lenient|strict] [latency=N]
  // A map or walkfault line led by a cycle rewrites the tables in that cycle.
  function string setup(string words[$]);
    string value;
    string odd;
    int t = script.thread_of(words);
    int level = LK_PG_4K;
    bit [63:0] va;
    bit alt = script.has_word(words, "alt");
    bit [43:0] root;
    int mode = -1;
    if (words[0] == "walker") begin
      odd = script.unknown_word(words, 1, '{"lenient", "strict"}, '{"latency"});
      if (odd != "" || words.size() < 2)
        return "a walker line is walker [lenient|strict] [latency=N]";
      if (script.has_word(words, "lenient")) ptw.check_leaf = 0;
      if (script.has_word(words, "strict")) ptw.check_leaf = 1;
      if (script.field(words, "latency", value)) begin
        if (script.number(value) == 0) return "the walker latency is at least 1";
        ptw.latency = script.number(value);
      end
      return "";
    end

    if (words[0] == "table") begin
      bit [15:0] asid = 0;
      odd = script.unknown_word(words, 0, '{"table", "t0", "t1", "sv39", "sv48", "alt"},
                                '{"asid"});
      if (odd != "") return {"unknown word ", odd};
      if (!alt && has_table[t]) return "the thread already has its table";
      if (alt && (has_alt[t] || !has_table[t])) return "an alt table follows the thread's table";
      if (script.has_word(words, "sv39")) mode = LK_SATP_SV39;
      if (script.has_word(words, "sv48")) mode = LK_SATP_SV48;
      if (mode < 0) return "a table needs sv39 or sv48";
      if (script.field(words, "asid", value)) asid = script.number(value);
      if (alt) begin
        alt_root[t] = ptw.new_table();
        alt_mode[t] = mode;
        alt_satp[t] = ptw.satp(mode, asid, alt_root[t]);
        has_alt[t]  = 1;
        return "";
      end
      core.root[t]  = ptw.new_table();
      core.mode[t]  = mode;
      table_root[t] = core.root[t];
      table_satp[t] = ptw.satp(mode, asid, core.root[t]);
      core.satp[t]  = table_satp[t];
      has_table[t]  = 1;
      return "";
    end

    if (!has_table[t]) return "no table line names the thread";
    if (alt && !has_alt[t]) return "no alt table line names the thread";
    root = alt ? alt_root[t] : table_root[t];
    mode = alt ? alt_mode[t] : int'(table_satp[t][63:60]);
    if (!script.field(words, "va", value)) return "the line needs va=";
    va = script.number(value);
    if (script.field(words, "level", value)) level = level_of(value);
    if (level < 0 || level >= ptw.levels_of(mode)) return "no such level";

    if (words[0] == "map") begin
      bit [63:0] pte;
      bit [ 7:0] flags = 8'hc7;
      odd = script.unknown_word(words, 0, '{"map", "t0", "t1", "alt"},
                                '{"va", "pa", "flags", "pte", "level"});
      if (odd != "") return {"unknown word ", odd};
      if (script.field(words, "flags", value)) flags = script.number(value);
      if (script.field(words, "pte", value)) begin
        pte = script.number(value);
      end else if (script.field(words, "pa", value)) begin
        bit [39:0] pa = script.number(value);
        pte = {10'h0, 16'h0, pa[39:12], 2'b00, flags};
      end else begin
        return "a map line needs pa= or pte=";
      end
      ptw.map_pte(root, mode, va[47:0], level, pte);
      ptw.pte_faults.delete(ptw.entry_addr(root, mode, va[47:0], level));
      return "";
    end

    odd = script.unknown_word(words, 0, '{"walkfault", "t0", "t1", "access", "page", "alt"},
                              '{"va", "level"});
    if (odd != "") return {"unknown word ", odd};
    if (script.has_word(words, "access") == script.has_word(words, "page"))
      return "a walk fault is access or page";
    ptw.pte_faults[ptw.entry_addr(root, mode, va[47:0], level)] =
        script.has_word(words, "access") ? LK_PTW_ACCESS_FAULT : LK_PTW_PAGE_FAULT;
    return "";
  endfunction

  // LEVEL LINES
  // level tT [priv=u|s|m] [sum=0|1] [mxr=0|1] [satp=bare|table|alt], driven from
  // the line's cycle on. Levels not named keep their value.
  function string level(string words[$]);
    string value;
    string odd = script.unknown_word(
        words, 0, '{"level", "t0", "t1"}, '{"priv", "sum", "mxr", "satp"}
    );
    int t = script.thread_of(words);
    if (odd != "") return {"unknown word ", odd};
    if (script.field(words, "priv", value)) begin
      if (value == "u") core.priv[t] = LK_PRIV_U;
      else if (value == "s") core.priv[t] = LK_PRIV_S;
      else if (value == "m") core.priv[t] = LK_PRIV_M;
      else return "priv is u, s or m";
    end
    if (script.field(words, "sum", value)) core.sum_enable[t] = script.number(value) != 0;
    if (script.field(words, "mxr", value)) core.mxr_enable[t] = script.number(value) != 0;
    if (script.field(words, "satp", value)) begin
      if (value == "bare") begin
        core.mode[t] = LK_SATP_BARE;
        core.satp[t] = '0;
      end else if (value == "table" && has_table[t]) begin
        core.mode[t] = int'(table_satp[t][63:60]);
        core.satp[t] = table_satp[t];
        core.root[t] = table_root[t];
      end else if (value == "alt" && has_alt[t]) begin
        core.mode[t] = alt_mode[t];
        core.satp[t] = alt_satp[t];
        core.root[t] = alt_root[t];
      end else begin
        return "satp is bare, or table or alt once the thread has them";
      end
    end
    return "";
  endfunction

  // SFENCE.VMA LINES
  // sfence tT [va=VA] [asid=N], driven in the line's cycle
  function string sfence(string words[$]);
    string value;
    lk_sfence fence = new();
    string odd = script.unknown_word(words, 1, '{"t0", "t1"}, '{"va", "asid"});
    if (odd != "") return {"unknown word ", odd};
    fence.thread   = script.thread_of(words);
    fence.va_valid = script.field(words, "va", value);
    if (fence.va_valid) fence.va = script.number(value);
    fence.asid_valid = script.field(words, "asid", value);
    if (fence.asid_valid) fence.asid = script.number(value);
    core.sfences.push_back(fence);
    return "";
  endfunction

  // STALE WALKS
  // An SFENCE.VMA or a change of levels makes the thread's open walk stale, so
  // the loads waiting for it walk again and take their frames from the tables
  // as they stand now. The reference model learns those frames here. They
  // differ from the frames of the issue cycle only where a case remapped the
  // page during the walk.
  function void relearn(int t, lk_op waiters[$]);
    foreach (waiters[i]) begin
      lk_op op = waiters[i];
      bit [63:0] next_page = (op.va & ~64'hfff) + 64'h1000;
      bit [39:0] pa;
      bit [39:0] pa_next_page;
      if (op.thread != t || op.final_wb || op.discarded || !core.translating(t)) continue;
      if (!ptw.translate(core.root[t], core.mode[t], op.va[47:0], pa)) pa = 0;
      if (!ptw.translate(core.root[t], core.mode[t], next_page[47:0], pa_next_page))
        pa_next_page = 0;
      if (pa == op.pa && pa_next_page == op.pa_next_page) continue;
      $display("case %s: %s waits for a stale walk, frame 0x%0h becomes 0x%0h", script.name,
               op.describe(), op.pa, pa);
      op.pa = pa;
      op.pa_next_page = pa_next_page;
      core.model.load_addr(op.thread, op.rob, op.va, op.pa, op.pa_next_page, op.size, op.sign);
      relearned++;
    end
  endfunction
endclass
