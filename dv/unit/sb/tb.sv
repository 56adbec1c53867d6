// Store buffer traffic against an L1 ownership model and a reference memory.
module tb;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter RANDOM_OPS = 4000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam int B = LK_SB_ENTRIES;
  localparam int LW = LK_LINE_W;
  localparam int WATCHDOG = 400000;
  // lock answer and write done after the take, as the L1 gives them for an M line
  localparam int STEADY_LOCK_CYCLES = 4;
  localparam int STEADY_WRITE_CYCLES = 2;
  localparam int STREAM_STORES = 200;  // per thread
  localparam int STREAM_PEAK_MAX = 12;
  localparam int Q = LK_PROBE_QUEUE;
  localparam int SEARCH_LIFE_MAX = 24;  // cycles a probe queue entry of the model stays busy
  // a performed fence or acquire completes this many cycles after its last search at most
  localparam int ORDER_SLACK = 6;

  localparam bit [1:0] RSP_GRANT = 2'd0;
  localparam bit [1:0] RSP_NOTOWN = 2'd1;
  localparam bit [1:0] RSP_LEAVING = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic sq_rel_valid;
  wire [1:0] sq_rel_ready;
  wire [1:0] sq_rel_pair_ready;
  logic sq_rel_thread;
  logic [2:0] sq_rel_kind;
  logic [3:0] sq_rel_amo_op;
  logic sq_rel_aq;
  logic [7:0] sq_rel_rob;
  logic [1:0] sq_rel_size;
  logic [36:0] sq_rel_word0;
  logic [7:0] sq_rel_mask0;
  logic [36:0] sq_rel_word1;
  logic [7:0] sq_rel_mask1;
  logic [63:0] sq_rel_data;
  wire sb_dc_lock_valid;
  logic dc_sb_lock_ready;
  wire [3:0] sb_dc_lock_entry;
  wire sb_dc_lock_thread;
  wire [LW-1:0] sb_dc_lock_line;
  wire [7:0] sb_dc_lock_rd_banks;
  logic dc_sb_lock_rsp_valid;
  logic [3:0] dc_sb_lock_rsp_entry;
  logic [1:0] dc_sb_lock_rsp_status;
  logic [511:0] dc_sb_lock_rsp_data;
  wire sb_dc_wr_valid;
  logic dc_sb_wr_ready;
  wire [3:0] sb_dc_wr_entry;
  wire sb_dc_wr_thread;
  wire [LW-1:0] sb_dc_wr_line;
  wire [7:0] sb_dc_wr_banks;
  wire [63:0] sb_dc_wr_mask;
  wire [511:0] sb_dc_wr_data;
  logic dc_sb_wr_done_valid;
  logic [3:0] dc_sb_wr_done_entry;
  wire sb_own_valid;
  logic [1:0] dc_sb_own_ready;
  wire sb_own_thread;
  wire [LW-1:0] sb_own_line;
  logic dc_sb_own_done_valid;
  logic [LW-1:0] dc_sb_own_done_line;
  logic [7:0] dc_sb_bank_busy;
  wire [1:0] sb_dc_hold_valid;
  wire [2*LW-1:0] sb_dc_hold_line;
  logic [1:0] dc_sb_hold_snoop;
  logic dc_sb_lev_valid;
  logic [LW-1:0] dc_sb_lev_line;
  logic dc_sb_lev_inv;
  wire sb_lev_valid;
  wire sb_lev_thread;
  wire [LW-1:0] sb_lev_line;
  logic dis_sb_ready;
  logic [2*Q-1:0] dis_probe_busy;
  logic [Q-1:0] dis_probe_done;
  wire sb_drain_valid;
  wire sb_drain_thread;
  wire [7:0] sb_drain_rob;
  wire [B-1:0] sb_fwd_valid;
  wire [B-1:0] sb_fwd_thread;
  wire [B*LW-1:0] sb_fwd_line;
  wire [B*64-1:0] sb_fwd_mask;
  wire [B*512-1:0] sb_fwd_data;
  wire [B-1:0] sb_fwd_atomic;
  wire [B*8-1:0] sb_fwd_rob;
  wire [B*B-1:0] sb_fwd_younger;
  wire ord_valid;
  wire ord_thread;
  wire [7:0] ord_rob;
  wire [63:0] ord_data;
  wire ord_performed_valid;
  wire ord_performed_thread;
  wire [7:0] ord_performed_rob;
  wire [1:0] sb_order_busy;

  lk_sb #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sq_rel_valid         (sq_rel_valid),
      .sq_rel_ready         (sq_rel_ready),
      .sq_rel_pair_ready    (sq_rel_pair_ready),
      .sq_rel_thread        (sq_rel_thread),
      .sq_rel_kind          (sq_rel_kind),
      .sq_rel_amo_op        (sq_rel_amo_op),
      .sq_rel_aq            (sq_rel_aq),
      .sq_rel_rob           (sq_rel_rob),
      .sq_rel_size          (sq_rel_size),
      .sq_rel_word0         (sq_rel_word0),
      .sq_rel_mask0         (sq_rel_mask0),
      .sq_rel_word1         (sq_rel_word1),
      .sq_rel_mask1         (sq_rel_mask1),
      .sq_rel_data          (sq_rel_data),
      .sb_dc_lock_valid     (sb_dc_lock_valid),
      .dc_sb_lock_ready     (dc_sb_lock_ready),
      .sb_dc_lock_entry     (sb_dc_lock_entry),
      .sb_dc_lock_thread    (sb_dc_lock_thread),
      .sb_dc_lock_line      (sb_dc_lock_line),
      .sb_dc_lock_rd_banks  (sb_dc_lock_rd_banks),
      .dc_sb_lock_rsp_valid (dc_sb_lock_rsp_valid),
      .dc_sb_lock_rsp_entry (dc_sb_lock_rsp_entry),
      .dc_sb_lock_rsp_status(dc_sb_lock_rsp_status),
      .dc_sb_lock_rsp_data  (dc_sb_lock_rsp_data),
      .sb_dc_wr_valid       (sb_dc_wr_valid),
      .dc_sb_wr_ready       (dc_sb_wr_ready),
      .sb_dc_wr_entry       (sb_dc_wr_entry),
      .sb_dc_wr_thread      (sb_dc_wr_thread),
      .sb_dc_wr_line        (sb_dc_wr_line),
      .sb_dc_wr_banks       (sb_dc_wr_banks),
      .sb_dc_wr_mask        (sb_dc_wr_mask),
      .sb_dc_wr_data        (sb_dc_wr_data),
      .dc_sb_wr_done_valid  (dc_sb_wr_done_valid),
      .dc_sb_wr_done_entry  (dc_sb_wr_done_entry),
      .sb_own_valid         (sb_own_valid),
      .dc_sb_own_ready      (dc_sb_own_ready),
      .sb_own_thread        (sb_own_thread),
      .sb_own_line          (sb_own_line),
      .dc_sb_own_done_valid (dc_sb_own_done_valid),
      .dc_sb_own_done_line  (dc_sb_own_done_line),
      .dc_sb_bank_busy      (dc_sb_bank_busy),
      .sb_dc_hold_valid     (sb_dc_hold_valid),
      .sb_dc_hold_line      (sb_dc_hold_line),
      .dc_sb_hold_snoop     (dc_sb_hold_snoop),
      .dc_sb_lev_valid      (dc_sb_lev_valid),
      .dc_sb_lev_line       (dc_sb_lev_line),
      .dc_sb_lev_inv        (dc_sb_lev_inv),
      .sb_lev_valid         (sb_lev_valid),
      .sb_lev_thread        (sb_lev_thread),
      .sb_lev_line          (sb_lev_line),
      .dis_sb_ready         (dis_sb_ready),
      .dis_probe_busy       (dis_probe_busy),
      .dis_probe_done       (dis_probe_done),
      .sb_drain_valid       (sb_drain_valid),
      .sb_drain_thread      (sb_drain_thread),
      .sb_drain_rob         (sb_drain_rob),
      .sb_fwd_valid         (sb_fwd_valid),
      .sb_fwd_thread        (sb_fwd_thread),
      .sb_fwd_line          (sb_fwd_line),
      .sb_fwd_mask          (sb_fwd_mask),
      .sb_fwd_data          (sb_fwd_data),
      .sb_fwd_atomic        (sb_fwd_atomic),
      .sb_fwd_rob           (sb_fwd_rob),
      .sb_fwd_younger       (sb_fwd_younger),
      .ord_valid            (ord_valid),
      .ord_thread           (ord_thread),
      .ord_rob              (ord_rob),
      .ord_data             (ord_data),
      .ord_performed_valid       (ord_performed_valid),
      .ord_performed_thread      (ord_performed_thread),
      .ord_performed_rob         (ord_performed_rob),
      .sb_order_busy        (sb_order_busy)
  );

  // OPS AND REFERENCE STATE
  typedef struct {
    bit [2:0] kind;
    bit [3:0] op;
    bit aq;
    bit [1:0] size;
    bit [7:0] rob;
    int seq;
    bit [36:0] word0;
    bit [7:0] mask0;
    bit [36:0] word1;
    bit [7:0] mask1;
    bit [63:0] data;
  } op_t;

  // One line's part of a released store, kept until the write that covers it.
  typedef struct {
    int seq;
    bit [7:0] rob;
    bit [LW-1:0] line;
    bit [63:0] mask;
    bit [511:0] data;
    longint released;
  } part_t;

  typedef struct {
    bit [3:0] entry;
    bit [LW-1:0] line;
    longint due;
  } lock_req_t;

  typedef struct {
    bit [3:0] entry;
    bit thread;
    bit [LW-1:0] line;
    bit [7:0] banks;
    bit [63:0] mask;
    bit [511:0] data;
    longint due;
  } write_req_t;

  typedef struct {
    bit [LW-1:0] line;
    longint due;
  } own_req_t;

  typedef struct {
    bit [LW-1:0] line;
    bit inv;
    bit started;
    int timer;
    longint born;
    bit outside_write;
  } snoop_t;

  typedef struct {
    bit [LW-1:0] line;
    bit inv;
  } lev_t;

  longint cycle = 0;
  int errors = 0;

  op_t opq[2][$];
  part_t pending[2][$];
  int next_seq[2];
  bit [7:0] next_rob[2];

  // ordered ops: fence or atomic waiting for its completion
  bit ord_wait[2];
  op_t ord_op[2];
  longint ord_released[2];
  bit ord_block[2];
  bit atomic_granted[2];
  bit [63:0] atomic_value[2];
  bit atomic_write[2];
  bit [63:0] atomic_wmask[2];
  bit [511:0] atomic_wdata[2];
  bit atomic_written[2];
  bit resv_valid[2];
  bit [LW-1:0] resv_line[2];

  // L1 model
  bit [1:0] lstate[bit [LW-1:0]];
  int leaving[bit [LW-1:0]];
  int locked[bit [LW-1:0]];
  bit frozen[bit [LW-1:0]];
  bit [511:0] mem[bit [LW-1:0]];
  bit [511:0] ref_mem[bit [LW-1:0]];
  bit yield_line_valid[bit [LW-1:0]];
  lock_req_t lock_q[$];
  write_req_t write_q[$];
  own_req_t own_q[$];
  snoop_t snoop_q[$];
  lev_t lev_q[$];
  bit [LW-1:0] entry_line[B];
  bit entry_thread[B];
  bit [LW-1:0] pool[$];

  // knobs
  int lock_delay_max = 4;
  int own_delay_max = 30;
  int snoop_rate = 2;  // percent per cycle
  int evict_rate = 1;
  int probe_rate = 1;  // percent per cycle and thread
  bit [1:0] probe_stream = 2'b00;  // an event of the thread in every cycle with a free entry
  bit traffic_on = 1'b0;
  bit own_slow = 1'b0;  // the L1 takes an ownership request one cycle in ten
  bit [1:0] own_blocked = 2'b00;  // the thread's ownership ready is held low, as at its quota
  bit l1_steady = 1'b0;  // fixed L1 latencies, readies and probe room always high

  // observations
  bit own_armed;
  bit [LW-1:0] own_armed_line;
  bit own_watch;
  int own_passed;
  int own_taken[2];
  bit [1:0] own_ready_prev;
  bit [1:0] own_took_prev;
  int writes_per_line[bit [LW-1:0]];
  int max_thread_entries[2];
  int drains_seen[2];
  longint hold_start[2];
  int yields_seen = 0;
  int snoops_waited = 0;

  // PROBE QUEUE MODEL
  // Entries of the disambiguation unit's probe queue, each busy for a random number of cycles
  // from its event cycle. done is high in the cycle after an entry ends.
  bit slot_valid[Q];
  bit slot_thread[Q];
  int slot_life[Q];
  bit [Q-1:0] slot_ending;

  // Performed fences and acquires, and the searches each must wait for
  bit report_seen[2];
  bit [Q-1:0] report_wait[2];
  longint report_cycle[2];
  longint report_busy_cycle[2];  // last cycle with a search left to wait for
  int reports_seen = 0;
  int reports_waited = 0;  // reports with a busy search to wait for
  int stream_completions = 0;
  longint stream_wait_max = 0;
  bit expect_drain;
  bit expect_lev;
  bit [7:0] expect_drain_rob;
  bit expect_thread;
  bit [LW-1:0] expect_line;
  bit lock_held_prev;
  bit [63:0] last_sc_value[2];
  longint first_offer_cycle;
  longint first_take_cycle;

  function automatic bit [LW-1:0] line_of(bit [27:0] frame, int index);
    return {frame, index[5:0]};
  endfunction

  function automatic bit [511:0] initial_line(bit [LW-1:0] line);
    bit [511:0] value;
    for (int w = 0; w < 16; w++) value[w*32+:32] = 32'h9e3779b9 * (line[31:0] + w + 1);
    return value;
  endfunction

  function automatic void touch(bit [LW-1:0] line);
    if (!mem.exists(line)) begin
      mem[line] = initial_line(line);
      ref_mem[line] = mem[line];
      lstate[line] = LK_MESI_I;
      leaving[line] = 0;
      locked[line] = -1;
    end
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  // OP BUILDERS
  function automatic bit [LW-1:0] next_line(bit [LW-1:0] line);
    // A line at the end of its page continues in an unrelated frame.
    if (line[5:0] == 6'h3f) return {line[33:6] ^ 28'h5a5a5a1, 6'h00};
    return line + 1'b1;
  endfunction

  function automatic op_t make_store(bit thread, bit [LW-1:0] line, int offset, int size_log);
    op_t op;
    int bytes = 1 << size_log;
    bit [LW-1:0] l1;
    int first_word;
    op.kind = LK_KIND_STORE;
    op.size = size_log;
    op.op = 0;
    op.aq = 0;
    op.data = {$urandom, $urandom};
    op.word0 = {line, offset[5:3]};
    op.mask0 = 0;
    op.mask1 = 0;
    op.word1 = 0;
    for (int k = 0; k < bytes; k++) begin
      int byte_offset = offset + k;
      if (byte_offset / 8 == offset / 8) op.mask0[byte_offset%8] = 1'b1;
      else op.mask1[byte_offset%8] = 1'b1;
    end
    if (op.mask1 != 0) begin
      first_word = offset / 8 + 1;
      if (first_word == 8) l1 = next_line(line);
      else l1 = line;
      op.word1 = {l1, first_word[2:0]};
    end
    return op;
  endfunction

  function automatic op_t make_atomic(bit [2:0] kind, bit [3:0] amo, bit aq, bit [LW-1:0] line,
                                      int word, bit upper, bit double);
    op_t op;
    op.kind = kind;
    op.op = amo;
    op.aq = aq;
    op.size = double ? LK_SIZE_DOUBLE : LK_SIZE_WORD;
    op.word0 = {line, word[2:0]};
    op.mask0 = double ? 8'hff : (upper ? 8'hf0 : 8'h0f);
    op.word1 = 0;
    op.mask1 = 0;
    op.data = {$urandom, $urandom};
    if ($urandom_range(3) == 0) op.data = {$urandom_range(7), $urandom_range(7)};
    if (kind == LK_KIND_LR) op.data = 0;
    return op;
  endfunction

  function automatic op_t make_fence();
    op_t op;
    op.kind = LK_KIND_FENCE;
    op.op = 0;
    op.aq = 0;
    op.size = 0;
    op.word0 = 0;
    op.mask0 = 0;
    op.word1 = 0;
    op.mask1 = 0;
    op.data = 0;
    return op;
  endfunction

  task automatic push(bit thread, op_t op);
    op.rob = next_rob[thread];
    op.seq = next_seq[thread];
    next_rob[thread]++;
    next_seq[thread]++;
    opq[thread].push_back(op);
  endtask

  // REFERENCE ALU
  function automatic bit [63:0] amo_ref(bit [3:0] op, bit double, bit [63:0] a, bit [63:0] b);
    bit [63:0] r;
    longint sa, sb;
    bit [63:0] ua, ub;
    if (double) begin
      sa = a;
      sb = b;
      ua = a;
      ub = b;
    end else begin
      sa = $signed(a[31:0]);
      sb = $signed(b[31:0]);
      ua = {32'b0, a[31:0]};
      ub = {32'b0, b[31:0]};
    end
    case (op)
      LK_AMO_SWAP: r = b;
      LK_AMO_ADD: r = a + b;
      LK_AMO_XOR: r = a ^ b;
      LK_AMO_AND: r = a & b;
      LK_AMO_OR: r = a | b;
      LK_AMO_MIN: r = (sa < sb) ? a : b;
      LK_AMO_MAX: r = (sa > sb) ? a : b;
      LK_AMO_MINU: r = (ua < ub) ? a : b;
      LK_AMO_MAXU: r = (ua > ub) ? a : b;
      default: r = 'x;
    endcase
    return r;
  endfunction

  // RELEASE SIDE
  // As the store queue does, a thread is offered only while its ready is high, and a
  // store across two lines only while its pair ready is high, so every offer is taken.
  // The threads alternate when both can go.
  bit last_thread;
  bit [1:0] released_now;
  bit [1:0] release_waiting;

  task automatic record_release(bit t, op_t op);
    part_t part;
    bit [LW-1:0] line0 = op.word0[36:3];
    bit [LW-1:0] line1 = op.word1[36:3];
    if (op.kind == LK_KIND_FENCE || op.kind != LK_KIND_STORE) begin
      ord_wait[t] = 1'b1;
      ord_block[t] = 1'b1;
      ord_op[t] = op;
      ord_released[t] = cycle;
      atomic_granted[t] = 1'b0;
      atomic_written[t] = 1'b0;
      if (op.kind != LK_KIND_FENCE) touch(line0);
      return;
    end
    touch(line0);
    part.seq = op.seq;
    part.rob = op.rob;
    part.released = cycle;
    part.line = line0;
    part.mask = 64'(op.mask0) << (8 * op.word0[2:0]);
    part.data = {8{op.data}};
    if (op.mask1 != 0 && line1 == line0) part.mask |= 64'(op.mask1) << (8 * op.word1[2:0]);
    pending[t].push_back(part);
    if (op.mask1 != 0 && line1 != line0) begin
      touch(line1);
      part.line = line1;
      part.mask = 64'(op.mask1) << (8 * op.word1[2:0]);
      pending[t].push_back(part);
    end
  endtask

  function automatic bit two_lines(op_t op);
    return op.mask1 != 0 && op.word1[36:3] != op.word0[36:3];
  endfunction

  task automatic drive_release();
    op_t op;
    bit  can[2];
    bit  t;
    released_now = 2'b00;
    for (int u = 0; u < 2; u++) begin
      release_waiting[u] = traffic_on && opq[u].size() != 0 && !ord_block[u];
      if (release_waiting[u] && first_offer_cycle < 0) first_offer_cycle = cycle;
      can[u] = release_waiting[u] && sq_rel_ready[u] &&
          (!two_lines(opq[u][0]) || sq_rel_pair_ready[u]);
    end
    sq_rel_valid = can[0] || can[1];
    if (sq_rel_valid) begin
      t = (can[0] && can[1]) ? !last_thread : can[1];
      op = opq[t].pop_front();
      sq_rel_thread = t;
      sq_rel_kind = op.kind;
      sq_rel_amo_op = op.op;
      sq_rel_aq = op.aq;
      sq_rel_rob = op.rob;
      sq_rel_size = op.size;
      sq_rel_word0 = op.word0;
      sq_rel_mask0 = op.mask0;
      sq_rel_word1 = op.word1;
      sq_rel_mask1 = op.mask1;
      sq_rel_data = op.data;
      record_release(t, op);
      last_thread = t;
      released_now[t] = 1'b1;
      if (first_take_cycle < 0) first_take_cycle = cycle;
    end
  endtask

  // WRITE CHECK
  // The parts of a write are the oldest pending parts of its thread and line up to the
  // entry's youngest store, which the forwarding view shows until the write is done.
  task automatic check_write(write_req_t w, bit [7:0] rob);
    int t = w.thread;
    int last_seq = -1;
    bit [63:0] exp_mask = 0;
    bit [511:0] exp_data = ref_mem[w.line];
    bit [7:0] exp_banks;
    part_t keep[$];
    if (ord_wait[t] && ord_op[t].kind != LK_KIND_FENCE && atomic_granted[t] &&
        pending[t].size() == 0) begin
      if (atomic_written[t]) fail("second write of an atomic");
      atomic_written[t] = 1'b1;
      if (w.line != ord_op[t].word0[36:3]) fail("atomic write to the wrong line");
      if (rob != ord_op[t].rob) fail($sformatf("atomic write shows rob %0h", rob));
      exp_mask = atomic_write[t] ? atomic_wmask[t] : 64'h0;
      for (int b = 0; b < 64; b++) if (exp_mask[b]) exp_data[8*b+:8] = atomic_wdata[t][8*b+:8];
    end else begin
      for (int i = 0; i < pending[t].size(); i++) begin
        if (pending[t][i].line == w.line && pending[t][i].rob == rob) last_seq = pending[t][i].seq;
      end
      if (last_seq < 0) begin
        fail($sformatf(
             "write of thread %0d line %0h names rob %0h, no pending store", t, w.line, rob));
        return;
      end
      for (int i = 0; i < pending[t].size(); i++) begin
        if (pending[t][i].line == w.line && pending[t][i].seq <= last_seq) begin
          exp_mask |= pending[t][i].mask;
          for (int b = 0; b < 64; b++)
          if (pending[t][i].mask[b]) exp_data[8*b+:8] = pending[t][i].data[8*b+:8];
        end else keep.push_back(pending[t][i]);
      end
      pending[t] = keep;
    end
    for (int k = 0; k < 8; k++) exp_banks[k] = |exp_mask[8*k+:8];
    if (w.mask != exp_mask)
      fail($sformatf("write mask %h, expected %h (line %0h)", w.mask, exp_mask, w.line));
    if (w.banks != exp_banks) fail($sformatf("write banks %b, expected %b", w.banks, exp_banks));
    for (int k = 0; k < 8; k++) begin
      if (w.banks[k] && w.data[64*k+:64] != exp_data[64*k+:64])
        fail($sformatf(
             "line %0h word %0d written %h, expected %h",
             w.line,
             k,
             w.data[64*k+:64],
             exp_data[64*k+:64]
             ));
    end
    ref_mem[w.line] = exp_data;
    if (w.banks != 0) begin
      writes_per_line[w.line] = writes_per_line.exists(w.line) ? writes_per_line[w.line] + 1 : 1;
      for (int u = 0; u < 2; u++)
      if (u != t && resv_valid[u] && resv_line[u] == w.line) resv_valid[u] = 1'b0;
    end
    drains_seen[t]++;
  endtask

  // L1 MODEL
  task automatic l1_answer_lock(lock_req_t r);
    bit [LW-1:0] line = r.line;
    int t = entry_thread[r.entry];
    dc_sb_lock_rsp_valid = 1'b1;
    dc_sb_lock_rsp_entry = r.entry;
    dc_sb_lock_rsp_data  = {16{$urandom}};
    if (leaving[line] != 0) begin
      dc_sb_lock_rsp_status = RSP_LEAVING;
    end else if (lstate[line] == LK_MESI_M || lstate[line] == LK_MESI_E) begin
      dc_sb_lock_rsp_status = RSP_GRANT;
      lstate[line] = LK_MESI_M;
      if (locked[line] >= 0) fail($sformatf("line %0h locked twice", line));
      locked[line] = r.entry;
      dc_sb_lock_rsp_data = mem[line];
      if (mem[line] != ref_mem[line])
        fail($sformatf("L1 line %0h differs from the reference", line));
      // the grant of a thread's last entry while its atomic waits is the atomic's grant
      if (ord_wait[t] && ord_op[t].kind != LK_KIND_FENCE && pending[t].size() == 0)
        grant_atomic(t, line);
    end else begin
      dc_sb_lock_rsp_status = RSP_NOTOWN;
      if (own_armed && line == own_armed_line) begin
        own_armed  = 1'b0;
        own_watch  = 1'b1;
        own_passed = 0;
      end
    end
  endtask

  task automatic grant_atomic(int t, bit [LW-1:0] line);
    op_t op = ord_op[t];
    int word = op.word0[2:0];
    bit double = (op.size == LK_SIZE_DOUBLE);
    bit upper = op.mask0[4] && !double;
    bit [63:0] old = ref_mem[line][64*word+:64];
    bit [63:0] a = upper ? {32'b0, old[63:32]} : old;
    bit [63:0] b = upper ? {32'b0, op.data[63:32]} : op.data;
    bit [63:0] r;
    if (line != op.word0[36:3]) fail("atomic granted on another line");
    if (atomic_granted[t]) fail("atomic granted twice");
    atomic_granted[t] = 1'b1;
    atomic_wmask[t]   = 64'(op.mask0) << (8 * word);
    atomic_wdata[t]   = ref_mem[line];
    atomic_write[t]   = 1'b0;
    atomic_value[t]   = double ? a : {{32{a[31]}}, a[31:0]};
    case (op.kind)
      LK_KIND_LR: begin
        resv_valid[t] = 1'b1;
        resv_line[t]  = line;
        hold_start[t] = cycle;
      end
      LK_KIND_SC: begin
        atomic_write[t] = resv_valid[t] && resv_line[t] == line;
        atomic_value[t] = atomic_write[t] ? 64'd0 : 64'd1;
        resv_valid[t]   = 1'b0;
        if (atomic_write[t]) atomic_wdata[t][64*word+:64] = op.data;
      end
      default: begin
        atomic_write[t] = 1'b1;
        r = amo_ref(op.op, double, a, b);
        if (double) atomic_wdata[t][64*word+:64] = r;
        else if (upper) atomic_wdata[t][64*word+32+:32] = r[31:0];
        else atomic_wdata[t][64*word+:32] = r[31:0];
      end
    endcase
  endtask

  function automatic bit held(bit [LW-1:0] line);
    for (int t = 0; t < 2; t++)
    if (sb_dc_hold_valid[t] && sb_dc_hold_line[t*LW+:LW] == line) return 1'b1;
    return 1'b0;
  endfunction

  task automatic l1_snoops();
    snoop_t keep[$];
    bit [1:0] waiting = 2'b00;
    foreach (snoop_q[i]) begin
      snoop_t s = snoop_q[i];
      bit [LW-1:0] line = s.line;
      if (!s.started) begin
        if (held(line)) begin
          for (int t = 0; t < 2; t++)
          if (sb_dc_hold_valid[t] && sb_dc_hold_line[t*LW+:LW] == line) waiting[t] = 1'b1;
          if (cycle - s.born > LK_LR_HOLD_CYCLES + 8)
            fail($sformatf("snoop of %0h waited since cycle %0d", line, s.born));
        end else if (locked[line] < 0) begin
          s.started = 1'b1;
          if (lstate[line] == LK_MESI_M) begin
            leaving[line] = 1;
            s.timer = $urandom_range(1, 6);
          end else s.timer = 0;
          if (cycle - s.born > 1) snoops_waited++;
        end
      end
      if (s.started) begin
        if (s.timer == 0) begin
          leaving[line] = 0;
          if (s.inv) lstate[line] = LK_MESI_I;
          else if (lstate[line] != LK_MESI_I) lstate[line] = LK_MESI_S;
          if (s.outside_write && s.inv) begin
            for (int k = 0; k < 4; k++) begin
              int b = $urandom_range(63);
              bit [7:0] v = $urandom;
              mem[line][8*b+:8] = v;
              ref_mem[line][8*b+:8] = v;
            end
          end
          lev_q.push_back('{line: line, inv: s.inv});
          if (yield_line_valid.exists(line)) yield_line_valid.delete(line);
          continue;
        end
        s.timer--;
      end
      keep.push_back(s);
    end
    snoop_q = keep;
    dc_sb_hold_snoop = waiting;
  endtask

  function automatic bit snoop_busy(bit [LW-1:0] line);
    foreach (snoop_q[i]) if (snoop_q[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  task automatic start_snoop(bit [LW-1:0] line, bit inv, bit outside);
    snoop_t s;
    if (snoop_busy(line)) return;
    s.line = line;
    s.inv = inv;
    s.started = 1'b0;
    s.timer = 0;
    s.born = cycle;
    s.outside_write = outside;
    snoop_q.push_back(s);
  endtask

  // HOLD AND YIELD WATCH
  // A hold that ends while a snoop waits makes its line yielded until the snoop is answered.
  bit [1:0] hold_prev;
  bit [2*LW-1:0] hold_line_prev;
  bit [1:0] hold_snoop_prev;

  task automatic watch_holds();
    for (int t = 0; t < 2; t++) begin
      if (hold_prev[t] && !(sb_dc_hold_valid[t] && sb_dc_hold_line[t*LW+:LW] == hold_line_prev[t*LW+:LW])
          && hold_snoop_prev[t]) begin
        yield_line_valid[hold_line_prev[t*LW+:LW]] = 1'b1;
        yields_seen++;
      end
      if (sb_dc_hold_valid[t]) begin
        if (!resv_valid[t] && !(hold_prev[t])) fail("hold without a reservation");
        if (sb_dc_hold_line[t*LW+:LW] != resv_line[t] && !hold_prev[t])
          fail("hold on a line not reserved");
      end
    end
    hold_prev = sb_dc_hold_valid;
    hold_line_prev = sb_dc_hold_line;
    hold_snoop_prev = dc_sb_hold_snoop;
  endtask

  // FORWARDING VIEW CHECK
  task automatic check_view();
    int count[2] = '{0, 0};
    for (int e = 0; e < B; e++) begin
      if (!sb_fwd_valid[e]) continue;
      count[sb_fwd_thread[e]]++;
    end
    for (int t = 0; t < 2; t++)
      if (count[t] > max_thread_entries[t]) max_thread_entries[t] = count[t];
    if (cycle % 3 != 0) return;
    for (int e = 0; e < B; e++) begin
      int t = sb_fwd_thread[e];
      bit [LW-1:0] line = sb_fwd_line[e*LW+:LW];
      bit [63:0] mask = sb_fwd_mask[e*64+:64];
      int last_seq = -1;
      bit [511:0] exp_data;
      bit [63:0] covered = 0;
      if (!sb_fwd_valid[e] || sb_fwd_atomic[e]) continue;
      for (int i = 0; i < pending[t].size(); i++)
      if (pending[t][i].line == line && pending[t][i].rob == sb_fwd_rob[e*8+:8])
        last_seq = pending[t][i].seq;
      if (last_seq < 0) begin
        fail($sformatf("entry %0d shows rob %0h with no pending store", e, sb_fwd_rob[e*8+:8]));
        continue;
      end
      for (int i = 0; i < pending[t].size(); i++) begin
        if (pending[t][i].line == line && pending[t][i].seq <= last_seq) begin
          covered |= pending[t][i].mask;
          for (int b = 0; b < 64; b++)
          if (pending[t][i].mask[b]) exp_data[8*b+:8] = pending[t][i].data[8*b+:8];
        end
      end
      if ((mask & ~covered) != 0) fail($sformatf("entry %0d shows bytes no store wrote", e));
      for (int b = 0; b < 64; b++)
      if (mask[b] && sb_fwd_data[e*512+8*b+:8] != exp_data[8*b+:8])
        fail($sformatf(
             "entry %0d byte %0d shows %h, expected %h",
             e,
             b,
             sb_fwd_data[e*512+8*b+:8],
             exp_data[8*b+:8]
             ));
    end
    // every part released two cycles ago is visible in an entry of its thread and line
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < pending[t].size(); i++) begin
        bit found = 1'b0;
        if (cycle - pending[t][i].released < 2) continue;
        for (int e = 0; e < B; e++) begin
          if (sb_fwd_valid[e] && sb_fwd_thread[e] == t && sb_fwd_line[e*LW+:LW] == pending[t][i].line &&
              (sb_fwd_mask[e*64+:64] & pending[t][i].mask) == pending[t][i].mask)
            found = 1'b1;
        end
        if (!found)
          fail($sformatf("store seq %0d of thread %0d not visible", pending[t][i].seq, t));
      end
    end
  endtask

  // ORDERED COMPLETIONS, EVENTS AND BUSY
  task automatic check_outputs();
    if (sb_drain_valid !== expect_drain) fail("drained event missing or extra");
    else if (expect_drain && (sb_drain_thread != expect_thread || sb_drain_rob != expect_drain_rob))
      fail($sformatf(
           "drained event t%0d rob %0h, expected t%0d rob %0h",
           sb_drain_thread,
           sb_drain_rob,
           expect_thread,
           expect_drain_rob
           ));
    if (sb_lev_valid !== expect_lev) fail("line event missing or extra");
    else if (expect_lev && (sb_lev_thread != expect_thread || sb_lev_line != expect_line))
      fail("line event fields");

    // searches that ended in the cycle just past
    for (int t = 0; t < 2; t++) if (report_seen[t]) report_wait[t] &= ~dis_probe_done;

    if (ord_performed_valid) begin
      int  t = ord_performed_thread;
      op_t op = ord_op[t];
      if (!ord_wait[t] || !(op.kind == LK_KIND_FENCE || op.aq))
        fail($sformatf("performed op of thread %0d reported without a fence or acquire", t));
      else if (report_seen[t]) fail($sformatf("op of thread %0d reported as performed twice", t));
      else begin
        if (ord_performed_rob != op.rob)
          fail($sformatf("performed op rob %0h, expected %0h", ord_performed_rob, op.rob));
        if (op.kind == LK_KIND_FENCE && pending[t].size() != 0)
          fail("fence reported as performed before older stores were written");
        if (op.kind != LK_KIND_FENCE && (!atomic_granted[t] || !atomic_written[t]))
          fail("acquire reported as performed before its atomic executed");
        report_seen[t] = 1'b1;
        report_wait[t] = dis_probe_busy[t*Q+:Q];
        report_cycle[t] = cycle;
        report_busy_cycle[t] = cycle;
        reports_seen++;
        if (report_wait[t] != 0) reports_waited++;
      end
    end

    if (ord_valid) begin
      int  t = ord_thread;
      op_t op = ord_op[t];
      if (ord_wait[t] && (op.kind == LK_KIND_FENCE || op.aq)) begin
        if (!report_seen[t]) fail($sformatf("ordering op of thread %0d completed unreported", t));
        else if (report_wait[t] != 0)
          fail($sformatf("ordering op of thread %0d completed with searches %b still busy", t,
                         report_wait[t]));
        if (probe_stream[t]) begin
          stream_completions++;
          if (cycle - report_cycle[t] > stream_wait_max) stream_wait_max = cycle - report_cycle[t];
        end
        report_seen[t] = 1'b0;
      end
      if (!ord_wait[t]) fail($sformatf("ordered completion of thread %0d with none pending", t));
      else begin
        if (ord_rob != op.rob)
          fail($sformatf("ordered completion rob %0h, expected %0h", ord_rob, op.rob));
        if (op.kind == LK_KIND_FENCE) begin
          if (ord_data != 0) fail("fence completion data");
          if (pending[t].size() != 0) fail("fence completed before older stores were written");
        end else begin
          if (!atomic_granted[t] || !atomic_written[t]) fail("atomic completed before it executed");
          if (ord_data != atomic_value[t])
            fail($sformatf(
                 "atomic kind %0d op %0d result %h, expected %h",
                 op.kind,
                 op.op,
                 ord_data,
                 atomic_value[t]
                 ));
          if (op.kind == LK_KIND_SC) last_sc_value[t] = ord_data;
        end
        ord_wait[t] = 1'b0;
      end
    end

    // The wait is bounded by the searches that were busy at the report.
    for (int t = 0; t < 2; t++) begin
      if (!report_seen[t]) continue;
      if (report_wait[t] != 0) report_busy_cycle[t] = cycle;
      else if (cycle - report_busy_cycle[t] > ORDER_SLACK)
        fail($sformatf("ordering op of thread %0d still waits %0d cycles after its searches ended",
                       t, cycle - report_busy_cycle[t]));
    end

    for (int t = 0; t < 2; t++) begin
      bit need = 1'b0;
      if (ord_wait[t] && (ord_op[t].kind == LK_KIND_FENCE || ord_op[t].aq) && cycle >= ord_released[t] + 2)
        need = 1'b1;
      if (need && !sb_order_busy[t]) fail($sformatf("order busy of thread %0d low", t));
    end
  endtask

  // ONE CYCLE OF THE ENVIRONMENT
  // Everything is evaluated at the falling edge: the outputs of the cycle are stable,
  // and the inputs set here are sampled at the next rising edge.
  task automatic env_cycle();
    bit lock_take, write_take, own_take;
    bit own_draw;
    lock_req_t lr;
    write_req_t wr;
    own_req_t orq;
    bit [1:0] ord_seen;

    check_outputs();
    check_view();
    expect_drain = 1'b0;
    expect_lev = 1'b0;
    ord_seen = 2'b00;
    for (int t = 0; t < 2; t++) begin
      // the core commits past an ordered op from the cycle after its completion
      if (ord_block[t] && !ord_wait[t]) ord_block[t] = 1'b0;
    end

    // readies of this cycle, never a function of the valids
    dc_sb_lock_ready = l1_steady || $urandom_range(9) != 0;
    dc_sb_wr_ready = l1_steady || $urandom_range(7) != 0;
    // A slow port raises both readies in the same cycles, so that the threads meet, and keeps
    // a ready high until its thread's request is taken, as the L1 does.
    own_draw = $urandom_range(9) == 0;
    for (int t = 0; t < 2; t++) begin
      if (own_slow)
        dc_sb_own_ready[t] = !own_blocked[t] && ((own_ready_prev[t] && !own_took_prev[t]) || own_draw);
      else dc_sb_own_ready[t] = !own_blocked[t] && $urandom_range(5) != 0;
    end

    // handshakes of this cycle
    lock_take = sb_dc_lock_valid && dc_sb_lock_ready;
    write_take = sb_dc_wr_valid && dc_sb_wr_ready;
    own_take = sb_own_valid && dc_sb_own_ready[sb_own_thread];
    if (sb_own_valid && !own_ready_prev[sb_own_thread])
      fail($sformatf("ownership request of thread %0d shown after a cycle with its ready low", sb_own_thread));
    own_ready_prev = dc_sb_own_ready;
    for (int t = 0; t < 2; t++) own_took_prev[t] = own_take && sb_own_thread == t;

    if (lock_take) begin
      bit [LW-1:0] line = sb_dc_lock_line;
      int t = sb_dc_lock_thread;
      touch(line);
      entry_line[sb_dc_lock_entry]   = line;
      entry_thread[sb_dc_lock_entry] = t;
      if (!lock_held_prev && ord_wait[t] && ord_op[t].kind == LK_KIND_LR && pending[t].size() == 0 &&
          yield_line_valid.exists(
              line
          ))
        fail($sformatf("LR to %0h executed before the waiting snoop", line));
      lr.entry = sb_dc_lock_entry;
      lr.line  = line;
      lr.due   = cycle + (l1_steady ? STEADY_LOCK_CYCLES : $urandom_range(1, lock_delay_max));
      lock_q.push_back(lr);
    end
    lock_held_prev = sb_dc_lock_valid && !lock_take;
    if (write_take) begin
      wr.entry = sb_dc_wr_entry;
      wr.thread = sb_dc_wr_thread;
      wr.line = sb_dc_wr_line;
      wr.banks = sb_dc_wr_banks;
      wr.mask = sb_dc_wr_mask;
      wr.data = sb_dc_wr_data;
      wr.due = cycle + (l1_steady ? STEADY_WRITE_CYCLES : $urandom_range(1, 4));
      if (locked[wr.line] != wr.entry)
        fail($sformatf("write of entry %0d without its lock", wr.entry));
      if (leaving[wr.line] != 0) fail("write to a leaving line");
      write_q.push_back(wr);
    end
    if (own_take && own_watch) begin
      if (sb_own_thread) own_watch = 1'b0;
      else own_passed++;
    end
    if (own_take) begin
      own_taken[sb_own_thread]++;
      orq.line = sb_own_line;
      orq.due  = cycle + $urandom_range(3, own_delay_max);
      touch(orq.line);
      own_q.push_back(orq);
    end

    // snoops, evictions and outside writes
    l1_snoops();
    if (traffic_on && pool.size() != 0 && $urandom_range(99) < snoop_rate) begin
      bit [LW-1:0] line = pool[$urandom_range(pool.size()-1)];
      touch(line);
      if (lstate[line] != LK_MESI_I) start_snoop(line, $urandom_range(3) != 0, $urandom_range(1));
    end
    if (traffic_on && pool.size() != 0 && $urandom_range(99) < evict_rate) begin
      bit [LW-1:0] line = pool[$urandom_range(pool.size()-1)];
      touch(line);
      if (lstate[line] != LK_MESI_I && !held(line)) start_snoop(line, 1'b1, 1'b0);
    end
    watch_holds();

    // answers
    dc_sb_lock_rsp_valid = 1'b0;
    if (lock_q.size() != 0 && lock_q[0].due <= cycle) l1_answer_lock(lock_q.pop_front());

    dc_sb_wr_done_valid = 1'b0;
    if (write_q.size() != 0 && write_q[0].due <= cycle) begin
      wr = write_q.pop_front();
      if (lstate[wr.line] != LK_MESI_M) fail("write to a line not in M");
      for (int k = 0; k < 8; k++) begin
        if (wr.banks[k]) begin
          for (int b = 0; b < 8; b++)
          if (!wr.mask[8*k+b] && wr.data[64*k+8*b+:8] != mem[wr.line][64*k+8*b+:8])
            fail($sformatf("read-modify-write changed byte %0d of line %0h", 8 * k + b, wr.line));
          mem[wr.line][64*k+:64] = wr.data[64*k+:64];
        end
      end
      locked[wr.line] = -1;
      check_write(wr, sb_fwd_rob[wr.entry*8+:8]);
      if (!sb_fwd_valid[wr.entry]) fail("write done for an entry no longer shown");
      dc_sb_wr_done_valid = 1'b1;
      dc_sb_wr_done_entry = wr.entry;
      expect_drain = 1'b1;
      expect_thread = wr.thread;
      expect_drain_rob = sb_fwd_rob[wr.entry*8+:8];
      expect_lev = (wr.banks != 0);
      expect_line = wr.line;
    end

    dc_sb_own_done_valid = 1'b0;
    for (int i = 0; i < own_q.size(); i++) begin
      if (own_q[i].due > cycle || frozen.exists(own_q[i].line)) continue;
      orq = own_q[i];
      own_q.delete(i);
      if (lstate[orq.line] != LK_MESI_M && !snoop_busy(orq.line))
        lstate[orq.line] = ($urandom_range(1) != 0) ? LK_MESI_M : LK_MESI_E;
      dc_sb_own_done_valid = 1'b1;
      dc_sb_own_done_line  = orq.line;
      break;
    end

    dc_sb_lev_valid = 1'b0;
    if (lev_q.size() != 0) begin
      lev_t ev = lev_q.pop_front();
      dc_sb_lev_valid = 1'b1;
      dc_sb_lev_line  = ev.line;
      dc_sb_lev_inv   = ev.inv;
      for (int t = 0; t < 2; t++)
      if (ev.inv && resv_valid[t] && resv_line[t] == ev.line) resv_valid[t] = 1'b0;
    end

    // hints
    dc_sb_bank_busy = $urandom & $urandom;
    dis_sb_ready = l1_steady || $urandom_range(15) != 0;
    probe_queue_step();

    drive_release();
  endtask

  // Ends the entries that ended in the cycle just past, takes the lowest free entries for the
  // events of the new cycle and shows them as busy at once.
  task automatic probe_queue_step();
    dis_probe_done = slot_ending;
    for (int s = 0; s < Q; s++) if (slot_ending[s]) slot_valid[s] = 1'b0;
    dis_probe_busy = '0;
    for (int s = 0; s < Q; s++) if (slot_valid[s]) dis_probe_busy[slot_thread[s]*Q+s] = 1'b1;
    for (int t = 0; t < 2; t++) begin
      bit arrive = probe_stream[t] || (traffic_on && $urandom_range(99) < probe_rate);
      int free = -1;
      for (int s = Q - 1; s >= 0; s--) if (!slot_valid[s]) free = s;
      if (arrive && free >= 0) begin
        slot_valid[free] = 1'b1;
        slot_thread[free] = t;
        slot_life[free] = $urandom_range(2, SEARCH_LIFE_MAX);
        dis_probe_busy[t*Q+free] = 1'b1;
      end
    end
    for (int s = 0; s < Q; s++) begin
      slot_ending[s] = 1'b0;
      if (slot_valid[s]) begin
        slot_life[s]--;
        slot_ending[s] = slot_life[s] == 0;
      end
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (sq_rel_ready != 0 || sq_rel_pair_ready != 0 || sb_dc_lock_valid || sb_dc_wr_valid || sb_own_valid || ord_valid ||
          sb_drain_valid || sb_lev_valid || (|sb_fwd_valid))
        fail("output active in reset");
    end else begin
      env_cycle();
    end
  end

  // RESET
  task automatic clear_models();
    for (int t = 0; t < 2; t++) begin
      opq[t].delete();
      pending[t].delete();
      ord_wait[t] = 1'b0;
      ord_block[t] = 1'b0;
      report_seen[t] = 1'b0;
      resv_valid[t] = 1'b0;
      atomic_granted[t] = 1'b0;
      atomic_written[t] = 1'b0;
    end
    lock_q.delete();
    write_q.delete();
    own_q.delete();
    snoop_q.delete();
    lev_q.delete();
    yield_line_valid.delete();
    frozen.delete();
    // the L1 is reset with the store buffer: every line invalid, contents kept by the L2
    foreach (lstate[l]) begin
      lstate[l]  = LK_MESI_I;
      leaving[l] = 0;
      locked[l]  = -1;
    end
    released_now = 2'b00;
    expect_drain = 1'b0;
    expect_lev = 1'b0;
    hold_prev = 2'b00;
    hold_snoop_prev = 2'b00;
    sq_rel_valid = 1'b0;
    dc_sb_lock_ready = 1'b0;
    dc_sb_lock_rsp_valid = 1'b0;
    dc_sb_wr_ready = 1'b0;
    dc_sb_wr_done_valid = 1'b0;
    dc_sb_own_ready = 2'b00;
    own_ready_prev = 2'b00;
    own_took_prev = 2'b00;
    dc_sb_own_done_valid = 1'b0;
    dc_sb_bank_busy = 8'h00;
    dc_sb_hold_snoop = 2'b00;
    dc_sb_lev_valid = 1'b0;
    dis_sb_ready = 1'b0;
    dis_probe_busy = '0;
    dis_probe_done = '0;
    slot_ending = '0;
    for (int s = 0; s < Q; s++) slot_valid[s] = 1'b0;
    lock_held_prev = 1'b0;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    #1 rst_n = 1'b0;
    clear_models();
    repeat (cycles) @(negedge clk);
    #1 rst_n = 1'b1;
  endtask

  // SCENARIO HELPERS
  task automatic wait_idle(int limit, string what);
    int n = 0;
    while ((opq[0].size() != 0 || opq[1].size() != 0 || pending[0].size() != 0 || pending[1].size() != 0 ||
            ord_wait[0] || ord_wait[1] || sb_fwd_valid != 0) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("%s did not finish in %0d cycles", what, limit));
  endtask

  task automatic own_lines(bit [LW-1:0] lines[$]);
    foreach (lines[i]) begin
      touch(lines[i]);
      lstate[lines[i]] = LK_MESI_M;
    end
  endtask

  function automatic bit [LW-1:0] pool_line();
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  task automatic random_store(bit t);
    int size_log = $urandom_range(3);
    int offset = $urandom_range(63);
    push(t, make_store(t, pool_line(), offset, size_log));
  endtask

  task automatic random_atomic(bit t);
    bit [2:0] kinds[3] = '{LK_KIND_LR, LK_KIND_SC, LK_KIND_AMO};
    bit [2:0] kind = kinds[$urandom_range(2)];
    bit double = $urandom_range(1);
    push(t, make_atomic(
         kind,
         $urandom_range(
             8
         ),
         $urandom_range(
             1
         ),
         pool_line(),
         $urandom_range(
             7
         ),
         $urandom_range(
             1
         ),
         double
         ));
  endtask

  // SCENARIOS
  bit [27:0] frame_a = 28'h12345;
  bit [27:0] frame_b = 28'h0beef;

  task automatic scenario_merge();
    bit [LW-1:0] line = line_of(frame_a, 12);
    int earlier;
    touch(line);
    lstate[line] = LK_MESI_I;
    frozen[line] = 1'b1;
    for (int k = 0; k < 8; k++)
      push(0, make_store(0, line, 8 * k + $urandom_range(3), $urandom_range(2)));
    for (int k = 0; k < 4; k++) push(0, make_store(0, line, 8 * $urandom_range(7), 3));
    earlier = writes_per_line.exists(line) ? writes_per_line[line] : 0;
    while (opq[0].size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    frozen.delete();
    wait_idle(2000, "merge");
    // the stores that arrive while the first lock request is out take a second entry
    if (writes_per_line[line] - earlier > 2)
      fail($sformatf(
           "twelve stores to one unowned line took %0d writes", writes_per_line[line] - earlier));
  endtask

  task automatic scenario_cap_and_fairness();
    bit [LW-1:0] held_lines[$];
    bit [LW-1:0] fast[$];
    for (int k = 0; k < 14; k++) begin
      bit [LW-1:0] line = line_of(frame_b, 8 + k);
      touch(line);
      lstate[line] = LK_MESI_I;
      frozen[line] = 1'b1;
      held_lines.push_back(line);
    end
    for (int k = 0; k < 4; k++) fast.push_back(line_of(frame_a, 20 + k));
    own_lines(fast);

    // thread 0 keeps draining while eight entries of thread 1 wait for ownership
    for (int k = 0; k < 8; k++) push(1, make_store(1, held_lines[k], 0, 3));
    for (int k = 0; k < 40; k++)
      push(0, make_store(0, fast[k%4], $urandom_range(63), $urandom_range(3)));
    repeat (400) @(negedge clk);
    if (opq[0].size() != 0 || pending[0].size() != 0)
      fail("thread 0 did not drain while thread 1 waited for ownership");
    if (pending[1].size() != 8) fail("thread 1 entries drained without ownership");

    // two more lines, then a store across two frozen lines reaches the cap
    max_thread_entries[1] = 0;
    push(1, make_store(1, held_lines[8], 0, 3));
    push(1, make_store(1, held_lines[9], 0, 3));
    push(1, make_store(1, held_lines[10], 60, 3));
    push(1, make_store(1, held_lines[12], 8, 3));
    repeat (100) @(negedge clk);
    if (max_thread_entries[1] != LK_SB_THREAD_MAX)
      fail($sformatf(
           "thread 1 reached %0d entries, expected %0d", max_thread_entries[1], LK_SB_THREAD_MAX));
    if (opq[1].size() == 0) fail("thread 1 passed its cap");
    frozen.delete();
    wait_idle(4000, "cap");
  endtask

  // Thread 0 fills all twelve of its entries with single-line stores to lines whose
  // ownership is withheld. Thread 1 then streams word stores through, filling four owned
  // lines in turn, and must be taken in every cycle while thread 0 stays at its cap. Each
  // line takes 16 cycles, longer than a drain, so thread 1 needs at most two entries.
  task automatic scenario_isolation();
    bit [LW-1:0] held_lines[$];
    bit [LW-1:0] stream[$];
    int stream_cycles;
    int missed;
    for (int k = 0; k < 13; k++) begin
      bit [LW-1:0] line = line_of(frame_b, 30 + k);
      touch(line);
      lstate[line] = LK_MESI_I;
      frozen[line] = 1'b1;
      held_lines.push_back(line);
    end
    for (int k = 0; k < 4; k++) stream.push_back(line_of(frame_a, 52 + k));
    own_lines(stream);

    max_thread_entries[0] = 0;
    for (int k = 0; k < 13; k++) push(0, make_store(0, held_lines[k], 8 * (k % 8), 3));
    repeat (60) @(negedge clk);
    if (max_thread_entries[0] != LK_SB_THREAD_MAX)
      fail($sformatf(
           "thread 0 reached %0d entries with single-line stores, expected %0d",
           max_thread_entries[0],
           LK_SB_THREAD_MAX
           ));
    if (opq[0].size() != 1)
      fail($sformatf("thread 0 holds %0d stores back, expected the one past its cap", opq[0].size()));

    // Pushes and checks run just after the falling edge, once the environment has driven
    // that cycle's release.
    #1;
    foreach (stream[i]) for (int w = 0; w < 16; w++) push(1, make_store(1, stream[i], 4 * w, 2));
    stream_cycles = 0;
    missed = 0;
    while (opq[1].size() != 0 && stream_cycles < 200) begin
      @(negedge clk);
      #1;
      stream_cycles++;
      if (sq_rel_ready[0]) fail("thread 0 ready while at its cap");
      if (released_now[0]) fail("thread 0 released while at its cap");
      if (!released_now[1]) missed++;
    end
    if (missed != 0 || stream_cycles != 64)
      fail($sformatf(
           "thread 1 streamed 64 stores in %0d cycles, %0d without a release", stream_cycles, missed
           ));
    frozen.delete();
    wait_idle(4000, "isolation");
  endtask

  // Thread 0 builds a backlog of ownership requests behind a slow L1 port. Once a store
  // of thread 1 is refused its lock for want of ownership, at most two requests of
  // thread 0 (the one presented and one loaded in the same cycle) may go before its own.
  task automatic scenario_own_turns();
    bit [LW-1:0] line = line_of(frame_b, 50);
    int waited = 0;
    for (int k = 0; k < 10; k++) begin
      bit [LW-1:0] held = line_of(frame_b, 52 + k);
      touch(held);
      lstate[held] = LK_MESI_I;
      frozen[held] = 1'b1;
      push(0, make_store(0, held, 0, 3));
    end
    touch(line);
    lstate[line] = LK_MESI_I;
    own_slow = 1'b1;
    repeat (30) @(negedge clk);
    own_armed_line = line;
    own_armed = 1'b1;
    push(1, make_store(1, line, 16, 3));
    while ((own_armed || own_watch) && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (own_armed || own_watch) fail("thread 1 sent no ownership request");
    else if (own_passed > 2)
      fail($sformatf("thread 0 sent %0d ownership requests ahead of thread 1", own_passed));
    own_armed = 1'b0;
    own_watch = 1'b0;
    own_slow = 1'b0;
    frozen.delete();
    wait_idle(4000, "ownership turns");
  endtask

  // The L1 holds thread 0's ownership ready low, as it does at the thread's ownership quota,
  // while six of its stores wait for ownership. Thread 1's stores to four unowned lines must
  // still get their ownership requests taken and be written.
  task automatic scenario_own_quota();
    bit [LW-1:0] held_lines[$];
    bit [LW-1:0] lines[$];
    int taken_before[2];
    int waited = 0;
    for (int k = 0; k < 6; k++) begin
      bit [LW-1:0] line = line_of(frame_b, 20 + k);
      touch(line);
      lstate[line] = LK_MESI_I;
      held_lines.push_back(line);
    end
    for (int k = 0; k < 4; k++) begin
      bit [LW-1:0] line = line_of(frame_a, 40 + k);
      touch(line);
      lstate[line] = LK_MESI_I;
      lines.push_back(line);
    end
    own_blocked[0] = 1'b1;
    taken_before = own_taken;
    foreach (held_lines[k]) push(0, make_store(0, held_lines[k], 8 * k, 3));
    repeat (40) @(negedge clk);
    foreach (lines[k]) push(1, make_store(1, lines[k], 16, 3));
    while ((opq[1].size() != 0 || pending[1].size() != 0) && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (opq[1].size() != 0 || pending[1].size() != 0)
      fail("thread 1 stores not written while thread 0 waited at its ownership quota");
    if (own_taken[1] - taken_before[1] < 4)
      fail($sformatf("thread 1 sent %0d ownership requests for four unowned lines",
                     own_taken[1] - taken_before[1]));
    if (pending[0].size() != 6) fail("thread 0 stores written without ownership");
    own_blocked[0] = 1'b0;
    wait_idle(4000, "ownership quota");
  endtask

  // Both threads offer a doubleword store in every cycle, alternating, each to its own
  // eight owned lines in turn, so that no store merges and every store costs one L1
  // write. The L1 answers with fixed latencies. A release must be taken in every cycle,
  // a thread's ready must be high whenever three entries were free and the thread held at
  // most nine in the cycle before, and the entries in use must stay well below the 16.
  task automatic scenario_stream();
    bit [LW-1:0] lines[2][$];
    bit [B-1:0] valid_prev;
    bit [B-1:0] thread_prev;
    int stream_cycles;
    int missed;
    int drops;
    int judged;
    int peak;
    for (int k = 0; k < 8; k++) begin
      lines[0].push_back(line_of(frame_a, 32 + k));
      lines[1].push_back(line_of(frame_a, 40 + k));
    end
    own_lines(lines[0]);
    own_lines(lines[1]);
    wait_idle(2000, "stream start");
    snoop_rate = 0;
    evict_rate = 0;
    l1_steady  = 1'b1;
    @(negedge clk);
    #1;
    for (int n = 0; n < STREAM_STORES; n++) begin
      for (int t = 0; t < 2; t++) push(t, make_store(t, lines[t][n%8], 8 * $urandom_range(7), 3));
    end
    stream_cycles = 0;
    missed = 0;
    drops = 0;
    judged = 0;
    peak = 0;
    valid_prev = sb_fwd_valid;
    thread_prev = sb_fwd_thread;
    while ((opq[0].size() != 0 || opq[1].size() != 0) && stream_cycles < 4 * STREAM_STORES) begin
      @(negedge clk);
      #1;
      stream_cycles++;
      if (released_now == 2'b00) missed++;
      for (int t = 0; t < 2; t++) begin
        int held = 0;
        for (int e = 0; e < B; e++) if (valid_prev[e] && thread_prev[e] == t) held++;
        if (B - $countones(valid_prev) >= 3 && held <= LK_SB_THREAD_MAX - 3) begin
          judged++;
          if (!sq_rel_ready[t]) drops++;
        end
      end
      if ($countones(sb_fwd_valid) > peak) peak = $countones(sb_fwd_valid);
      valid_prev  = sb_fwd_valid;
      thread_prev = sb_fwd_thread;
    end
    if (missed != 0 || stream_cycles != 2 * STREAM_STORES)
      fail($sformatf(
           "%0d stores streamed in %0d cycles, %0d without a release",
           2 * STREAM_STORES,
           stream_cycles,
           missed
           ));
    if (drops != 0) fail($sformatf("ready low in %0d of %0d cycles with room", drops, judged));
    if (judged < 2 * STREAM_STORES)
      fail($sformatf("room for the ready check in only %0d thread cycles", judged));
    if (peak > STREAM_PEAK_MAX)
      fail($sformatf(
           "%0d entries in use while streaming, expected at most %0d", peak, STREAM_PEAK_MAX));
    wait_idle(40, "stream drain");
    $display("stream: %0d stores in %0d cycles, peak %0d entries, ready judged in %0d cycles",
             2 * STREAM_STORES, stream_cycles, peak, judged);
    l1_steady  = 1'b0;
    snoop_rate = 2;
    evict_rate = 1;
  endtask

  task automatic scenario_fence();
    bit [LW-1:0] line = line_of(frame_a, 30);
    touch(line);
    lstate[line]  = LK_MESI_I;
    own_delay_max = 80;
    for (int k = 0; k < 3; k++) push(0, make_store(0, line_of(frame_a, 30 + k), 8, 3));
    push(0, make_fence());
    push(0, make_store(0, line, 16, 3));
    push(1, make_fence());
    wait_idle(3000, "fence");
    own_delay_max = 30;
  endtask

  // Every cycle with a free probe queue entry brings a line event of thread 0, so the thread
  // always has a search in flight. Each fence and acquire must still complete once the searches
  // that were busy when it performed have ended.
  task automatic scenario_fence_stream();
    bit [LW-1:0] line = line_of(frame_a, 36);
    bit [LW-1:0] lines[$];
    int completions = stream_completions;
    int waited = reports_waited;
    lines.push_back(line);
    own_lines(lines);
    probe_stream = 2'b01;
    repeat (SEARCH_LIFE_MAX) @(negedge clk);
    for (int k = 0; k < 6; k++) begin
      push(0, make_store(0, line_of(frame_a, 37 + k), 8 * k, 3));
      push(0, make_fence());
      if (k % 2 == 1) push(0, make_atomic(LK_KIND_AMO, 0, 1'b1, line, k, 1'b0, 1'b1));
      push(1, make_fence());
    end
    wait_idle(3000, "fences and acquires under a stream of line searches");
    probe_stream = 2'b00;
    if (stream_completions - completions != 9)
      fail($sformatf("%0d of 9 ordering ops completed under the search stream",
                     stream_completions - completions));
    if (reports_waited == waited) fail("no ordering op waited for a search under the stream");
    if (stream_wait_max > SEARCH_LIFE_MAX + ORDER_SLACK)
      fail($sformatf("an ordering op waited %0d cycles under the search stream", stream_wait_max));
    $display("fence stream: %0d ops completed, longest wait %0d cycles after performing",
             stream_completions - completions, stream_wait_max);
  endtask

  task automatic scenario_lr_sc();
    bit [LW-1:0] line = line_of(frame_a, 40);
    bit [LW-1:0] lines[$];
    lines.push_back(line);
    own_lines(lines);
    // success
    push(0, make_atomic(LK_KIND_LR, 0, 1'b1, line, 2, 1'b0, 1'b1));
    push(0, make_atomic(LK_KIND_SC, 0, 1'b0, line, 2, 1'b0, 1'b1));
    wait_idle(1000, "LR/SC success");
    if (last_sc_value[0] != 0) fail("SC after LR failed");
    // SC without a reservation
    push(1, make_atomic(LK_KIND_SC, 0, 1'b0, line, 3, 1'b0, 1'b1));
    wait_idle(1000, "SC without LR");
    if (last_sc_value[1] != 1) fail("SC without a reservation succeeded");
    // the sibling's store to the reserved line breaks it
    push(0, make_atomic(LK_KIND_LR, 0, 1'b0, line, 5, 1'b1, 1'b0));
    wait_idle(1000, "LR");
    push(1, make_store(1, line, 48, 3));
    wait_idle(1000, "sibling store");
    push(0, make_atomic(LK_KIND_SC, 0, 1'b0, line, 5, 1'b1, 1'b0));
    wait_idle(1000, "SC after the sibling store");
    if (last_sc_value[0] != 1) fail("SC succeeded after the sibling wrote the line");
  endtask

  task automatic scenario_amo();
    bit [LW-1:0] line = line_of(frame_a, 44);
    bit [LW-1:0] lines[$];
    lines.push_back(line);
    own_lines(lines);
    for (int op = 0; op < 9; op++) begin
      for (int shape = 0; shape < 3; shape++) begin
        push(shape % 2, make_atomic(
             LK_KIND_AMO, op, shape == 1, line, $urandom_range(7), shape == 2, shape == 0));
      end
    end
    wait_idle(4000, "AMO ops");
  endtask

  task automatic scenario_hold();
    bit [LW-1:0] line = line_of(frame_a, 48);
    bit [LW-1:0] lines[$];
    int yields = yields_seen;
    lines.push_back(line);
    own_lines(lines);
    snoop_rate = 0;
    evict_rate = 0;
    push(1, make_atomic(LK_KIND_LR, 0, 1'b0, line, 1, 1'b0, 1'b1));
    wait_idle(1000, "LR");
    start_snoop(line, 1'b1, 1'b1);
    // repeated LRs while the hold runs, then an SC that must fail
    for (int k = 0; k < 6; k++) push(1, make_atomic(LK_KIND_LR, 0, 1'b0, line, 1, 1'b0, 1'b1));
    repeat (80) @(negedge clk);
    push(1, make_atomic(LK_KIND_LR, 0, 1'b0, line, 1, 1'b0, 1'b1));
    push(1, make_atomic(LK_KIND_SC, 0, 1'b0, line, 1, 1'b0, 1'b1));
    wait_idle(2000, "hold");
    if (yields_seen == yields) fail("no hold ended with a snoop waiting");
    // a short LR/SC pair under snoop pressure succeeds because of the hold
    push(0, make_atomic(LK_KIND_LR, 0, 1'b0, line, 6, 1'b0, 1'b1));
    wait_idle(1000, "LR");
    start_snoop(line, 1'b1, 1'b0);
    push(0, make_atomic(LK_KIND_SC, 0, 1'b0, line, 6, 1'b0, 1'b1));
    wait_idle(1000, "SC under snoop");
    if (last_sc_value[0] != 0) fail("SC failed although the hold kept the snoop away");
    snoop_rate = 2;
    evict_rate = 1;
  endtask

  // While an acquire AMO of thread 0 waits for its searches, an atomic of thread 1 is released
  // into the entry the AMO has just freed. It must wait for the AMO's completion and then run.
  task automatic scenario_atomic_reuse();
    bit [2:0] kinds[3] = '{LK_KIND_LR, LK_KIND_SC, LK_KIND_AMO};
    bit [LW-1:0] line_a = line_of(frame_a, 52);
    bit [LW-1:0] line_b = line_of(frame_a, 53);
    bit [LW-1:0] lines[$];
    lines.push_back(line_a);
    lines.push_back(line_b);
    own_lines(lines);
    probe_stream = 2'b01;
    repeat (SEARCH_LIFE_MAX) @(negedge clk);
    for (int gap = 0; gap < 12; gap++) begin
      push(0, make_atomic(LK_KIND_AMO, LK_AMO_ADD, 1'b1, line_a, gap, 1'b0, 1'b1));
      do @(negedge clk); while (!(sb_drain_valid && sb_drain_thread == 1'b0));
      repeat (gap % 4) @(negedge clk);
      push(1, make_atomic(kinds[gap%3], LK_AMO_SWAP, 1'b0, line_b, gap, 1'b0, 1'b1));
      wait_idle(1000, "atomic in the freed entry of a waiting acquire");
    end
    probe_stream = 2'b00;
  endtask

  task automatic scenario_page_cross();
    bit [LW-1:0] last = line_of(frame_a, 63);
    bit [LW-1:0] first = next_line(last);
    int last_before, first_before;
    last_before  = writes_per_line.exists(last) ? writes_per_line[last] : 0;
    first_before = writes_per_line.exists(first) ? writes_per_line[first] : 0;
    push(0, make_store(0, last, 61, 3));
    push(1, make_store(1, last, 62, 2));
    push(0, make_store(0, line_of(frame_a, 50), 60, 3));
    wait_idle(2000, "page crossing");
    if (writes_per_line[last] == last_before || writes_per_line[first] == first_before)
      fail("page-crossing store did not write both frames");
  endtask

  task automatic random_traffic(int ops, int atomic_pct, int fence_pct);
    for (int n = 0; n < ops; n++) begin
      bit t = $urandom_range(1);
      int dice = $urandom_range(99);
      if (dice < atomic_pct) random_atomic(t);
      else if (dice < atomic_pct + fence_pct) push(t, make_fence());
      else random_store(t);
      if ($urandom_range(3) == 0) @(negedge clk);
    end
  endtask

  // MAIN
  initial begin
    longint watchdog_start;
    first_offer_cycle = -1;
    first_take_cycle  = -1;
    for (int t = 0; t < 2; t++) begin
      next_seq[t] = 0;
      next_rob[t] = $urandom;
    end
    for (int k = 0; k < 6; k++) pool.push_back(line_of(frame_a, k));
    pool.push_back(line_of(frame_a, 63));
    pool.push_back(next_line(line_of(frame_a, 63)));
    pool.push_back(line_of(frame_b, 2));
    pool.push_back(line_of(frame_b, 3));
    clear_models();
    repeat (3) @(negedge clk);

    // a release offered from the first cycle after reset is taken in that cycle
    push(0, make_store(0, pool[0], 4, 2));
    traffic_on = 1'b1;
    #1 rst_n = 1'b1;
    @(negedge clk);
    if (sq_rel_ready != 2'b11 || sq_rel_pair_ready != 2'b11)
      fail("release readies low in the first cycle after reset");
    wait_idle(2000, "first release");
    if (first_take_cycle != first_offer_cycle)
      fail("first release not taken in the first cycle after reset");

    scenario_merge();
    scenario_cap_and_fairness();
    scenario_isolation();
    scenario_own_turns();
    scenario_own_quota();
    scenario_stream();
    scenario_fence();
    scenario_fence_stream();
    scenario_lr_sc();
    scenario_amo();
    scenario_hold();
    scenario_atomic_reuse();
    scenario_page_cross();

    // reset in the middle of traffic, then a release in the first cycle after it
    random_traffic(60, 5, 3);
    repeat ($urandom_range(5, 40)) @(negedge clk);
    do_reset($urandom_range(1, 4));
    first_offer_cycle = -1;
    first_take_cycle  = -1;
    push(1, make_store(1, pool[2], 9, 1));
    wait_idle(2000, "release after reset");
    if (first_take_cycle != first_offer_cycle)
      fail("release after reset not taken in the first cycle");

    random_traffic(RANDOM_OPS, 6, 3);
    wait_idle(20000, "random traffic");

    foreach (mem[l])
    if (mem[l] != ref_mem[l]) fail($sformatf("final contents of line %0h differ", l));
    $display("thread entries peak %0d/%0d, drains %0d/%0d, snoops that waited %0d, yields %0d",
             max_thread_entries[0], max_thread_entries[1], drains_seen[0], drains_seen[1],
             snoops_waited, yields_seen);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
