class lk_gen;
  // KNOBS
  int ops_per_thread = 2000;
  bit thread_on[2] = '{1, 1};
  int load_pct = 55;
  int fence_pct = 0;
  int atomic_pct = 0;
  int misalign_pct = 10;
  int page_cross_pct = 30;  // share of the misaligned accesses
  int shared_pct = 20;
  int pages = 3;
  int max_delay = 8;
  bit xlat = 0;
  int extra_pct = 0;  // accesses to the extra pages of the thread
  int noncanonical_pct = 0;
  int misaligned_atomic_pct = 0;
  int hot_pct = 0;  // accesses to the hot lines, which both threads share
  int repeat_pct = 0;  // loads that repeat the thread's previous load
  bit [63:0] extra_pages[2][$];  // two-page windows outside the pools

  // POOLS
  // Pool 0 and 1 belong to thread 0 and 1, pool 2 is shared with the other
  // thread and the outside cores. Each pool has pages + 1 pages, the last one
  // only reached by page-crossing accesses.
  localparam bit [63:0] POOL_VA = 64'h8_0000_0000;
  localparam bit [63:0] POOL_VA_STRIDE = 64'h10_0000;
  localparam bit [39:0] POOL_PA = 40'h9_0000_0000;
  localparam int LINES_IN_PAGE = 5;
  int line_pick[LINES_IN_PAGE] = '{0, 1, 2, 3, 63};

  // HOT LINES
  // The first lines of the shared pool's first page, and only their first
  // doublewords, so that both threads' loads and stores meet on one address.
  localparam int HOT_LINES = 2;
  localparam int HOT_WORDS = 2;
  bit [63:0] last_load_va[2];
  int last_load_size[2] = '{-1, -1};

  // PERF POOLS (bare)
  localparam bit [63:0] PERF_LOAD_VA = 64'h8_2000_0000;
  localparam bit [63:0] PERF_STORE_VA = 64'h8_2000_8000;
  localparam int PERF_LOAD_LINES = 64;
  localparam int PERF_STORE_LINES = 16;
  localparam int CHASE_LINKS = 4;
  bit perf_stream;
  bit perf_thread[2] = '{1, 1};  // threads that take part in the stream
  int perf_store_every = 3;  // 0 for loads only, 1 for stores only
  lk_op chase[$];

  // MISS STREAM (bare)
  // Thread 1 loads a new line each time. The lines avoid the L1 sets of the perf
  // pools, so that the measurement shows sharing of queues, MSHRs and pipes
  // rather than lost capacity.
  localparam bit [63:0] MISS_VA = 64'h8_4000_0000;
  localparam int MISS_FIRST_SET = 64;
  localparam int MISS_SETS = 192;
  bit miss_stream;
  longint miss_lines;

  // STORE STREAM (bare)
  // Thread 1 runs on its own perf lines, all L1 hits, with store_share percent
  // of its ops stores, so that it presses the store lanes, the SQ and the drain.
  bit store_stream;
  int store_share = 75;

  // FILTER POOLS (bare)
  // Line n of a pool sits in L1 set n, so that no pool line evicts another, and
  // takes a random tag, so that the filter hashes see random line addresses.
  // The hashes are linear, so consecutive lines set their counters in a pattern
  // far from the random-line theory of the target.
  localparam bit [63:0] FILTER_VA = 64'h8_6000_0000;
  localparam int FILTER_TAG_BITS = 20;
  localparam int FILTER_LOAD_LINES = 256;
  localparam int FILTER_STORE_LINES = 64;
  bit [FILTER_TAG_BITS-1:0] filter_tags[2][2][FILTER_LOAD_LINES];  // thread, store, line

  // PROGRAMS
  lk_op queued[2][$];  // directed ops, ahead of the random ones
  int made[2];

  function new();
  endfunction

  function bit [63:0] pool_page_va(int pool, int page);
    return POOL_VA + 64'(pool) * POOL_VA_STRIDE + 64'(page) * 64'h1000;
  endfunction

  // Pages are mapped in reverse order, so that a page-crossing access reaches
  // two frames that are not adjacent.
  function bit [39:0] pool_page_pa(int pool, int page);
    if (!xlat) return pool_page_va(pool, page);
    return POOL_PA + 40'(pool) * 40'h10_0000 + 40'(pages - page) * 40'h1000;
  endfunction

  // PA of every line an access of the shared pool can touch.
  function void shared_lines(ref bit [39:0] lines[$]);
    for (int page = 0; page <= pages; page++) begin
      foreach (line_pick[i]) lines.push_back(pool_page_pa(2, page) + 40'(line_pick[i] * 64));
    end
  endfunction

  // Maps every pool page of thread t through the walker model.
  function void map_pages(lk_ptw_model ptw, bit [43:0] root, int mode, int t);
    for (int page = 0; page <= pages; page++) begin
      ptw.map(root, mode, pool_page_va(t, page), pool_page_pa(t, page), LK_PG_4K, 8'hc7);
      ptw.map(root, mode, pool_page_va(2, page), pool_page_pa(2, page), LK_PG_4K, 8'hc7);
    end
  endfunction

  // RANDOM OPS
  function int pick_size();
    return $urandom_range(3);
  endfunction

  function bit [11:0] pick_offset();
    int choice = $urandom_range(3);
    if (choice < 2) return 12'h0;
    if (choice == 2) return 12'($signed($urandom_range(128)) - 64);
    return 12'($urandom);
  endfunction

  function int pick_delay();
    if (max_delay == 0 || $urandom_range(1)) return 0;
    return $urandom_range(max_delay);
  endfunction

  // Aligned accesses use lines 0 to 3 and 63 of a page. A misaligned access
  // crosses a doubleword inside lines 0 to 3, sometimes into the next line,
  // or crosses the end of the page.
  function bit [63:0] pick_va(int t, int size, bit allow_split);
    int pool = $urandom_range(99) < shared_pct ? 2 : t;
    int bytes = 1 << size;
    bit [63:0] page_va = pool_page_va(pool, $urandom_range(pages - 1));
    bit [63:0] va;
    if (extra_pages[t].size() != 0 && $urandom_range(99) < extra_pct)
      page_va = extra_pages[t][$urandom_range(extra_pages[t].size() - 1)];
    va = pick_in_page(page_va, size, allow_split);
    if ($urandom_range(99) < noncanonical_pct) va[50] = ~va[50];
    return va;
  endfunction

  function bit [63:0] pick_in_page(bit [63:0] page_va, int size, bit allow_split);
    int bytes = 1 << size;
    int line;
    int word;
    if (!allow_split || bytes == 1 || $urandom_range(99) >= misalign_pct) begin
      line = line_pick[$urandom_range(LINES_IN_PAGE-1)];
      return page_va + 64'(line * 64 + $urandom_range(64 / bytes - 1) * bytes);
    end
    if ($urandom_range(99) < page_cross_pct)
      return page_va + 64'h1000 - 64'($urandom_range(bytes - 1, 1));
    line = $urandom_range(3);
    word = line == 3 ? $urandom_range(6) : $urandom_range(7);
    return page_va + 64'(line * 64 + word * 8 + 8 - $urandom_range(bytes - 1, 1));
  endfunction

  function bit [63:0] hot_va(int size);
    int bytes = 1 << size;
    bit [63:0] line_va = pool_page_va(2, 0) + 64'(line_pick[$urandom_range(HOT_LINES - 1)] * 64);
    return line_va + 64'($urandom_range(HOT_WORDS * 8 / bytes - 1) * bytes);
  endfunction

  function lk_op access (int t, int kind, int size, bit allow_split);
    lk_op op = new();
    op.thread = t;
    op.kind = kind;
    op.size = size;
    op.va = pick_va(t, size, allow_split);
    if (hot_pct != 0 && $urandom_range(99) < hot_pct) op.va = hot_va(size);
    op.offset = pick_offset();
    op.sign = $urandom_range(1);
    op.data = {$urandom, $urandom};
    op.delay = pick_delay();
    op.data_delay = pick_delay();
    return op;
  endfunction

  function lk_op random_op(int t);
    int roll = $urandom_range(99);
    if (roll < fence_pct) begin
      lk_op op = new();
      op.thread = t;
      op.kind   = LK_KIND_FENCE;
      return op;
    end
    if (roll < fence_pct + atomic_pct) begin
      int   size = $urandom_range(LK_SIZE_DOUBLE, LK_SIZE_WORD);
      lk_op op = access (t, LK_KIND_AMO, size, 0);
      if ($urandom_range(99) < misaligned_atomic_pct)
        op.va += 64'($urandom_range((1 << size) - 1, 1));
      op.aq = $urandom_range(1);
      op.rl = $urandom_range(1);
      if ($urandom_range(1)) begin
        op.amo_op = $urandom_range(LK_AMO_MAXU);
      end else begin
        lk_op sc = access (t, LK_KIND_SC, size, 0);
        op.kind = LK_KIND_LR;
        sc.va   = op.va;
        sc.aq   = $urandom_range(1);
        sc.rl   = $urandom_range(1);
        queued[t].push_back(sc);
      end
      return op;
    end
    if (roll < fence_pct + atomic_pct + load_pct) return random_load(t);
    return access (t, LK_KIND_STORE, pick_size(), 1);
  endfunction

  // A repeated load takes the address and size of the thread's previous load,
  // which makes same-address pairs that line events can split.
  function lk_op random_load(int t);
    lk_op op = access (t, LK_KIND_LOAD, pick_size(), 1);
    if (repeat_pct != 0 && last_load_size[t] >= 0 && $urandom_range(99) < repeat_pct) begin
      op.va   = last_load_va[t];
      op.size = last_load_size[t];
    end
    last_load_va[t]   = op.va;
    last_load_size[t] = op.size;
    return op;
  endfunction

  // PERF PROGRAMS
  function bit [63:0] perf_line(int t, bit store, int line);
    return (store ? PERF_STORE_VA : PERF_LOAD_VA) + 64'(t) * 64'h1_0000 + 64'(line * 64);
  endfunction

  function lk_op fixed(int t, int kind, bit [63:0] va, bit [63:0] data);
    lk_op op = new();
    op.thread = t;
    op.kind = kind;
    op.size = LK_SIZE_DOUBLE;
    op.va = va;
    op.data = data;
    return op;
  endfunction

  // Brings every perf line into the L1, and leaves a pointer chain in thread 0's
  // load lines for the load-to-use measurement.
  function void perf_warm();
    for (int t = 0; t < 2; t++) begin
      for (int line = 0; line < PERF_LOAD_LINES; line++) begin
        queued[t].push_back(fixed(t, LK_KIND_LOAD, perf_line(t, 0, line), 0));
      end
      for (int line = 0; line < PERF_STORE_LINES; line++) begin
        queued[t].push_back(fixed(t, LK_KIND_STORE, perf_line(t, 1, line), {$urandom, $urandom}));
      end
    end
    for (int link = 0; link < CHASE_LINKS; link++) begin
      bit [63:0] pointer = perf_line(0, 0, 9 + link) + 64'h8;
      queued[0].push_back(fixed(0, LK_KIND_STORE, perf_line(0, 0, 8 + link) + 64'h8, pointer));
    end
  endfunction

  // Each load of the chain takes its base from the value of the one before.
  function void perf_chase();
    chase.delete();
    for (int link = 0; link <= CHASE_LINKS; link++) begin
      lk_op op = fixed(0, LK_KIND_LOAD, perf_line(0, 0, 8 + link) + 64'h8, 0);
      if (link != 0) op.producer = chase[link-1];
      chase.push_back(op);
      queued[0].push_back(op);
    end
  endfunction

  // Aligned doublewords only, loads and stores on their own lines, so that
  // nothing forwards, waits or replays. By default every third op is a store,
  // which keeps the one store-kind alloc lane busy without holding back either
  // thread.
  function lk_op perf_op(int t);
    bit store = perf_store_every != 0 && made[t] % perf_store_every == perf_store_every - 1;
    return perf_access(t, store);
  endfunction

  function lk_op perf_access(int t, bit store);
    int line = $urandom_range(store ? PERF_STORE_LINES - 1 : PERF_LOAD_LINES - 1);
    bit [63:0] va = perf_line(t, store, line) + 64'($urandom_range(7) * 8);
    bit [63:0] data = {$urandom, $urandom};
    return fixed(t, store ? LK_KIND_STORE : LK_KIND_LOAD, va, data);
  endfunction

  function lk_op miss_op(int t);
    longint line = (miss_lines / MISS_SETS) * 256 + MISS_FIRST_SET + miss_lines % MISS_SETS;
    miss_lines++;
    return fixed(t, LK_KIND_LOAD, MISS_VA + 64'(line * 64) + 64'($urandom_range(7) * 8), 0);
  endfunction

  // FILTER PROGRAMS
  function bit [63:0] filter_line(int t, bit store, int line);
    return FILTER_VA + 64'(filter_tags[t][store][line]) * 64'h4000 + 64'(line * 64);
  endfunction

  // Lines that share an L1 set take distinct tags.
  function void filter_draw_tags();
    for (int line = 0; line < FILTER_LOAD_LINES; line++) begin
      bit [FILTER_TAG_BITS-1:0] taken[$];
      for (int t = 0; t < 2; t++) begin
        for (int store = 0; store < 2; store++) begin
          bit [FILTER_TAG_BITS-1:0] tag;
          bit fresh;
          do begin
            tag   = $urandom;
            fresh = 1;
            foreach (taken[k]) if (taken[k] == tag) fresh = 0;
          end while (!fresh);
          taken.push_back(tag);
          filter_tags[t][store][line] = tag;
        end
      end
    end
  endfunction

  function void filter_warm();
    filter_draw_tags();
    for (int t = 0; t < 2; t++) begin
      for (int line = 0; line < FILTER_LOAD_LINES; line++)
        queued[t].push_back(fixed(t, LK_KIND_LOAD, filter_line(t, 0, line), 0));
      for (int line = 0; line < FILTER_STORE_LINES; line++)
        queued[t].push_back(fixed(t, LK_KIND_STORE, filter_line(t, 1, line), {$urandom, $urandom}));
    end
  endfunction

  // A round holds its loads in the LQ behind a store whose data the caller
  // releases. The stores between them are older than the loads and wait for
  // the caller to release their addresses.
  function void filter_round(int t, int loads, int stores_count, output lk_op blocker,
                             ref lk_op stores[$], ref lk_op load_ops[$]);
    int picked[$];
    blocker = fixed(t, LK_KIND_STORE, filter_line(t, 1, $urandom_range(FILTER_STORE_LINES - 1)),
                    {$urandom, $urandom});
    blocker.data_delay = 1 << 30;
    queued[t].push_back(blocker);
    for (int i = 0; i < stores_count; i++) begin
      lk_op op = fixed(t, LK_KIND_STORE,
                       filter_line(t, 1, $urandom_range(FILTER_STORE_LINES - 1)) +
                       64'($urandom_range(7) * 8), {$urandom, $urandom});
      op.delay = 1 << 30;
      stores.push_back(op);
      queued[t].push_back(op);
    end
    while (picked.size() < loads) begin
      int line = $urandom_range(FILTER_LOAD_LINES - 1);
      bit fresh = 1;
      foreach (picked[i]) if (picked[i] == line) fresh = 0;
      if (!fresh) continue;
      picked.push_back(line);
      load_ops.push_back(fixed(t, LK_KIND_LOAD,
                               filter_line(t, 0, line) + 64'($urandom_range(7) * 8), 0));
      queued[t].push_back(load_ops[load_ops.size()-1]);
    end
  endfunction

  // DEPENDENCE PREDICTOR PROGRAMS
  localparam bit [47:0] MDP_STORE_PC = 48'h2_0040;
  localparam bit [47:0] MDP_LOAD_PC = 48'h2_0184;

  function bit [63:0] mdp_va(int t);
    return pool_page_va(t, 1) + 64'h48;
  endfunction

  // One pass of the loop body: a store whose base comes late and a younger load
  // of the same doubleword, from the same two PCs in every pass.
  function void mdp_iteration(int t, int store_delay, output lk_op store, output lk_op load);
    store = fixed(t, LK_KIND_STORE, mdp_va(t), {$urandom, $urandom});
    store.pc = MDP_STORE_PC;
    store.offset = 12'h10;
    store.delay = store_delay;
    load = fixed(t, LK_KIND_LOAD, mdp_va(t), 0);
    load.pc = MDP_LOAD_PC;
    load.offset = 12'h10;
    // The core model takes a prediction at the end of the cycle after the alloc,
    // too late to hold a load issued in that cycle, so the load waits one more.
    load.delay = 1;
    queued[t].push_back(store);
    queued[t].push_back(load);
  endfunction

  // NEXT OP
  function bit done(int t);
    return queued[t].size() == 0 && !perf_stream && !miss_stream && !store_stream &&
        (!thread_on[t] || made[t] >= ops_per_thread);
  endfunction

  function lk_op next(int t);
    if (queued[t].size() != 0) return queued[t].pop_front();
    if (perf_stream && perf_thread[t]) begin
      made[t]++;
      return perf_op(t);
    end
    if (miss_stream && t == 1) begin
      made[t]++;
      return miss_op(t);
    end
    if (store_stream && t == 1) begin
      made[t]++;
      return perf_access(t, $urandom_range(99) < store_share);
    end
    if (perf_stream || miss_stream || store_stream) return null;
    if (!thread_on[t] || made[t] >= ops_per_thread) return null;
    made[t]++;
    return random_op(t);
  endfunction
endclass

// CASE FILES
// One transaction per line, led by its cycle counted from the first cycle after
// reset, in the transaction language of the interface specification. A cycle
// may also be written NAME+N, counted from a mark that the run observes. A load's
// issue line may add pipe=P, which issues the load on that pipe only and ahead of
// loads that name no pipe.
typedef class lk_case_xlat;
typedef class lk_reg_agent;
typedef class lk_reg_access;

class lk_case_event;
  longint at;
  string mark;  // mark the cycle counts from, or empty
  longint offset;
  string verb;
  string words[$];
  string line;
  int number;
  bit done;  // handed to the core, or checked
  int hits;  // matching events seen, for expect lines over the whole run
  lk_op op;  // op of an alloc line
endclass

// A mark takes the case cycle of an event that the run observes, less its since
// cycle: the first L1 write of a thread's store buffer entry to a line (drain),
// the transfer of a snoop (snoop), the first DATA beat of a fill (fill), or the
// ordered completion of an op (ordered). Lines counted from it are then aligned
// on the latency that the run has shown.
class lk_case_mark;
  string name;
  string kind;
  int thread;
  bit [33:0] line;
  bit [7:0] rob;
  longint since;
  longint value = -1;
  int number;
endclass

// The end of a pass that an expect line names, or that a port shows: a load
// writeback, or a store complete as HIT or EXCEPT. Fields left at -1 or unset
// are not judged.
class lk_case_outcome;
  int outcome = -1;
  int reason = -1;
  bit has_data;
  bit [63:0] data;
  int fwd_sq = -1;
  bit has_cause;
  int cause;
  bit has_tval;
  bit [63:0] tval;
endclass

class lk_case;
  localparam longint LATER = 64'h1 << 40;  // cycle of a line whose mark is not yet known

  lk_core core;
  lk_l2_model l2;
  lk_mem mem;
  lk_reg_agent regs;
  lk_case_xlat xlat;  // once a line names page tables or levels
  string name;
  lk_case_event events[$];
  lk_case_event expects[$];
  lk_case_mark marks[$];
  lk_op ops[2][bit [7:0]];  // by thread and ROB id, the latest alloc line
  lk_op loads_by_case[$];  // case LQ numbers in alloc order
  lk_op stores_by_case[$];
  longint base = -1;
  longint last_at;
  longint settle = 200;
  int checked;
  int skipped;
  int errors;
  longint drains[bit [34:0]][$];  // {thread, line}: first bank cycles of its writes
  longint snoops[bit [33:0]][$];  // transfer cycles by line
  longint fills[bit [33:0]][$];  // first DATA beat cycles by line
  bit [33:0] request_line[int];  // by L2 transaction id
  bit [33:0] snoop_lines[$];  // every snoop taken, in order
  longint snoop_answers[$];  // cycle of the answer of each, in the same order
  longint completions[bit [8:0]][$];  // {thread, ROB id}: ordered completion cycles
  lk_op walk_waiters[$];  // loads whose latest pass replayed for a TLB miss
  bit show_ports;  // print the port events of the run (+CASE_PORTS=1)
  int reset_length;  // cycles of rst_n low asked by a reset line, 0 for none

  function new(string name, lk_mem mem, lk_l2_model l2);
    int given;
    this.name = name;
    this.mem  = mem;
    this.l2   = l2;
    if ($value$plusargs("CASE_PORTS=%d", given)) show_ports = given != 0;
  endfunction

  function void fail(string message);
    errors++;
    $error("case %s, cycle %0d: %s", name, base < 0 ? -1 : lk_cycle - base, message);
  endfunction

  // PARSING
  function void split(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      // Tab, line feed and carriage return by code.
      if (c == " " || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function bit [63:0] number(string text);
    string digits = "";
    bit [63:0] value;
    bit hex = text.len() > 2 && text.substr(0, 1) == "0x";
    for (int i = hex ? 2 : 0; i < text.len(); i++) begin
      if (text[i] != "_") digits = {digits, string'(text[i])};
    end
    if (hex) void'($sscanf(digits, "%h", value));
    else void'($sscanf(digits, "%d", value));
    return value;
  endfunction

  function bit is_digit(byte c);
    return c >= "0" && c <= "9";
  endfunction

  // Value of KEY=VALUE among the words, or the default.
  function bit field(string words[$], string key, output string value);
    foreach (words[i]) begin
      int eq = -1;
      for (int j = 0; j < words[i].len(); j++) begin
        if (words[i][j] == "=") begin
          eq = j;
          break;
        end
      end
      if (eq > 0 && words[i].substr(0, eq - 1) == key) begin
        value = words[i].substr(eq + 1, words[i].len() - 1);
        return 1;
      end
    end
    return 0;
  endfunction

  function bit has_word(string words[$], string word);
    foreach (words[i]) if (words[i] == word) return 1;
    return 0;
  endfunction

  // A cycle is N, or NAME+N for N cycles after a mark.
  function bit parse_cycle(string text, lk_case_event e);
    e.mark   = "";
    e.offset = 0;
    if (text.len() == 0) return 0;
    if (is_digit(text[0])) begin
      e.at = number(text);
      return 1;
    end
    for (int i = 1; i < text.len(); i++) begin
      if (text[i] == "+" && i + 1 < text.len() && is_digit(text[i+1])) begin
        e.mark = text.substr(0, i - 1);
        e.offset = number(text.substr(i + 1, text.len() - 1));
        e.at = LATER;
        return 1;
      end
    end
    return 0;
  endfunction

  function lk_case_mark mark_named(string name);
    foreach (marks[i]) if (marks[i].name == name) return marks[i];
    return null;
  endfunction

  function bit load(string path);
    int fd = $fopen(path, "r");
    string line;
    int line_number = 0;
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      lk_case_event event_ = new();
      string words[$];
      bit is_expect;
      line_number++;
      split(line, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      event_.line   = line;
      event_.number = line_number;

      // mark NAME drain|snoop|fill [tT] pa=PA since=CYCLE, or NAME ordered tT rob=ID
      if (words[0] == "mark") begin
        lk_case_mark mark = new();
        string value;
        bit known;
        mark.number = line_number;
        known = words.size() >= 3 && (words[2] == "drain" || words[2] == "snoop" ||
                                      words[2] == "fill" || words[2] == "ordered");
        if (known && words[2] == "ordered") known = field(words, "rob", value);
        else if (known) known = field(words, "pa", value);
        if (!known) begin
          fail($sformatf("line %0d: not a mark: %s", line_number, line));
          continue;
        end
        mark.name   = words[1];
        mark.kind   = words[2];
        mark.thread = thread_of(words);
        if (mark.kind == "ordered") mark.rob = number(value);
        else mark.line = number(value) >> 6;
        if (field(words, "since", value)) mark.since = number(value);
        marks.push_back(mark);
        continue;
      end

      // Page tables and the walker are set up before the run.
      if (words[0] inside {"table", "map", "walkfault", "walker"}) begin
        string problem;
        if (xlat == null) xlat = new(this);
        problem = xlat.setup(words);
        if (problem != "") fail($sformatf("line %0d: %s: %s", line_number, problem, line));
        continue;
      end

      // Expect lines led by "any" or "none" hold for the whole run. Other expect
      // lines without a cycle are notes for the reader and the reference model.
      is_expect = words[0] == "expect";
      if (is_expect) begin
        void'(words.pop_front());
        if (words.size() >= 2 && (words[0] == "any" || words[0] == "none")) begin
          event_.at = -1;
          event_.verb = words[1];
          event_.words = words;
          if (!(event_.verb inside {"violation", "ordered", "wb", "stc", "except", "l2"})) begin
            fail($sformatf(
                 "line %0d: only violation, ordered, wb, stc, except and l2 lines hold for the run: %s",
                 line_number,
                 line
                 ));
            continue;
          end
          if (!expect_words_known(event_)) continue;
          expects.push_back(event_);
          continue;
        end
        if (words.size() < 2 || !parse_cycle(words[0], event_)) begin
          skipped++;
          continue;
        end
      end else if (!parse_cycle(words[0], event_)) begin
        fail($sformatf("line %0d: no cycle: %s", line_number, line));
        continue;
      end
      void'(words.pop_front());
      if (words.size() == 0) begin
        fail($sformatf("line %0d: nothing after the cycle: %s", line_number, line));
        continue;
      end
      event_.verb  = words[0];
      event_.words = words;
      if (!is_expect && !(event_.verb inside {"alloc", "issue", "commit", "flush", "snoop", "reg",
                                               "l2", "write", "level", "sfence", "map",
                                               "walkfault", "reset"})) begin
        fail($sformatf("line %0d: unknown transaction: %s", line_number, line));
        continue;
      end
      if (!is_expect && event_.verb inside {"level", "sfence", "map", "walkfault"} && xlat == null)
        xlat = new(this);
      if (is_expect && !expect_words_known(event_)) continue;
      if (is_expect) expects.push_back(event_);
      else events.push_back(event_);
      if (event_.mark == "" && event_.at > last_at) last_at = event_.at;
    end
    $fclose(fd);
    foreach (events[i])
    if (events[i].mark != "" && mark_named(events[i].mark) == null)
      fail($sformatf("line %0d: no mark named %s", events[i].number, events[i].mark));
    foreach (expects[i])
    if (expects[i].mark != "" && mark_named(expects[i].mark) == null)
      fail($sformatf("line %0d: no mark named %s", expects[i].number, expects[i].mark));
    prepare();
    return 1;
  endfunction

  // Builds the ops of every alloc line, and fills their addresses, data and
  // times from the issue and commit lines, which name the latest alloc line
  // above them. The L2's data of a line is written into memory before the run.
  function void prepare();
    int loads = 0;
    int stores = 0;
    foreach (events[i]) begin
      lk_case_event e = events[i];
      string value;
      int t = thread_of(e.words);
      if (e.verb == "alloc") begin
        lk_op op = new();
        string kinds[6] = '{"ld", "st", "fence", "lr", "sc", "amo"};
        op.thread = t;
        op.kind   = -1;
        foreach (kinds[k]) if (e.words.size() > 2 && e.words[2] == kinds[k]) op.kind = k;
        if (op.kind < 0) begin
          fail($sformatf("line %0d: unknown kind: %s", e.number, e.line));
          continue;
        end
        if (field(e.words, "rob", value)) op.rob = number(value);
        if (field(e.words, "op", value)) op.amo_op = amo_op_of(value);
        op.aq = has_word(e.words, "aq");
        op.rl = has_word(e.words, "rl");
        op.fixed_rob = 1;
        op.size = LK_SIZE_DOUBLE;
        if (op.kind == LK_KIND_LOAD) begin
          op.case_lq = loads++;
          loads_by_case.push_back(op);
        end else begin
          op.case_sq = stores++;
          stores_by_case.push_back(op);
        end
        ops[t][op.rob] = op;
        e.op = op;
      end else if (e.verb == "issue") begin
        lk_op op = e.words.size() > 2 ? by_index(e.words[2] == "ld", e.words) : null;
        if (op == null) begin
          fail($sformatf("line %0d: issue of an op that no alloc line names", e.number));
          continue;
        end
        if (field(e.words, "va", value)) op.va = number(value);
        if (field(e.words, "sz", value)) op.size = $clog2(number(value));
        if (field(e.words, "data", value)) op.data = number(value);
        op.sign = has_word(e.words, "sext");
        if (field(e.words, "pipe", value)) op.case_pipe = number(value);
        e.op = op;
      end else if (e.verb == "commit") begin
        bit [7:0] rob;
        if (field(e.words, "rob", value)) rob = number(value);
        if (ops[t].exists(rob)) e.op = ops[t][rob];
        else fail($sformatf("line %0d: commit of an op that no alloc line names", e.number));
      end else if (e.verb == "l2" && e.words.size() > 1 && e.words[1] == "data") begin
        if (field(e.words, "pa", value)) begin
          bit [39:0] pa = number(value);
          bit [63:0] data = 0;
          if (field(e.words, "data", value)) data = number(value);
          for (int b = 0; b < 8; b++) mem.write_byte(pa + 40'(b), data[b*8+:8]);
        end
      end else if (e.verb == "level" && e.mark == "" && e.at == 0) begin
        apply_level(e);
      end
      time_event(e);
    end
  endfunction

  // Gives the op of a line the cycle of that line.
  function void time_event(lk_case_event e);
    if (e.op == null) return;
    case (e.verb)
      "alloc":  e.op.alloc_at = e.at;
      "commit": e.op.commit_at = e.at;
      "issue": begin
        if (e.words[2] == "ld") e.op.ld_at = e.at;
        else if (e.words[2] == "sta") e.op.sta_at = e.at;
        else e.op.std_at = e.at;
      end
      default:  ;
    endcase
  endfunction

  function int amo_op_of(string name);
    string names[9] = '{"swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu"};
    foreach (names[i]) if (names[i] == name) return i;
    return 0;
  endfunction

  function int thread_of(string words[$]);
    foreach (words[i]) if (words[i] == "t1") return 1;
    return 0;
  endfunction

  function lk_op by_index(bit is_load, string words[$]);
    string value;
    int index;
    if (!field(words, is_load ? "lq" : "sq", value)) return null;
    index = number(value);
    if (is_load) return index < loads_by_case.size() ? loads_by_case[index] : null;
    return index < stores_by_case.size() ? stores_by_case[index] : null;
  endfunction

  // RUNNING
  // Called in the first cycle after every reset. Snoops still open at a reset
  // are dropped with it and get no answer.
  function void start(longint now);
    if (base < 0 && xlat != null) xlat.attach();
    if (base < 0) base = now;
    snoop_lines.delete();
    snoop_answers.delete();
  endfunction

  function void apply_level(lk_case_event e);
    string problem = xlat.level(e.words);
    e.done = 1;
    if (problem != "") fail($sformatf("line %0d: %s: %s", e.number, problem, e.line));
    else xlat.relearn(thread_of(e.words), walk_waiters);
  endfunction

  // Hands ops to the core in alloc order, and sends the snoops and register
  // accesses of their cycle.
  function void step(longint now);
    longint at = now - base;
    foreach (events[i]) begin
      lk_case_event e = events[i];
      string value;
      // The core drives the levels before this step, so a level line is taken
      // one cycle early to be on the port in its own cycle.
      if (e.verb == "level" && !e.done && e.at <= at + 1) apply_level(e);
      // The testbench lowers rst_n 3 ns after the edge that follows this step, so
      // a reset line is also taken one cycle early. The first cycle after it is
      // its own cycle plus its length plus 3.
      if (e.verb == "reset" && !e.done && e.at <= at + 1) begin
        e.done = 1;
        reset_length = field(e.words, "cycles", value) ? int'(number(value)) : 2;
      end
      if (e.done || e.at > at) continue;
      if (e.verb == "alloc") begin
        e.done = 1;
        // A ROB id is taken again only once its op has been discarded.
        if (e.op != null && core.find(e.op.thread, e.op.rob) != null)
          fail($sformatf("line %0d: its ROB id is still live: %s", e.number, e.line));
        else if (e.op != null) core.pending[e.op.thread].push_back(e.op);
      end else if (e.verb == "snoop") begin
        e.done = 1;
        if (field(e.words, "pa", value)) begin
          bit [39:0] pa = number(value);
          l2.directed_snoop({pa[39:6], 6'h0}, e.words[1] == "inv");
        end
      end else if (e.verb == "l2" && e.words.size() > 1 && e.words[1] == "busy") begin
        // l2 busy pa=PA [data=D] until=PA2 [until_data=D2] [cycles=N] [putms=N]
        bit [63:0] data = 0;
        bit [63:0] until_data = 0;
        bit write = field(e.words, "data", value);
        bit until_write;
        int cycles = 4;
        int putms = 0;
        bit [39:0] pa;
        e.done = 1;
        if (write) data = number(value);
        until_write = field(e.words, "until_data", value);
        if (until_write) until_data = number(value);
        if (field(e.words, "cycles", value)) cycles = number(value);
        if (field(e.words, "putms", value)) putms = number(value);
        if (!field(e.words, "pa", value)) begin
          fail($sformatf("line %0d: a busy line needs pa=: %s", e.number, e.line));
        end else begin
          pa = number(value);
          if (!field(e.words, "until", value))
            fail($sformatf("line %0d: a busy line needs until=: %s", e.number, e.line));
          else l2.busy_round(pa, write, data, 40'(number(value)), until_write, until_data, cycles,
                            putms);
        end
      end else if (e.verb == "write") begin
        // An outside core writes a doubleword, after taking the line from the L1.
        bit [63:0] data = 0;
        bit [7:0] mask = 8'hff;
        e.done = 1;
        if (field(e.words, "data", value)) data = number(value);
        if (field(e.words, "mask", value)) mask = number(value);
        if (field(e.words, "pa", value)) l2.directed_write(40'(number(value)) & ~40'h7, mask, data);
        else fail($sformatf("line %0d: a write needs pa=: %s", e.number, e.line));
      end else if (e.verb == "sfence") begin
        string problem = xlat.sfence(e.words);
        e.done = 1;
        if (problem != "") fail($sformatf("line %0d: %s: %s", e.number, problem, e.line));
        else xlat.relearn(thread_of(e.words), walk_waiters);
      end else if (e.verb == "map" || e.verb == "walkfault") begin
        string problem = xlat.setup(e.words);
        e.done = 1;
        if (problem != "") fail($sformatf("line %0d: %s: %s", e.number, problem, e.line));
      end else if (e.verb == "reg") begin
        lk_reg_access access = new();
        e.done = 1;
        access.write = e.words.size() > 1 && e.words[1] == "write";
        if (field(e.words, "addr", value)) access.addr = number(value);
        if (field(e.words, "data", value)) access.wdata = number(value);
        if (regs == null) fail($sformatf("line %0d: no register agent: %s", e.number, e.line));
        else regs.queue.push_back(access);
      end else begin
        e.done = 1;
      end
    end
  endfunction

  function bit alloc_allowed(lk_op op, longint now);
    return op.alloc_at < 0 || now - base >= op.alloc_at;
  endfunction

  // An issue without a line, or with a mark never seen, waits until the case has
  // run out, then goes at once.
  function bit issue_allowed(lk_op op, longint now, longint at);
    if (at < 0 || at == LATER) return now - base > last_at + settle && op.va != 0;
    return now - base >= at;
  endfunction

  function bit commit_allowed(lk_op op, longint now);
    if (op.commit_at < 0 || op.commit_at == LATER) return now - base > last_at + settle;
    return now - base >= op.commit_at;
  endfunction

  // A flush line goes in its cycle if its op is still uncommitted, and ops the
  // case never issues are flushed once the case has run out.
  function lk_op flush_due(int t, longint now);
    longint at = now - base;
    foreach (events[i]) begin
      lk_case_event e = events[i];
      string value;
      bit [7:0] rob;
      if (e.verb != "flush" || e.at != at || thread_of(e.words) != t) continue;
      if (field(e.words, "rob", value)) rob = number(value);
      return core.find(t, rob);
    end
    if (at > last_at + 2 * settle) begin
      for (int i = 0; i < core.live[t].size(); i++) begin
        lk_op op = core.live[t][i];
        if (op.committed) continue;
        if ((op.kind == LK_KIND_LOAD && op.ld_at < 0 && op.va == 0) ||
            (op.needs_sta() && op.sta_at < 0 && op.va == 0))
          return op;
      end
    end
    return null;
  endfunction

  // Every line has had its cycle and the case has settled. A line whose mark was
  // never seen does not hold the end, and fails the case.
  function bit over(longint now);
    foreach (events[i]) if (!events[i].done && events[i].at != LATER) return 0;
    return base >= 0 && now - base > last_at + settle;
  endfunction

  // A transfer that could not go in its line's cycle shifts the exact checks
  // that follow it, so it is reported.
  function void note(string what, lk_op op, longint at, longint now);
    if (at >= 0 && now - base != at)
      $display(
          "case %s: %s of %s in cycle %0d, its line gives %0d",
          name,
          what,
          op.describe(),
          now - base,
          at
      );
  endfunction

  // MARKS
  // The reference model keeps the cycle of a store buffer write's first bank
  // until the write is done, and then the cycle from which loads may see each
  // byte, one later. A write whose first bank and end fall in one cycle is only
  // found in the byte history, so both are read.
  function void note_drain(bit [34:0] key, longint cycle);
    if (drains.exists(key) && has_cycle(drains[key], cycle)) return;
    drains[key].push_back(cycle);
  endfunction

  function bit has_cycle(longint cycles[$], longint cycle);
    foreach (cycles[k]) if (cycles[k] == cycle) return 1;
    return 0;
  endfunction

  // Earliest of the cycles at or after case cycle since, or -1.
  function longint first_from(longint cycles[$], longint since);
    longint seen = -1;
    foreach (cycles[k])
    if (cycles[k] - base >= since && (seen < 0 || cycles[k] < seen)) seen = cycles[k];
    return seen;
  endfunction

  function void watch_drain(int t, bit [33:0] line);
    for (int b = 0; b < 64; b++) begin
      bit [39:0] pa = {line, 6'(b)};
      lk_rvwmo_value history[$];
      if (!core.model.memory.exists(pa)) continue;
      history = core.model.memory[pa].history;
      foreach (history[h]) begin
        lk_rvwmo_write w = history[h].write;
        if (w != null && w.thread == t) note_drain({t[0], line}, w.seen_from - 1);
      end
    end
  endfunction

  function longint first_drain(int t, bit [33:0] line, longint since);
    bit [34:0] key = {t[0], line};
    return drains.exists(key) ? first_from(drains[key], since) : -1;
  endfunction

  function void watch(longint now);
    virtual lk_l2_if l2_vif = core.l2_vif;
    string value;
    if (core.model != null) begin
      foreach (core.model.write_start[key]) note_drain(key, core.model.write_start[key]);
      foreach (marks[i]) if (marks[i].kind == "drain") watch_drain(marks[i].thread, marks[i].line);
      foreach (expects[i])
      if (expects[i].verb == "drain" && field(expects[i].words, "pa", value))
        watch_drain(thread_of(expects[i].words), 34'(number(value) >> 6));
    end
    if (l2_vif.snp_valid === 1'b1 && l2_vif.snp_ready === 1'b1) begin
      snoops[l2_vif.snp_line].push_back(now);
      snoop_lines.push_back(l2_vif.snp_line);
    end
    if (l2_vif.snp_rsp_valid === 1'b1 && l2_vif.snp_rsp_ready === 1'b1 &&
        l2_vif.snp_rsp_opcode != LK_SNPRSP_GRANTACK && l2_vif.snp_rsp_beat == 0)
      snoop_answers.push_back(now);
    if (core.vif.ord_valid === 1'b1)
      completions[{core.vif.ord_thread, core.vif.ord_rob}].push_back(now);
    watch_walks(now);
    if (l2_vif.l2_req_valid === 1'b1 && l2_vif.l2_req_ready === 1'b1 &&
        l2_vif.l2_req_opcode != LK_L2_PUTM)
      request_line[int'(l2_vif.l2_req_id)] = l2_vif.l2_req_line;
    if (l2_vif.l2_rsp_valid === 1'b1 && l2_vif.l2_rsp_opcode == LK_L2_DATA &&
        l2_vif.l2_rsp_beat == 0 && request_line.exists(
            int'(l2_vif.l2_rsp_id)
        ))
      fills[request_line[int'(l2_vif.l2_rsp_id)]].push_back(now);
    foreach (marks[i]) begin
      lk_case_mark mark = marks[i];
      longint seen = -1;
      if (mark.value >= 0) continue;
      if (mark.kind == "drain") begin
        seen = first_drain(mark.thread, mark.line, mark.since);
      end else if (mark.kind == "snoop" && snoops.exists(mark.line)) begin
        seen = first_from(snoops[mark.line], mark.since);
      end else if (mark.kind == "fill" && fills.exists(mark.line)) begin
        seen = first_from(fills[mark.line], mark.since);
      end else if (mark.kind == "ordered" && completions.exists({mark.thread[0], mark.rob})) begin
        seen = first_from(completions[{mark.thread[0], mark.rob}], mark.since);
      end
      if (seen < 0) continue;
      mark.value = seen - base - mark.since;
      $display("case %s: mark %s is %0d (line %0d)", name, mark.name, mark.value, mark.number);
      resolve(mark);
    end
  endfunction

  // Keeps the loads that wait for a walk, and prints the translation traffic
  // with the load and store results when asked to.
  function void watch_walks(longint now);
    virtual lk_core_if vif = core.vif;
    virtual lk_ptw_if  ptw_vif = core.ptw.vif;
    for (int p = 0; p < LK_LD_PIPES; p++) begin
      lk_op op;
      int   outcome;
      if (vif.wb_valid[p] !== 1'b1) continue;
      op = core.find(vif.wb_thread[p], vif.wb_rob[p*LK_ROB_W+:LK_ROB_W]);
      outcome = vif.wb_outcome[p*LK_OUTCOME_W+:LK_OUTCOME_W];
      if (show_ports)
        $display(
            "case %s: %0d wb t%0d rob=0x%02h outcome %0d reason %0d data 0x%0h cause %0d",
            name,
            now - base,
            vif.wb_thread[p],
            vif.wb_rob[p*LK_ROB_W+:LK_ROB_W],
            outcome,
            vif.wb_reason[p*LK_REASON_W+:LK_REASON_W],
            vif.wb_data[p*LK_XLEN+:LK_XLEN],
            vif.wb_cause[p*LK_CAUSE_W+:LK_CAUSE_W]
        );
      if (op == null || outcome != LK_OUT_REPLAY ||
          vif.wb_reason[p*LK_REASON_W+:LK_REASON_W] != LK_RPL_TLB)
        continue;
      foreach (walk_waiters[i]) if (walk_waiters[i] == op) op = null;
      if (op != null) walk_waiters.push_back(op);
    end
    for (int i = walk_waiters.size() - 1; i >= 0; i--)
    if (walk_waiters[i].final_wb || walk_waiters[i].discarded) walk_waiters.delete(i);
    if (!show_ports) return;
    if (vif.stc_valid === 1'b1)
      $display(
          "case %s: %0d stc t%0d rob=0x%02h except %0d cause %0d",
          name,
          now - base,
          vif.stc_thread,
          vif.stc_rob,
          vif.stc_except,
          vif.stc_cause
      );
    if (vif.sfence_valid === 1'b1)
      $display(
          "case %s: %0d sfence t%0d va %0d:0x%0h asid %0d:%0d",
          name,
          now - base,
          vif.sfence_thread,
          vif.sfence_va_valid,
          vif.sfence_va,
          vif.sfence_asid_valid,
          vif.sfence_asid
      );
    if (ptw_vif.ptw_req_valid === 1'b1 && ptw_vif.ptw_req_ready === 1'b1)
      $display(
          "case %s: %0d walk t%0d vpn 0x%0h",
          name,
          now - base,
          ptw_vif.ptw_req_thread,
          ptw_vif.ptw_req_vpn
      );
    if (ptw_vif.ptw_rsp_valid === 1'b1)
      $display(
          "case %s: %0d walk answer t%0d fault %0d pte 0x%0h",
          name,
          now - base,
          ptw_vif.ptw_rsp_thread,
          ptw_vif.ptw_rsp_fault,
          ptw_vif.ptw_rsp_pte
      );
  endfunction

  function void resolve(lk_case_mark mark);
    foreach (events[i]) begin
      lk_case_event e = events[i];
      if (e.mark != mark.name) continue;
      e.at = e.offset + mark.value;
      if (e.at > last_at) last_at = e.at;
      if (e.at <= lk_cycle - base) fail($sformatf("line %0d comes too late: %s", e.number, e.line));
      time_event(e);
    end
    foreach (expects[i]) begin
      if (expects[i].mark != mark.name) continue;
      expects[i].at = expects[i].offset + mark.value;
      if (expects[i].at > last_at) last_at = expects[i].at;
    end
  endfunction

  // CHECKS
  // Checks the expect lines of this cycle that name a port event exactly, and
  // counts the events that lines over the whole run name.
  function void check(longint now);
    longint at = now - base;
    watch(now);
    foreach (expects[i]) begin
      lk_case_event e = expects[i];
      if (e.at < 0) begin
        count_run_event(e);
        continue;
      end
      if (e.at != at) continue;
      e.done = 1;
      case (e.verb)
        "wb", "stc", "except": check_pass(e);
        "violation": check_violation(e);
        "l2": check_l2(e);
        "ordered": check_ordered(e);
        "reg": check_reg(e);
        "drain", "fill": ;  // judged a cycle later, once the event is recorded
        "answer": check_answer(e);
        "ready": check_ready(e);
        default: fail($sformatf("line %0d: the testbench cannot check: %s", e.number, e.line));
      endcase
    end
    foreach (expects[i]) begin
      if (expects[i].verb == "drain" && expects[i].at >= 0 && expects[i].at == at - 1)
        check_drain(expects[i]);
      if (expects[i].verb == "fill" && expects[i].at >= 0 && expects[i].at == at - 1)
        check_fill(expects[i]);
    end
  endfunction

  function bit run_event_matches(lk_case_event e);
    virtual lk_core_if vif = core.vif;
    string value;
    if (e.verb == "l2") return l2_taken(e);
    if (e.verb == "violation") begin
      if (vif.viol_valid !== 1'b1 || vif.viol_thread != thread_of(e.words)) return 0;
      return !field(e.words, "rob", value) || vif.viol_rob == 8'(number(value));
    end
    if (vif.ord_valid !== 1'b1 || vif.ord_thread != thread_of(e.words)) return 0;
    if (field(e.words, "rob", value) && vif.ord_rob != 8'(number(value))) return 0;
    return !field(e.words, "data", value) || vif.ord_data == number(value);
  endfunction

  // An l2 line led by any or none matches a request in the cycle it is taken.
  function bit l2_taken(lk_case_event e);
    virtual lk_l2_if l2_vif = core.l2_vif;
    string opcodes[4] = '{"gets", "getm", "upgrade", "putm"};
    string value;
    int opcode = -1;
    if (e.words.size() < 3) return 0;
    foreach (opcodes[i]) if (e.words[2] == opcodes[i]) opcode = i;
    if (opcode < 0 || l2_vif.l2_req_valid !== 1'b1 || l2_vif.l2_req_ready !== 1'b1) return 0;
    if (l2_vif.l2_req_beat !== 1'b0 || l2_vif.l2_req_opcode != opcode) return 0;
    if (field(e.words, "pa", value) && l2_vif.l2_req_line != number(value) >> 6) return 0;
    return !field(e.words, "id", value) || l2_vif.l2_req_id == number(value);
  endfunction

  function void count_run_event(lk_case_event e);
    if (e.verb inside {"wb", "stc", "except"}) begin
      watch_pass(e);
      return;
    end
    if (!run_event_matches(e)) return;
    e.hits++;
    if (e.words[0] == "none") fail($sformatf("line %0d: seen: %s", e.number, e.line));
  endfunction

  // PASSES
  // A wb line names a load by its case LQ number, an stc line a store-kind op by
  // its case SQ number, and an except line any op by its ROB id.
  function lk_op op_of(lk_case_event e);
    string value;
    int t = thread_of(e.words);
    if (e.verb == "wb") return by_index(1, e.words);
    if (e.verb == "stc") return by_index(0, e.words);
    if (!field(e.words, "rob", value) || !ops[t].exists(8'(number(value)))) return null;
    return ops[t][8'(number(value))];
  endfunction

  function int reason_of(string name);
    string reasons[8] = '{"bank", "tlb", "mshr", "stdata", "partial", "atomic", "miss", "probe"};
    foreach (reasons[r]) if (reasons[r] == name) return r;
    return -1;
  endfunction

  function string outcome_name(int outcome);
    string names[5] = '{"hit", "fwd=sq", "fwd=sb", "replay", "except"};
    return outcome >= 0 && outcome < 5 ? names[outcome] : $sformatf("%0d", outcome);
  endfunction

  // Every word of a wb, stc or except expect line is known, up to a note in
  // parentheses. Returns the first unknown word, or "".
  function string unknown_word(string words[$], int from, string bare[$], string keys[$]);
    for (int i = from; i < words.size(); i++) begin
      string key = words[i];
      bit known = 0;
      if (words[i][0] == "(") break;
      for (int j = 0; j < words[i].len(); j++) begin
        if (words[i][j] == "=") begin
          key = words[i].substr(0, j);
          break;
        end
      end
      foreach (bare[k]) if (words[i] == bare[k]) known = 1;
      foreach (keys[k]) if (key == {keys[k], "="}) known = 1;
      if (!known) return words[i];
    end
    return "";
  endfunction

  function bit expect_words_known(lk_case_event e);
    string bare[$];
    string keys[$];
    string value;
    string odd;
    int from = e.words[0] == e.verb ? 1 : 2;
    if (!(e.verb inside {"wb", "stc", "except"})) return 1;
    bare = '{"t0", "t1"};
    keys = '{"cause", "tval"};
    if (e.verb == "wb") begin
      bare = '{"t0", "t1", "hit", "except"};
      keys = '{"lq", "fwd", "replay", "data", "cause", "tval"};
    end else if (e.verb == "stc") begin
      bare = '{"t0", "t1", "ok", "except"};
      keys = '{"sq", "cause", "tval"};
    end else begin
      keys = '{"rob", "cause", "tval"};
    end
    odd = unknown_word(e.words, from, bare, keys);
    if (odd == "" && field(e.words, "replay", value) && reason_of(value) < 0) odd = value;
    if (odd == "" && field(e.words, "fwd", value) && value != "sb" && value.substr(0, 1) != "sq")
      odd = value;
    if (odd == "") return 1;
    fail($sformatf("line %0d: unknown word %s: %s", e.number, odd, e.line));
    return 0;
  endfunction

  // The outcome an expect line names. A store complete is HIT without an
  // exception (ok) and EXCEPT with one, and a cause or tval implies EXCEPT.
  function lk_case_outcome wanted(lk_case_event e);
    lk_case_outcome want = new();
    string value;
    if (has_word(e.words, "hit") || has_word(e.words, "ok")) want.outcome = LK_OUT_HIT;
    if (field(e.words, "fwd", value)) begin
      want.outcome = value == "sb" ? LK_OUT_FWD_SB : LK_OUT_FWD_SQ;
      if (value.len() > 2 && value.substr(0, 1) == "sq") begin
        int index = number(value.substr(2, value.len() - 1));
        if (index < stores_by_case.size()) want.fwd_sq = stores_by_case[index].sq;
        else fail($sformatf("line %0d: no store %s: %s", e.number, value, e.line));
      end
    end
    if (field(e.words, "replay", value)) begin
      want.outcome = LK_OUT_REPLAY;
      want.reason  = reason_of(value);
    end
    want.has_data = field(e.words, "data", value);
    if (want.has_data) want.data = number(value);
    want.has_cause = field(e.words, "cause", value);
    if (want.has_cause) want.cause = number(value);
    want.has_tval = field(e.words, "tval", value);
    if (want.has_tval) want.tval = number(value);
    if (e.verb == "except" || has_word(e.words, "except") || want.has_cause || want.has_tval)
      want.outcome = LK_OUT_EXCEPT;
    return want;
  endfunction

  // The op's writeback or store complete in this cycle, or null.
  function lk_case_outcome seen_pass(lk_op op);
    virtual lk_core_if vif = core.vif;
    lk_case_outcome seen;
    if (op.kind != LK_KIND_LOAD) begin
      if (vif.stc_valid !== 1'b1 || vif.stc_thread != op.thread || vif.stc_rob != op.rob)
        return null;
      seen = new();
      seen.outcome = vif.stc_except ? LK_OUT_EXCEPT : LK_OUT_HIT;
      seen.cause = vif.stc_cause;
      seen.tval = vif.stc_tval;
      return seen;
    end
    for (int p = 0; p < LK_LD_PIPES; p++) begin
      if (vif.wb_valid[p] !== 1'b1 || vif.wb_thread[p] != op.thread ||
          vif.wb_rob[p*LK_ROB_W+:LK_ROB_W] != op.rob)
        continue;
      seen = new();
      seen.outcome = vif.wb_outcome[p*LK_OUTCOME_W+:LK_OUTCOME_W];
      seen.reason = vif.wb_reason[p*LK_REASON_W+:LK_REASON_W];
      seen.data = vif.wb_data[p*LK_XLEN+:LK_XLEN];
      seen.fwd_sq = vif.wb_fwd_sq[p*8+:8];
      seen.cause = vif.wb_cause[p*LK_CAUSE_W+:LK_CAUSE_W];
      seen.tval = vif.wb_tval[p*LK_XLEN+:LK_XLEN];
      return seen;
    end
    return null;
  endfunction

  // First difference between the named and the seen outcome, or "".
  function string differs(lk_case_outcome want, lk_case_outcome seen);
    if (want.outcome >= 0 && seen.outcome != want.outcome)
      return $sformatf(
          "outcome %s, expected %s", outcome_name(seen.outcome), outcome_name(want.outcome)
      );
    if (want.reason >= 0 && seen.reason != want.reason)
      return $sformatf("replay reason %0d, expected %0d", seen.reason, want.reason);
    if (want.has_data && want.outcome != LK_OUT_REPLAY && seen.data != want.data)
      return $sformatf("data 0x%0h", seen.data);
    if (want.fwd_sq >= 0 && seen.fwd_sq != want.fwd_sq)
      return $sformatf("forwarded from SQ %0d, expected %0d", seen.fwd_sq, want.fwd_sq);
    if (want.has_cause && seen.cause != want.cause)
      return $sformatf("cause %0d, expected %0d", seen.cause, want.cause);
    if (want.has_tval && seen.tval != want.tval)
      return $sformatf("tval 0x%0h, expected 0x%0h", seen.tval, want.tval);
    return "";
  endfunction

  // An exact line: the op's pass in this cycle ends as named.
  function void check_pass(lk_case_event e);
    lk_op op = op_of(e);
    lk_case_outcome seen;
    string difference;
    checked++;
    if (op == null || !op.allocated) begin
      fail($sformatf("line %0d: its op is not allocated: %s", e.number, e.line));
      return;
    end
    seen = seen_pass(op);
    if (seen == null) begin
      fail($sformatf(
           "line %0d: no %s of %s: %s",
           e.number,
           op.kind == LK_KIND_LOAD ? "writeback" : "store complete",
           op.describe(),
           e.line
           ));
      return;
    end
    difference = differs(wanted(e), seen);
    if (difference != "") fail($sformatf("line %0d: %s: %s", e.number, difference, e.line));
  endfunction

  // A line over the whole run: a replay counts each time it is seen, and a final
  // outcome is judged at the op's final pass, which must match it.
  function void watch_pass(lk_case_event e);
    lk_op op = op_of(e);
    lk_case_outcome want;
    lk_case_outcome seen;
    string difference;
    if (op == null || !op.allocated || op.discarded) return;
    seen = seen_pass(op);
    if (seen == null) return;
    want = wanted(e);
    if ((want.outcome == LK_OUT_REPLAY) != (seen.outcome == LK_OUT_REPLAY)) return;
    difference = differs(want, seen);
    if (difference == "") begin
      e.hits++;
      if (e.words[0] == "none") fail($sformatf("line %0d: seen: %s", e.number, e.line));
    end else if (e.words[0] == "any" && want.outcome != LK_OUT_REPLAY) begin
      fail($sformatf("line %0d: %s: %s", e.number, difference, e.line));
    end
  endfunction

  function void check_violation(lk_case_event e);
    virtual lk_core_if vif = core.vif;
    string value;
    bit [7:0] rob;
    checked++;
    if (field(e.words, "rob", value)) rob = number(value);
    if (vif.viol_valid !== 1'b1 || vif.viol_thread != thread_of(e.words) || vif.viol_rob != rob)
      fail($sformatf("line %0d: no such violation: %s", e.number, e.line));
  endfunction

  function void check_ordered(lk_case_event e);
    checked++;
    if (!run_event_matches(e))
      fail($sformatf("line %0d: no such completion: %s", e.number, e.line));
  endfunction

  // The read data of a register read in the cycle before.
  function void check_reg(lk_case_event e);
    string value;
    checked++;
    if (!field(e.words, "data", value)) begin
      fail($sformatf("line %0d: a register expect line needs data=: %s", e.number, e.line));
      return;
    end
    if (core.vif.reg_rdata !== 32'(number(value)))
      fail($sformatf("line %0d: reg_rdata 0x%08h: %s", e.number, core.vif.reg_rdata, e.line));
  endfunction

  // The thread's alloc_ready in this cycle.
  function void check_ready(lk_case_event e);
    int t = thread_of(e.words);
    bit high = has_word(e.words, "high");
    checked++;
    if (!high && !has_word(e.words, "low"))
      fail($sformatf("line %0d: a ready expect line needs high or low: %s", e.number, e.line));
    else if (core.vif.alloc_ready[t] !== high)
      fail($sformatf("line %0d: alloc_ready[%0d] is %b: %s", e.number, t, core.vif.alloc_ready[t],
                     e.line));
  endfunction

  function void check_drain(lk_case_event e);
    string value;
    bit [34:0] key;
    bit found = 0;
    checked++;
    if (!field(e.words, "pa", value)) begin
      fail($sformatf("line %0d: a drain expect line needs pa=: %s", e.number, e.line));
      return;
    end
    key   = {1'(thread_of(e.words)), 34'(number(value) >> 6)};
    found = drains.exists(key) && has_cycle(drains[key], base + e.at);
    if (!found && first_drain(key[34], key[33:0], 0) < 0)
      fail($sformatf("line %0d: no L1 write of the line by then: %s", e.number, e.line));
    else if (!found)
      fail($sformatf(
           "line %0d: first L1 write of the line in cycle %0d: %s",
           e.number,
           first_drain(
               key[34], key[33:0], 0
           ) - base,
           e.line
           ));
  endfunction

  // The latest snoop of the line taken by this cycle has had its answer. Snoops
  // are answered in the order they were taken.
  function void check_answer(lk_case_event e);
    string value;
    int index = -1;
    checked++;
    if (!field(e.words, "pa", value)) begin
      fail($sformatf("line %0d: an answer expect line needs pa=: %s", e.number, e.line));
      return;
    end
    foreach (snoop_lines[k]) if (snoop_lines[k] == 34'(number(value) >> 6)) index = k;
    if (index < 0)
      fail($sformatf("line %0d: no snoop of the line was taken: %s", e.number, e.line));
    else if (snoop_answers.size() <= index)
      fail($sformatf("line %0d: the snoop is not answered: %s", e.number, e.line));
  endfunction

  function void check_fill(lk_case_event e);
    string value;
    bit [33:0] line;
    bit found = 0;
    checked++;
    if (!field(e.words, "pa", value)) begin
      fail($sformatf("line %0d: a fill expect line needs pa=: %s", e.number, e.line));
      return;
    end
    line  = number(value) >> 6;
    found = fills.exists(line) && has_cycle(fills[line], base + e.at);
    if (!found)
      fail($sformatf("line %0d: no DATA for the line in its cycle: %s", e.number, e.line));
  endfunction

  function void check_l2(lk_case_event e);
    string opcodes[4] = '{"gets", "getm", "upgrade", "putm"};
    string value;
    int opcode = -1;
    foreach (opcodes[i]) if (e.words[1] == opcodes[i]) opcode = i;
    if (opcode < 0) begin
      fail($sformatf("line %0d: the testbench cannot check: %s", e.number, e.line));
      return;
    end
    checked++;
    if (core.l2_vif.l2_req_valid !== 1'b1 || core.l2_vif.l2_req_opcode != opcode || (field(
            e.words, "pa", value
        ) && core.l2_vif.l2_req_line != number(
            value
        ) >> 6) || (field(
            e.words, "id", value
        ) && core.l2_vif.l2_req_id != number(
            value
        )))
      fail($sformatf("line %0d: no such L2 request: %s", e.number, e.line));
  endfunction

  // END OF CASE
  // Every expect line with a cycle was reached, every line over the run held, and
  // the run made at least one check. The caller adds the reference model's.
  function void finish(int model_checks);
    foreach (marks[i])
    if (marks[i].value < 0)
      fail($sformatf("line %0d: mark %s was never seen", marks[i].number, marks[i].name));
    foreach (events[i])
    if (!events[i].done)
      fail($sformatf("line %0d never ran: %s", events[i].number, events[i].line));
    foreach (expects[i]) begin
      lk_case_event e = expects[i];
      if (e.at < 0) begin
        checked++;
        if (e.words[0] == "any" && e.hits == 0)
          fail($sformatf("line %0d: never seen: %s", e.number, e.line));
      end else if (!e.done) begin
        fail($sformatf("line %0d: the run ended before its cycle: %s", e.number, e.line));
      end
    end
    if (checked + model_checks == 0)
      fail("nothing was checked: no load or ordered value and no exact expect line");
  endfunction

  function void report();
    $display("case %s: %0d expect lines checked, %0d left to the reference model, %0d errors",
             name, checked, skipped, errors);
    if (xlat != null) xlat.report();
  endfunction
endclass
