class lk_trace;
  // Each thread's copy of the program's addresses starts at its own base, so two
  // programs linked at the same addresses stay disjoint.
  localparam bit [63:0] BASE = 64'h8_4000_0000;
  localparam bit [63:0] THREAD_STRIDE = 64'h100_0000;
  localparam bit [63:0] REGION_LIMIT = 64'h100_0000;

  string path;
  int thread;
  bit [63:0] base;
  int max_ops = 0;  // 0 replays the whole stream

  // STREAM, IN TRACE ADDRESSES
  bit [63:0] region_low[$];
  bit [63:0] region_high[$];
  bit [63:0] init_addr[$];
  bit [63:0] init_value[$];
  bit record_load[$];
  bit [63:0] record_addr[$];
  int record_size[$];
  bit record_sign[$];
  bit [63:0] record_value[$];
  bit [47:0] record_pc[$];

  // CHECKS
  bit [63:0] expect_va[$];  // loads handed out, in program order
  bit [63:0] expect_value[$];
  int stores_queued;
  int next_load;
  longint last_commit = -1;
  int errors;

  function new(string path, int thread = 0);
    this.path = path;
    this.thread = thread;
    base = BASE + 64'(thread) * THREAD_STRIDE;
    read();
  endfunction

  // The stream named by +TRACE (thread 0) or +TRACE1 (thread 1), looked up in
  // +TRACE_DIR. Null when the thread has no stream.
  static function lk_trace open(int index);
    string   stem;
    string   dir = "build/traces";
    lk_trace trace;
    void'($value$plusargs("TRACE_DIR=%s", dir));
    if (!$value$plusargs(index == 0 ? "TRACE=%s" : "TRACE1=%s", stem)) return null;
    trace = new({dir, "/", stem, ".stream"}, index);
    return trace;
  endfunction

  function void fail(string message);
    errors++;
    $error("trace %s on t%0d: %s", path, thread, message);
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

  function bit hex(string word, output bit [63:0] value);
    value = 0;
    if (word.len() == 0 || word.len() > 16) return 0;
    for (int i = 0; i < word.len(); i++)
    if (!((word[i] >= "0" && word[i] <= "9") || (word[i] >= "a" && word[i] <= "f"))) return 0;
    return $sscanf(word, "%h", value) == 1;
  endfunction

  function int size_code(string word);
    case (word)
      "1": return int'(LK_SIZE_BYTE);
      "2": return int'(LK_SIZE_HALF);
      "4": return int'(LK_SIZE_WORD);
      "8": return int'(LK_SIZE_DOUBLE);
      default: return -1;
    endcase
  endfunction

  function bit in_region(bit [63:0] addr, int bytes);
    foreach (region_low[i])
    if (addr >= region_low[i] && addr + 64'(bytes) <= region_high[i]) return 1;
    return 0;
  endfunction

  function void read();
    int fd = $fopen(path, "r");
    string line;
    string words[$];
    int number = 0;
    if (fd == 0) begin
      fail("cannot open the stream");
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      bit ok;
      number++;
      split(line, words);
      if (words.size() == 0) continue;
      case (words[0])
        "region": ok = read_region(words);
        "init": ok = read_init(words);
        "ld", "st": ok = read_access(words);
        default: ok = 0;
      endcase
      if (!ok) fail($sformatf("line %0d does not parse: %s", number, line));
    end
    $fclose(fd);
    if (region_low.size() == 0) fail("no region line");
    else if (record_addr.size() == 0) fail("no load or store");
  endfunction

  function bit read_region(string words[$]);
    bit [63:0] low;
    bit [63:0] high;
    if (words.size() != 4 || !hex(words[2], low) || !hex(words[3], high)) return 0;
    if (low >= high || high > REGION_LIMIT) return 0;
    region_low.push_back(low);
    region_high.push_back(high);
    return 1;
  endfunction

  function bit read_init(string words[$]);
    bit [63:0] addr;
    bit [63:0] value;
    if (words.size() != 3 || !hex(words[1], addr) || !hex(words[2], value)) return 0;
    if (addr[2:0] != 0 || !in_region(addr, 8)) return 0;
    init_addr.push_back(addr);
    init_value.push_back(value);
    return 1;
  endfunction

  // ld ADDR SIZE [s] VALUE PC, or st ADDR SIZE VALUE PC
  function bit read_access(string words[$]);
    bit load = words[0] == "ld";
    bit sign = load && words.size() == 6 && words[3] == "s";
    int fields = sign ? 6 : 5;
    bit [63:0] addr;
    bit [63:0] value;
    bit [63:0] pc;
    int size;
    if (words.size() != fields || !hex(words[1], addr)) return 0;
    if (!hex(words[fields-2], value) || !hex(words[fields-1], pc) || pc[63:48] != 0) return 0;
    size = size_code(words[2]);
    if (size < 0 || !in_region(addr, 1 << size)) return 0;
    record_load.push_back(load);
    record_addr.push_back(addr);
    record_size.push_back(size);
    record_sign.push_back(sign);
    record_value.push_back(value);
    record_pc.push_back(pc[47:0]);
    return 1;
  endfunction

  // SETUP
  // Zero fills every region, as the program's loader does, then writes the
  // initial image over it.
  function void load_memory(lk_mem mem);
    bit [511:0] image[bit [33:0]];
    foreach (region_low[i]) begin
      bit [63:0] first = base + region_low[i];
      bit [63:0] last = base + region_high[i] - 1;
      for (bit [63:0] line = first >> 6; line <= last >> 6; line++) image[line[33:0]] = '0;
    end
    foreach (init_addr[i]) begin
      bit [39:0] pa = 40'(base + init_addr[i]);
      image[pa[39:6]][pa[5:3]*64+:64] = init_value[i];
    end
    foreach (image[line]) mem.write_line(line, '1, image[line]);
  endfunction

  // Queues the stream's ops ahead of the generator's own, with the generator's
  // offsets and delays.
  function void queue(lk_gen gen);
    int count = record_addr.size();
    if (max_ops > 0 && max_ops < count) count = max_ops;
    for (int i = 0; i < count; i++) begin
      lk_op op = new();
      op.thread = thread;
      op.kind = record_load[i] ? int'(LK_KIND_LOAD) : int'(LK_KIND_STORE);
      op.size = record_size[i];
      op.sign = record_sign[i];
      op.va = base + record_addr[i];
      op.pc = record_pc[i];
      op.offset = gen.pick_offset();
      op.delay = gen.pick_delay();
      op.data_delay = gen.pick_delay();
      if (record_load[i]) begin
        expect_va.push_back(op.va);
        expect_value.push_back(record_value[i]);
      end else begin
        op.data = record_value[i];
        stores_queued++;
      end
      gen.queued[thread].push_back(op);
    end
  endfunction

  function void setup(lk_mem mem, lk_gen gen);
    load_memory(mem);
    queue(gen);
  endfunction

  // CHECKS
  // Called once a cycle after the core model has sampled. The loads of this
  // thread that commit in the cycle are its next ones in program order, and each
  // must return the traced value.
  function void check(lk_core core);
    longint batch = last_commit;
    foreach (core.drv_cmt[i]) begin
      lk_op op = core.drv_cmt[i];
      if (op == null || !op.committed || op.commit_cycle <= last_commit) continue;
      if (op.commit_cycle > batch) batch = op.commit_cycle;
      if (op.thread != thread || op.kind != int'(LK_KIND_LOAD)) continue;
      if (next_load >= expect_va.size()) begin
        fail($sformatf("%s commits after the last load of the stream", op.describe()));
        continue;
      end
      if (op.va != expect_va[next_load])
        fail($sformatf(
             "%s commits where load %0d of the stream, at 0x%0h, is due",
             op.describe(),
             next_load,
             expect_va[next_load]
             ));
      else if (op.result != expect_value[next_load])
        fail($sformatf(
             "%s returned 0x%016h, the trace gives 0x%016h",
             op.describe(),
             op.result,
             expect_value[next_load]
             ));
      next_load++;
    end
    last_commit = batch;
  endfunction

  function void report();
    $display("trace %s on t%0d: %0d of %0d loads checked against the trace, %0d stores replayed",
             path, thread, next_load, expect_va.size(), stores_queued);
    if (next_load != expect_va.size())
      fail($sformatf("%0d loads of the stream never committed", expect_va.size() - next_load));
  endfunction
endclass
