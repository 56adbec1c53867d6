// Random SQ and store buffer traffic with aliased loads, checked against the forwarding reference.
module tb;
  import fwd_ref_pkg::*;

  parameter int SQ_ENTRIES = 56;
  parameter int CYCLES = 40000;
  parameter int WATCHDOG = 200000;

  localparam int N = SQ_ENTRIES;
  localparam int B = 16;
  localparam int IDX_W = $clog2(SQ_ENTRIES);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [1:0] fwd_ld_valid_s2;
  logic [1:0] fwd_ld_thread_s2;
  logic [15:0] fwd_ld_rob_s2;
  logic [17:0] fwd_ld_word_s2;
  logic [15:0] fwd_ld_mask_s2;
  logic [55:0] fwd_ld_frame_s3;
  logic [N-1:0] sq_fwd_valid;
  logic [N-1:0] sq_fwd_thread;
  logic [N*3-1:0] sq_fwd_kind;
  logic [N*8-1:0] sq_fwd_rob;
  logic [N-1:0] sq_fwd_committed;
  logic [N-1:0] sq_fwd_offv;
  logic [N*9-1:0] sq_fwd_word;
  logic [N*3-1:0] sq_fwd_lane;
  logic [N*8-1:0] sq_fwd_mask0;
  logic [N*8-1:0] sq_fwd_mask1;
  logic [N-1:0] sq_fwd_pav0;
  logic [N-1:0] sq_fwd_pav1;
  logic [N*28-1:0] sq_fwd_frame0;
  logic [N*28-1:0] sq_fwd_frame1;
  logic [N-1:0] sq_fwd_datav;
  logic [N*64-1:0] sq_fwd_data;
  logic [N*N-1:0] sq_fwd_younger;
  logic [B-1:0] sb_fwd_valid;
  logic [B-1:0] sb_fwd_thread;
  logic [B*34-1:0] sb_fwd_line;
  logic [B*64-1:0] sb_fwd_mask;
  logic [B*512-1:0] sb_fwd_data;
  logic [B-1:0] sb_fwd_atomic;
  logic [B*8-1:0] sb_fwd_rob;
  logic [B*B-1:0] sb_fwd_younger;
  wire [1:0] fwd_valid_s4;
  wire [5:0] fwd_outcome_s4;
  wire [5:0] fwd_reason_s4;
  wire [2*IDX_W-1:0] fwd_sq_s4;
  wire [15:0] fwd_rob_s4;
  wire [1:0] fwd_committed_s4;
  wire [127:0] fwd_word_s4;

  lk_fwd #(
      .LQ_ENTRIES  (72),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(512)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fwd_ld_valid_s2(fwd_ld_valid_s2),
      .fwd_ld_thread_s2(fwd_ld_thread_s2),
      .fwd_ld_rob_s2(fwd_ld_rob_s2),
      .fwd_ld_word_s2(fwd_ld_word_s2),
      .fwd_ld_mask_s2(fwd_ld_mask_s2),
      .fwd_ld_frame_s3(fwd_ld_frame_s3),
      .sq_fwd_valid(sq_fwd_valid),
      .sq_fwd_thread(sq_fwd_thread),
      .sq_fwd_kind(sq_fwd_kind),
      .sq_fwd_rob(sq_fwd_rob),
      .sq_fwd_committed(sq_fwd_committed),
      .sq_fwd_offv(sq_fwd_offv),
      .sq_fwd_word(sq_fwd_word),
      .sq_fwd_lane(sq_fwd_lane),
      .sq_fwd_mask0(sq_fwd_mask0),
      .sq_fwd_mask1(sq_fwd_mask1),
      .sq_fwd_pav0(sq_fwd_pav0),
      .sq_fwd_pav1(sq_fwd_pav1),
      .sq_fwd_frame0(sq_fwd_frame0),
      .sq_fwd_frame1(sq_fwd_frame1),
      .sq_fwd_datav(sq_fwd_datav),
      .sq_fwd_data(sq_fwd_data),
      .sq_fwd_younger(sq_fwd_younger),
      .sb_fwd_valid(sb_fwd_valid),
      .sb_fwd_thread(sb_fwd_thread),
      .sb_fwd_line(sb_fwd_line),
      .sb_fwd_mask(sb_fwd_mask),
      .sb_fwd_data(sb_fwd_data),
      .sb_fwd_atomic(sb_fwd_atomic),
      .sb_fwd_rob(sb_fwd_rob),
      .sb_fwd_younger(sb_fwd_younger),
      .fwd_valid_s4(fwd_valid_s4),
      .fwd_outcome_s4(fwd_outcome_s4),
      .fwd_reason_s4(fwd_reason_s4),
      .fwd_sq_s4(fwd_sq_s4),
      .fwd_rob_s4(fwd_rob_s4),
      .fwd_committed_s4(fwd_committed_s4),
      .fwd_word_s4(fwd_word_s4)
  );

  // WRITE-BACK ALIGN
  // The block aligns a whole load's value from the forwarded doubleword with this module. Its
  // inputs are set with the access that enters stage 4.
  logic [  5:0] align_addr;
  logic [  3:0] align_size;
  logic [  1:0] align_signed;
  wire  [127:0] align_value;

  for (genvar p = 0; p < 2; p++) begin : g_align
    lk_fwd_extract u_align (
        .window     ({64'd0, fwd_word_s4[64*p+:64]}),
        .addr       (align_addr[3*p+:3]),
        .size       (align_size[2*p+:2]),
        .signed_load(align_signed[p]),
        .value      (align_value[64*p+:64])
    );
  end

  // STORE TRAFFIC
  // Slots follow the SQ rules the unit relies on: a released store stays valid for the release
  // cycle and the next one and shows in the store buffer two cycles after release, and a freed
  // slot is not allocated again until every load that saw it in stage 2 has left stage 3.
  // Committed stores wait in the SQ while releases stall, and the ROB ids of the thread move on
  // meanwhile, so a waiting store's id can look younger than a new load.
  class store_traffic;
    image cur;
    int freed_at[];  // cycle the slot stopped being valid, -1 while allocated
    int in_order[2][$];  // uncommitted slots of each thread in program order
    int committed_slots[2][$];  // committed slots not yet released, in commit order
    bit [7:0] rob_next[2];
    bit [7:0] committed_rob[2];  // ROB id of the last committed store
    longint seq_next;
    int stall_until;  // releases wait until this cycle
    int released[$];  // slots released and shown in the store buffer two cycles on
    int release_cycle[$];
    int s1_cycle[];
    int s2_cycle[];
    int sb_age;
    bit [27:0] frames[$];
    bit [11:0] lines[$];
    int density;  // how many of the hot lines are in use

    function new();
      cur = new(N, B);
      freed_at = new[N];
      s1_cycle = new[N];
      s2_cycle = new[N];
      foreach (freed_at[i]) freed_at[i] = -10;
      for (int t = 0; t < 2; t++) begin
        rob_next[t] = 8'($urandom);
        committed_rob[t] = rob_next[t] - 1;
      end
      seq_next = 0;
      stall_until = 0;
      for (int f = 0; f < 3; f++) frames.push_back(28'($urandom));
      lines   = '{12'h000, 12'hfc0, 12'h040, 12'h080, 12'hfc0, 12'h7c0};
      density = lines.size();
      sb_age  = 0;
    endfunction

    function void clear(int cycle);
      foreach (cur.sq[i]) begin
        cur.sq[i].valid = 0;
        cur.sq[i].has_fields = 0;
        freed_at[i] = -10;
      end
      foreach (cur.sb[i]) cur.sb[i].valid = 0;
      for (int t = 0; t < 2; t++) begin
        in_order[t].delete();
        committed_slots[t].delete();
        committed_rob[t] = rob_next[t] - 1;
      end
      released.delete();
      release_cycle.delete();
      stall_until = 0;
    endfunction

    function bit [11:0] hot_offset();
      return lines[$urandom_range(0, density-1)] + 12'($urandom_range(0, 63));
    endfunction

    function bit [27:0] hot_frame();
      return frames[$urandom_range(0, frames.size()-1)];
    endfunction

    function bit [7:0] span(int t);
      return rob_next[t] - committed_rob[t];
    endfunction

    function void allocate(int cycle, int t);
      int slot;
      int candidates[$];
      sq_store e;
      foreach (cur.sq[i])
      if (!cur.sq[i].valid && freed_at[i] >= 0 && cycle - freed_at[i] > 3) candidates.push_back(i);
      foreach (cur.sq[i]) if (!cur.sq[i].valid && !cur.sq[i].has_fields) candidates.push_back(i);
      if (candidates.size() == 0 || span(t) > 110) return;
      slot = candidates[$urandom_range(0, candidates.size()-1)];
      e = cur.sq[slot];
      e.valid = 1;
      e.has_fields = 1;
      e.thread = t;
      e.rob = rob_next[t];
      e.committed = 0;
      e.seq = seq_next++;
      rob_next[t] += 8'(1 + $urandom_range(0, 2));
      // Jumps stay within the core's window of 128 ids.
      if ($urandom_range(0, 9) == 0 && span(t) < 60) rob_next[t] += 8'($urandom_range(20, 60));
      case ($urandom_range(
          0, 19
      ))
        0: e.kind = KIND_FENCE;
        1: e.kind = KIND_LR;
        2: e.kind = KIND_SC;
        3: e.kind = KIND_AMO;
        default: e.kind = KIND_STORE;
      endcase
      e.offv = 0;
      e.pav[0] = 0;
      e.pav[1] = 0;
      e.datav = 0;
      e.offset = 12'($urandom);
      e.size = 1 << $urandom_range(0, 3);
      e.frame[0] = 28'($urandom);
      e.frame[1] = 28'($urandom);
      e.data = {$urandom, $urandom};
      freed_at[slot] = -1;
      s1_cycle[slot] = -1;
      s2_cycle[slot] = -1;
      in_order[t].push_back(slot);
    endfunction

    function bit is_atomic(sq_store e);
      return e.kind == KIND_LR || e.kind == KIND_SC || e.kind == KIND_AMO;
    endfunction

    function bit split(sq_store e);
      return e.offset[2:0] + e.size > 8;
    endfunction

    function bit complete(sq_store e);
      if (e.kind == KIND_FENCE) return 1;
      if (!e.offv || !e.pav[0] || (split(e) && !e.pav[1])) return 0;
      return e.kind == KIND_LR || e.datav;
    endfunction

    // Address, translation and data of live stores
    function void progress(int cycle);
      for (int t = 0; t < 2; t++) begin
        for (int n = 0; n < in_order[t].size(); n++) begin
          int i;
          sq_store e;
          i = in_order[t][n];
          e = cur.sq[i];
          if (!e.valid) continue;
          if (!e.offv && $urandom_range(0, 3) == 0) begin
            if (e.kind != KIND_FENCE || $urandom_range(0, 2) == 0) begin
              e.offv   = 1;
              e.offset = hot_offset();
              if (is_atomic(e)) begin
                e.size = $urandom_range(0, 1) ? 4 : 8;
                e.offset[2:0] = (e.size == 8) ? 3'd0 : {e.offset[2], 2'd0};
              end else begin
                e.size = 1 << $urandom_range(0, 3);
              end
              s1_cycle[i] = cycle;
            end
          end else if (e.offv && e.kind != KIND_FENCE && !e.pav[0] && cycle > s1_cycle[i] &&
                       $urandom_range(
                  0, 3
              ) == 0) begin
            e.pav[0] = 1;
            e.frame[0] = hot_frame();
            e.frame[1] = e.frame[0];
            s2_cycle[i] = cycle;
          end else if (e.pav[0] && split(
                  e
              ) && !e.pav[1] && cycle > s2_cycle[i] && $urandom_range(
                  0, 2
              ) == 0) begin
            e.pav[1] = 1;
            if (e.offset[11:3] == 9'h1ff) e.frame[1] = hot_frame();
          end
          if (!e.datav && e.kind != KIND_FENCE && e.kind != KIND_LR && $urandom_range(
                  0, 11
              ) == 0) begin
            e.datav = 1;
            e.data  = {$urandom, $urandom};
          end
        end
      end
    endfunction

    function int free_sb();
      int n;
      n = 0;
      foreach (cur.sb[i]) if (!cur.sb[i].valid) n++;
      return n;
    endfunction

    // At most one commit and one release a cycle, each the oldest of its thread
    function void commit_one(int cycle);
      int t;
      int slot;
      t = $urandom_range(0, 1);
      if (in_order[t].size() == 0) t = 1 - t;
      if (in_order[t].size() == 0) return;
      slot = in_order[t][0];
      if (!complete(cur.sq[slot])) return;
      void'(in_order[t].pop_front());
      cur.sq[slot].committed = 1;
      committed_rob[t] = cur.sq[slot].rob;
      committed_slots[t].push_back(slot);
    endfunction

    function void release_one(int cycle);
      int t;
      int slot;
      if (cycle < stall_until) return;
      t = $urandom_range(0, 1);
      if (committed_slots[t].size() == 0) t = 1 - t;
      if (committed_slots[t].size() == 0 || free_sb() < 3 + released.size() * 2) return;
      slot = committed_slots[t].pop_front();
      released.push_back(slot);
      release_cycle.push_back(cycle);
    endfunction

    function int new_line(int t, bit [33:0] line, bit atomic, bit [7:0] rob);
      foreach (cur.sb[i]) begin
        if (!cur.sb[i].valid) begin
          cur.sb[i].valid = 1;
          cur.sb[i].thread = t;
          cur.sb[i].line = line;
          cur.sb[i].mask = '0;
          cur.sb[i].atomic = atomic;
          cur.sb[i].open = !atomic;
          cur.sb[i].rob = rob;
          cur.sb[i].age = ++sb_age;
          foreach (cur.sb[i].data[b]) cur.sb[i].data[b] = 8'($urandom);
          return i;
        end
      end
      $fatal(1, "bench: store buffer overflow");
      return -1;
    endfunction

    // Bytes of a released store go into the thread's youngest open entry of the line
    function void to_store_buffer(sq_store e);
      int target;
      bit [39:0] pa;
      if (e.kind == KIND_FENCE) return;
      for (int k = 0; k < e.size; k++) begin
        pa = {e.frame[e.half_of(k)], e.byte_offset(k)};
        target = -1;
        foreach (cur.sb[i])
        if (cur.sb[i].valid && cur.sb[i].thread == e.thread && cur.sb[i].line == pa[39:6] &&
              (target < 0 || cur.sb[i].age > cur.sb[target].age))
          target = i;
        if (is_atomic(e)) begin
          if (target < 0 || !cur.sb[target].atomic || cur.sb[target].rob != e.rob)
            target = new_line(e.thread, pa[39:6], 1, e.rob);
        end else if (target < 0 || !cur.sb[target].open) begin
          target = new_line(e.thread, pa[39:6], 0, e.rob);
        end
        cur.sb[target].mask[pa[5:0]] = 1'b1;
        cur.sb[target].data[pa[5:0]] = e.data[8*k+:8];
        cur.sb[target].rob = e.rob;
      end
    endfunction

    function void retire_released(int cycle);
      while (release_cycle.size() > 0 && cycle - release_cycle[0] >= 2) begin
        int slot;
        slot = released.pop_front();
        void'(release_cycle.pop_front());
        cur.sq[slot].valid = 0;
        freed_at[slot] = cycle;
        to_store_buffer(cur.sq[slot]);
      end
    endfunction

    // Entries close, then drain in line order per thread
    function void store_buffer_work();
      foreach (cur.sb[i]) begin
        bit older;
        if (!cur.sb[i].valid) continue;
        if (cur.sb[i].open && $urandom_range(0, 24) == 0) cur.sb[i].open = 0;
        if (cur.sb[i].open || $urandom_range(0, 9) != 0) continue;
        older = 0;
        foreach (cur.sb[j])
        if (j != i && cur.sb[j].valid && cur.sb[j].thread == cur.sb[i].thread &&
              cur.sb[j].line == cur.sb[i].line && cur.sb[j].age < cur.sb[i].age)
          older = 1;
        if (!older) cur.sb[i].valid = 0;
      end
    endfunction

    function void flush(int cycle, int t);
      int keep;
      if (in_order[t].size() == 0) return;
      keep = $urandom_range(0, in_order[t].size() - 1);
      while (in_order[t].size() > keep) begin
        int slot;
        slot = in_order[t].pop_back();
        cur.sq[slot].valid = 0;
        freed_at[slot] = cycle;
      end
    endfunction

    // ROB id for a load of thread t: younger than every committed store, not the id of an
    // uncommitted one
    function bit [7:0] load_rob(int t);
      bit [7:0] r;
      for (int tries = 0; tries < 8; tries++) begin
        bit clash;
        r = committed_rob[t] + 8'($urandom_range(1, int'(span(t))));
        clash = 0;
        for (int n = 0; n < in_order[t].size(); n++) if (cur.sq[in_order[t][n]].rob == r) clash = 1;
        if (!clash && r != rob_next[t]) return r;
      end
      r = rob_next[t];
      rob_next[t] += 8'd1;
      return r;
    endfunction
  endclass

  // COVERAGE
  int unsigned covered[string];

  function automatic void note(string what);
    if (covered.exists(what)) covered[what]++;
    else covered[what] = 1;
  endfunction

  covergroup outcome_cg with function sample (
      int pipe, int outcome, int reason, int size_log2, bit split
  );
    coverpoint pipe {bins pipes[] = {0, 1};}
    coverpoint outcome {bins outcomes[] = {[0 : 3]};}
    coverpoint reason {bins none = {0}; bins waits[] = {[3 : 5]};}
    coverpoint size_log2 {bins sizes[] = {[0 : 3]};}
    coverpoint split;
    outcome_x_size: cross outcome, size_log2;
    pipe_x_outcome: cross pipe, outcome;
  endgroup

  // BENCH STATE
  store_traffic traffic;
  outcome_cg    cg;
  access_t      acc_s2            [2];
  access_t      acc_s3            [2];
  image         snap_s3           [2];  // stage 2 view of the access now in stage 3
  result_t      exp_s4            [2];
  access_t      acc_s4            [2];
  access_t      half_one          [2];  // second half of a split load, due next cycle
  result_t      first_half        [2];
  int           cycle;
  int           errors;
  int           checked;
  int           in_reset;
  bit           first_after_reset;
  int           next_load;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic access_t new_load(int pipe);
    access_t a;
    bit [11:0] offset;
    int bytes;
    a.valid = 1;
    a.thread = $urandom_range(0, 1);
    a.rob = traffic.load_rob(a.thread);
    a.size_log2 = $urandom_range(0, 3);
    a.sign = $urandom_range(0, 1);
    offset = traffic.hot_offset();
    a.addr = offset[2:0];
    a.word = offset[11:3];
    a.frame = traffic.hot_frame();
    bytes = 1 << a.size_log2;
    a.mask = '0;
    for (int b = 0; b < bytes && a.addr + b < 8; b++) a.mask[a.addr+b] = 1'b1;
    a.split = a.addr + bytes > 8;
    a.half = 0;
    a.load_id = next_load++;
    a.after_reset = 0;
    half_one[pipe].valid = 0;
    if (a.split) begin
      half_one[pipe] = a;
      half_one[pipe].half = 1;
      half_one[pipe].word = a.word + 9'd1;
      half_one[pipe].mask = 8'((16'd1 << (a.addr + bytes - 8)) - 1);
      if (a.word == 9'h1ff) half_one[pipe].frame = traffic.hot_frame();
    end
    return a;
  endfunction

  // DRIVE
  // Vectors are built in locals and assigned whole, once a cycle, because Verilator dropped
  // nonblocking writes to bit slices made inside a foreach over the image.
  function automatic void drive_image();
    image im;
    logic [N-1:0] valid, thread, committed, offv, pav0, pav1, datav;
    logic [N*3-1:0] kind, lane;
    logic [N*8-1:0] rob, mask0, mask1;
    logic [N*9-1:0] word;
    logic [N*28-1:0] frame0, frame1;
    logic [N*64-1:0] data;
    logic [ N*N-1:0] younger;
    logic [B-1:0] line_valid, line_thread, line_atomic;
    logic [ B*34-1:0] line;
    logic [ B*64-1:0] line_mask;
    logic [B*512-1:0] line_data;
    logic [  B*8-1:0] line_rob;
    logic [  B*B-1:0] line_younger;
    im = traffic.cur;
    for (int i = 0; i < N; i++) begin
      sq_store e;
      e = im.sq[i];
      valid[i] = e.valid;
      thread[i] = 1'(e.thread);
      kind[3*i+:3] = 3'(e.kind);
      rob[8*i+:8] = e.rob;
      committed[i] = e.committed;
      offv[i] = e.offv;
      word[9*i+:9] = e.offset[11:3];
      lane[3*i+:3] = e.offset[2:0];
      mask0[8*i+:8] = e.mask(0);
      mask1[8*i+:8] = e.mask(1);
      pav0[i] = e.pav[0];
      pav1[i] = e.pav[1];
      frame0[28*i+:28] = e.frame[0];
      frame1[28*i+:28] = e.frame[1];
      datav[i] = e.datav;
      data[64*i+:64] = e.data;
      for (int j = 0; j < N; j++) begin
        sq_store f;
        f = im.sq[j];
        if (i != j && e.has_fields && f.has_fields && e.thread == f.thread)
          younger[i*N+j] = e.seq > f.seq;
        else if (i == j) younger[i*N+j] = 1'b0;
        else younger[i*N+j] = 1'($urandom);
      end
    end
    for (int i = 0; i < B; i++) begin
      sb_line c;
      c = im.sb[i];
      line_valid[i] = c.valid;
      line_thread[i] = 1'(c.thread);
      line[34*i+:34] = c.line;
      line_mask[64*i+:64] = c.mask;
      for (int b = 0; b < 64; b++) line_data[512*i+8*b+:8] = c.data[b];
      line_atomic[i]   = c.atomic;
      line_rob[8*i+:8] = c.rob;
      for (int j = 0; j < B; j++) begin
        if (i != j && c.valid && im.sb[j].valid && c.thread == im.sb[j].thread && c.line == im.sb[j].line)
          line_younger[i*B+j] = c.age > im.sb[j].age;
        else if (i == j) line_younger[i*B+j] = 1'b0;
        else line_younger[i*B+j] = 1'($urandom);
      end
    end
    sq_fwd_valid <= valid;
    sq_fwd_thread <= thread;
    sq_fwd_kind <= kind;
    sq_fwd_rob <= rob;
    sq_fwd_committed <= committed;
    sq_fwd_offv <= offv;
    sq_fwd_word <= word;
    sq_fwd_lane <= lane;
    sq_fwd_mask0 <= mask0;
    sq_fwd_mask1 <= mask1;
    sq_fwd_pav0 <= pav0;
    sq_fwd_pav1 <= pav1;
    sq_fwd_frame0 <= frame0;
    sq_fwd_frame1 <= frame1;
    sq_fwd_datav <= datav;
    sq_fwd_data <= data;
    sq_fwd_younger <= younger;
    sb_fwd_valid <= line_valid;
    sb_fwd_thread <= line_thread;
    sb_fwd_line <= line;
    sb_fwd_mask <= line_mask;
    sb_fwd_data <= line_data;
    sb_fwd_atomic <= line_atomic;
    sb_fwd_rob <= line_rob;
    sb_fwd_younger <= line_younger;
  endfunction

  function automatic void drive();
    logic [1:0] valid, thread;
    logic [15:0] rob, mask;
    logic [17:0] word;
    logic [55:0] frame;
    for (int p = 0; p < 2; p++) begin
      access_t a;
      a = acc_s2[p];
      valid[p] = a.valid;
      thread[p] = a.valid ? 1'(a.thread) : 1'($urandom);
      rob[8*p+:8] = a.valid ? a.rob : 8'($urandom);
      word[9*p+:9] = a.valid ? a.word : 9'($urandom);
      mask[8*p+:8] = a.valid ? a.mask : 8'($urandom);
      frame[28*p+:28] = acc_s3[p].valid ? acc_s3[p].frame : 28'($urandom);
    end
    rst_n <= (in_reset == 0);
    fwd_ld_valid_s2 <= valid;
    fwd_ld_thread_s2 <= thread;
    fwd_ld_rob_s2 <= rob;
    fwd_ld_word_s2 <= word;
    fwd_ld_mask_s2 <= mask;
    fwd_ld_frame_s3 <= frame;
    drive_image();
  endfunction

  // CHECK
  function automatic void check_pipe(int p);
    result_t e;
    access_t a;
    string   what;
    e = exp_s4[p];
    a = acc_s4[p];
    if (fwd_valid_s4[p] !== e.valid) begin
      fail($sformatf("pipe %0d: fwd_valid_s4 expected %0d seen %b", p, e.valid, fwd_valid_s4[p]));
      return;
    end
    if (!e.valid) return;
    checked++;
    what = $sformatf(
        "pipe %0d load %0d half %0d t%0d rob=%h word=%h mask=%b frame=%h",
        p,
        a.load_id,
        a.half,
        a.thread,
        a.rob,
        a.word,
        a.mask,
        a.frame
    );
    if (fwd_outcome_s4[3*p+:3] !== 3'(e.outcome) || fwd_reason_s4[3*p+:3] !== 3'(e.reason) ||
        fwd_rob_s4[8*p+:8] !== e.rob || fwd_sq_s4[IDX_W*p+:IDX_W] !== IDX_W'(e.sq_index))
      fail($sformatf(
           "%s: expected outcome %0d reason %0d sq %0d rob %h, seen outcome %0d reason %0d sq %0d rob %h",
           what,
           e.outcome,
           e.reason,
           e.sq_index,
           e.rob,
           fwd_outcome_s4[3*p+:3],
           fwd_reason_s4[3*p+:3],
           fwd_sq_s4[IDX_W*p+:IDX_W],
           fwd_rob_s4[8*p+:8]
           ));
    else if (fwd_word_s4[64*p+:64] !== e.word)
      fail($sformatf("%s: expected word %h seen %h", what, e.word, fwd_word_s4[64*p+:64]));
    else if (e.outcome == OUT_FWD_SQ && fwd_committed_s4[p] !== e.committed)
      fail($sformatf("%s: deciding store committed %0d, seen %0d", what, e.committed,
                     fwd_committed_s4[p]));
    else if (align_value[64*p+:64] !== e.data)
      fail($sformatf(
           "%s: size %0d addr %0d sign %0d expected data %h, aligned %h",
           what,
           1 << a.size_log2,
           a.addr,
           a.sign,
           e.data,
           align_value[64*p+:64]
           ));
  endfunction

  function automatic void cover_result(int p, access_t a, result_t r, image s3);
    cg.sample(p, r.outcome, r.reason, a.size_log2, a.split);
    case (r.outcome)
      OUT_FWD_SQ: begin
        note($sformatf("forward from SQ, %0d bytes", 1 << a.size_log2));
        if (r.candidates > 1) note("youngest of several stores");
        if (r.deciding_half) note("forward from half 1 of a split store");
        if (!s3.sq[r.sq_index].valid) note("store released between stages 2 and 3");
        if (a.sign && a.size_log2 < 3 && r.data[63]) note("sign-extended forward");
        if (a.split) note("split load half forwarded");
        if (r.rob > a.rob) note("ROB ids wrapped");
      end
      OUT_FWD_SB:
      note(a.split ? "split load half forwarded from store buffer" : "forward from store buffer");
      OUT_REPLAY: begin
        if (r.sb_index >= 0) note($sformatf("replay reason %0d from store buffer", r.reason));
        else note($sformatf("replay reason %0d from SQ", r.reason));
      end
      default: if (r.candidates > 0) note("older candidate not confirmed");
    endcase
    if (r.pending_ignored) note("PA-pending store ignored");
    if (r.committed_by_flag) note("committed store older than the load only by its flag");
    if (r.fence_overlap) note("fence with an address ignored");
    if (r.candidates > 0 && r.sb_index >= 0)
      note("store buffer decides after an unconfirmed SQ store");
    if (r.other_thread_overlap) note("other thread store overlapping");
    if (a.after_reset) note("access in first cycle after reset");
    if (a.split && a.half == 1) begin
      bit one_forwarded;
      one_forwarded = (r.outcome == OUT_FWD_SQ || r.outcome == OUT_FWD_SB) !=
                      (first_half[p].outcome == OUT_FWD_SQ || first_half[p].outcome == OUT_FWD_SB);
      if (one_forwarded && first_half[p].outcome != OUT_REPLAY && r.outcome != OUT_REPLAY) begin
        note("split load with one half forwarded");
        if (a.word == 0) note("page-crossing load with one half forwarded");
      end
    end
    if (a.split && a.half == 0) first_half[p] = r;
  endfunction

  // MAIN LOOP
  initial begin
    traffic = new;
    cg = new;
    cycle = 0;
    errors = 0;
    checked = 0;
    next_load = 0;
    in_reset = 3;
    for (int p = 0; p < 2; p++) begin
      acc_s2[p].valid   = 0;
      acc_s3[p].valid   = 0;
      acc_s4[p].valid   = 0;
      exp_s4[p].valid   = 0;
      half_one[p].valid = 0;
    end
    drive();
  end

  always @(posedge clk) begin
    image snap;
    bit   this_reset;
    this_reset = (rst_n !== 1'b1);

    // outputs of the cycle that ends here
    if (this_reset) begin
      if (fwd_valid_s4 !== 2'b00) fail($sformatf("fwd_valid_s4 %b in reset", fwd_valid_s4));
    end else begin
      for (int p = 0; p < 2; p++) check_pipe(p);
    end

    // advance the access pipeline through the reference
    snap = traffic.cur.copy();
    for (int p = 0; p < 2; p++) begin
      result_t r;
      r.valid = 0;
      if (acc_s3[p].valid && !this_reset) begin
        r = lookup(acc_s3[p], snap_s3[p], snap);
        cover_result(p, acc_s3[p], r, snap);
      end
      exp_s4[p]  = r;
      acc_s4[p]  = acc_s3[p];
      acc_s3[p]  = this_reset ? '{default: 0} : acc_s2[p];
      snap_s3[p] = snap;

      align_addr[3*p+:3] = acc_s4[p].addr;
      align_size[2*p+:2] = 2'(acc_s4[p].size_log2);
      align_signed[p] = acc_s4[p].sign;
    end
    if (exp_s4[0].valid && exp_s4[1].valid && exp_s4[0].outcome == OUT_FWD_SQ && exp_s4[1].outcome == OUT_FWD_SQ)
      note("both pipes forward in one cycle");

    first_after_reset = 0;
    cycle++;
    if (cycle >= CYCLES) finish();

    // reset in mid-traffic empties the queues with the rest of the LSU
    if (in_reset > 0) begin
      in_reset--;
      if (in_reset == 0) first_after_reset = 1;
    end else if ($urandom_range(0, 2999) == 0) begin
      in_reset = $urandom_range(1, 3);
      note("reset in traffic");
    end
    if (in_reset > 0 || this_reset) begin
      traffic.clear(cycle);
      for (int p = 0; p < 2; p++) half_one[p].valid = 0;
    end

    // store side events for the next cycle
    if (in_reset == 0) begin
      traffic.retire_released(cycle);
      traffic.store_buffer_work();
      traffic.progress(cycle);
      traffic.commit_one(cycle);
      traffic.release_one(cycle);
      if ($urandom_range(0, 1999) == 0) begin
        traffic.stall_until = cycle + $urandom_range(100, 400);
        note("store buffer release stalled");
      end
      for (int t = 0; t < 2; t++) if ($urandom_range(0, 2) == 0) traffic.allocate(cycle, t);
      if ($urandom_range(0, 399) == 0) begin
        traffic.flush(cycle, $urandom_range(0, 1));
        note("flush");
      end
      if (cycle % 5000 == 0) traffic.density = $urandom_range(1, traffic.lines.size());
    end

    // loads for the next cycle
    for (int p = 0; p < 2; p++) begin
      acc_s2[p].valid = 0;
      if (in_reset != 0) continue;
      if (half_one[p].valid) begin
        acc_s2[p] = half_one[p];
        half_one[p].valid = 0;
      end else if (first_after_reset || $urandom_range(0, 9) < 8) begin
        acc_s2[p] = new_load(p);
      end
      acc_s2[p].after_reset = first_after_reset;
    end
    drive();
  end

  // END OF TEST
  function automatic void finish();
    string required[$];
    required = '{
        "forward from SQ, 1 bytes",
        "forward from SQ, 2 bytes",
        "forward from SQ, 4 bytes",
        "forward from SQ, 8 bytes",
        "youngest of several stores",
        "forward from half 1 of a split store",
        "store released between stages 2 and 3",
        "sign-extended forward",
        "split load half forwarded",
        "forward from store buffer",
        "replay reason 3 from SQ",
        "replay reason 4 from SQ",
        "replay reason 5 from SQ",
        "replay reason 4 from store buffer",
        "replay reason 5 from store buffer",
        "PA-pending store ignored",
        "other thread store overlapping",
        "access in first cycle after reset",
        "split load with one half forwarded",
        "page-crossing load with one half forwarded",
        "both pipes forward in one cycle",
        "reset in traffic",
        "flush",
        "ROB ids wrapped",
        "older candidate not confirmed",
        "fence with an address ignored",
        "store buffer decides after an unconfirmed SQ store",
        "committed store older than the load only by its flag",
        "store buffer release stalled"
    };
    foreach (covered[k]) $display("cover %s: %0d", k, covered[k]);
    foreach (required[i])
    if (!covered.exists(required[i])) fail($sformatf("cover point never reached: %s", required[i]));
    $display("accesses checked %0d, outcome coverage %0.1f%%", checked, cg.get_coverage());
    if (checked == 0) fail("no access checked");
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
