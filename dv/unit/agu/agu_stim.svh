// CORE MODEL
typedef struct {
  bit valid;
  int thread;
  int lq;
  logic [7:0] rob;
  logic [63:0] va;
  int size;
  bit sign;
} pend_ld_t;

typedef struct {
  bit valid;
  int thread;
  int sq;
  logic [7:0] rob;
  logic [63:0] va;
  int size;
} pend_st_t;

pend_ld_t pend[2];
pend_st_t pend_st;
pend_ld_t directed_ld[2][$];
pend_st_t directed_st[$];  // the sq field carries the kind until allocation
int lq_next[2];
int sq_next[2];
logic [35:0] vpn_pool[2][4];

bit issue_on = 0;
int issue_pct = 70;
int thread_mode = 2;  // 0 or 1 for one thread, 2 for both
bit store_on = 0;
int store_pct = 40;
bit atomics_on = 0;
bit kill_on = 0;
int kill_pct = 3;
bit quota_random = 0;
bit noncanonical_on = 0;
logic [1:0] kill_plan_valid = 2'b00;
logic [15:0] kill_plan_rob;

function automatic logic [63:0] random_va(int thread, int size);
  logic [35:0] vpn;
  logic [11:0] offset;
  int pick;
  vpn  = vpn_pool[thread][$urandom_range(0, 3)];
  pick = $urandom_range(0, 9);
  if (pick < 3) offset = 12'hff8 + 12'($urandom_range(0, 7));
  else if (pick < 9) offset = 12'($urandom_range(0, 63));
  else offset = 12'($urandom());
  if (noncanonical_on && $urandom_range(0, 19) == 0) return {16'h8000, vpn, offset};
  return {16'h0000, vpn, offset};
endfunction

function automatic pend_ld_t new_load(int thread, logic [63:0] va, int size, bit sign);
  pend_ld_t load;
  int lq;
  lq = thread * LQ_PER_THREAD + lq_next[thread];
  lq_next[thread] = (lq_next[thread] + 1) % LQ_PER_THREAD;
  tb_lq_rob[lq] = next_rob[thread];
  tb_lq_epoch[lq] = !tb_lq_epoch[lq];
  load = '{1'b1, thread, lq, next_rob[thread], va, size, sign};
  next_rob[thread] = next_rob[thread] + 1;
  return load;
endfunction

// An SQ entry stays taken from its allocation to its store complete or
// its discard, and none is handed out while all of the thread's are taken.
function automatic pend_st_t new_store(int thread, logic [63:0] va, int size, int kind);
  pend_st_t store;
  int sq;
  store.valid = 0;
  for (int i = 0; i < SQ_PER_THREAD && sq_busy[thread*SQ_PER_THREAD+sq_next[thread]]; i++)
  sq_next[thread] = (sq_next[thread] + 1) % SQ_PER_THREAD;
  if (sq_busy[thread*SQ_PER_THREAD+sq_next[thread]]) return store;
  sq = thread * SQ_PER_THREAD + sq_next[thread];
  sq_next[thread] = (sq_next[thread] + 1) % SQ_PER_THREAD;
  sq_busy[sq] = 1;
  tb_sq_rob[sq] = next_rob[thread];
  tb_sq_kind[sq] = kind;
  store = '{1'b1, thread, sq, next_rob[thread], va, size};
  next_rob[thread] = next_rob[thread] + 1;
  return store;
endfunction

function automatic int pick_thread();
  return thread_mode == 2 ? $urandom_range(0, 1) : thread_mode;
endfunction

function automatic void core_accepted(int pipe);
  pend[pipe].valid = 0;
endfunction

function automatic void store_accepted();
  pend_st.valid = 0;
endfunction

// A discarded op is never issued again, and new ops reuse its ROB ids.
function automatic void core_killed(int thread, logic [7:0] from);
  for (int pipe = 0; pipe < 2; pipe++) begin
    if (pend[pipe].valid && pend[pipe].thread == thread && in_range(pend[pipe].rob, from))
      pend[pipe].valid = 0;
    for (int i = directed_ld[pipe].size() - 1; i >= 0; i--)
    if (directed_ld[pipe][i].thread == thread && in_range(directed_ld[pipe][i].rob, from))
      directed_ld[pipe].delete(i);
  end
  if (pend_st.valid && pend_st.thread == thread && in_range(pend_st.rob, from)) pend_st.valid = 0;
  for (int sq = thread * SQ_PER_THREAD; sq < (thread + 1) * SQ_PER_THREAD; sq++)
  if (in_range(tb_sq_rob[sq], from)) sq_busy[sq] = 0;
  next_rob[thread] = from;
endfunction

// DRIVERS
always @(negedge clk) begin
  for (int pipe = 0; pipe < 2; pipe++) begin
    bit drop;
    if (!pend[pipe].valid && directed_ld[pipe].size() > 0) begin
      pend_ld_t spec;
      spec = directed_ld[pipe].pop_front();
      pend[pipe] = new_load(spec.thread, spec.va, spec.size, spec.sign);
    end else if (!pend[pipe].valid && issue_on && $urandom_range(0, 99) < issue_pct) begin
      int thread;
      int size;
      thread = pick_thread();
      size = $urandom_range(0, 3);
      pend[pipe] = new_load(thread, random_va(thread, size), size, $urandom_range(0, 1));
    end
    drop = issue_on && directed_ld[pipe].size() == 0 && $urandom_range(0, 9) == 0;
    ld_valid[pipe] = pend[pipe].valid && !drop;
    ld_thread[pipe] = 1'(pend[pipe].thread);
    ld_lq[pipe*IW+:IW] = IW'(pend[pipe].lq);
    ld_offset[pipe*12+:12] = 12'($urandom());
    ld_base[pipe*64+:64] = pend[pipe].va - {{52{ld_offset[pipe*12+11]}}, ld_offset[pipe*12+:12]};
    ld_size[pipe*2+:2] = 2'(pend[pipe].size);
    ld_signed[pipe] = pend[pipe].sign;
  end

  if (!pend_st.valid && directed_st.size() > 0) begin
    pend_st_t spec;
    spec = directed_st[0];
    pend_st = new_store(spec.thread, spec.va, spec.size, spec.sq);
    if (pend_st.valid) void'(directed_st.pop_front());
  end else if (!pend_st.valid && store_on && $urandom_range(0, 99) < store_pct) begin
    int thread;
    int kind;
    int size;
    thread = pick_thread();
    kind   = KIND_STORE;
    size   = $urandom_range(0, 3);
    if (atomics_on && $urandom_range(0, 5) == 0) begin
      int pick;
      pick = $urandom_range(0, 2);
      kind = pick == 0 ? KIND_LR : (pick == 1 ? KIND_SC : KIND_AMO);
      size = $urandom_range(2, 3);
    end
    pend_st = new_store(thread, random_va(thread, size), size, kind);
  end
  if (pend_st.valid) sq_busy[pend_st.sq] = 1;
  sta_valid = pend_st.valid;
  sta_thread = 1'(pend_st.thread);
  sta_sq = JW'(pend_st.sq);
  sta_offset = 12'($urandom());
  sta_base = pend_st.va - {{52{sta_offset[11]}}, sta_offset};
  sta_size = 2'(pend_st.size);

  std_valid = $urandom_range(0, 1);
  std_thread = 1'($urandom_range(0, 1));
  sq_std_ready = 2'($urandom());

  kill_valid = kill_plan_valid;
  kill_rob = kill_plan_rob;
  kill_plan_valid = 2'b00;
  if (kill_on && $urandom_range(0, 99) < kill_pct) begin
    int thread;
    thread = $urandom_range(0, 1);
    kill_valid[thread] = 1'b1;
    kill_rob[thread*8+:8] = next_rob[thread] - 8'($urandom_range(0, 12));
    if ($urandom_range(0, 3) == 0) begin
      kill_valid[1-thread] = 1'b1;
      kill_rob[(1-thread)*8+:8] = next_rob[1-thread] - 8'($urandom_range(0, 12));
    end
  end

  if (quota_random) dc_mshr_count = {4'($urandom_range(0, 7)), 4'($urandom_range(0, 7))};
end

// PHASE HELPERS
// Returns just after an edge, so that what the caller changes next does
// not race with the edge.
task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
  #1;
endtask

task automatic quiesce();
  issue_on = 0;
  store_on = 0;
  kill_on  = 0;
  wait_cycles(2);
  while (pend[0].valid || pend[1].valid || pend_st.valid) @(posedge clk);
  rei_hold = 1;
  wait_cycles(10);
endtask

task automatic resume();
  rei_hold = 0;
endtask

// Tables over the pages and doublewords that the generator uses
task automatic random_tables(int level);
  clear_tables();
  for (int thread = 0; thread < 2; thread++)
    for (int k = 0; k < 4; k++)
      for (int next = 0; next < 2; next++) begin
        logic [35:0] vpn;
        logic [27:0] frame;
        vpn   = vpn_pool[thread][k] + 36'(next);
        frame = frame_of(thread, vpn);
        if ($urandom_range(0, 99) < 4 * level) page_tab[{1'(thread), vpn}] = PAGE_MISS;
        else if ($urandom_range(0, 99) < 2 * level) page_tab[{1'(thread), vpn}] = PAGE_FAULT;
        else if ($urandom_range(0, 99) < 2 * level) page_tab[{1'(thread), vpn}] = PAGE_ACCESS;
        page_end[{1'(thread), vpn}] = cycle + $urandom_range(20, 400);
        for (int word = 0; word < 512; word++) begin
          logic [36:0] paword;
          if (word >= 8 && word < 504) continue;
          paword = {frame, 9'(word)};
          if ($urandom_range(0, 99) < 3 * level) begin
            probe_tab[{1'(thread), paword[36:3]}] = $urandom_range(0, LK_PROBE_QUEUE - 1);
            probe_end[{1'(thread), paword[36:3]}] = cycle + $urandom_range(10, 300);
          end
          if ($urandom_range(0, 99) < 10 * level) begin
            fwd_entry_t entry;
            int pick;
            pick = $urandom_range(0, 9);
            entry.kind = pick < 4 ? FWD_SQ : (pick < 7 ? FWD_SB : FWD_WAIT);
            entry.reason = $urandom_range(0, 1) ? RPL_STDATA : RPL_ATOMIC;
            entry.sq = $urandom_range(0, SQ_ENTRIES - 1);
            entry.rob = 8'($urandom());
            entry.mask = $urandom_range(0, 2) == 0 ? 8'($urandom()) : 8'hff;
            entry.data = {$urandom(), $urandom()};
            if (entry.mask == 0) entry.mask = 8'h0f;
            entry.committed = entry.kind == FWD_SQ && $urandom_range(0, 2) == 0;
            fwd_tab[{1'(thread), paword}] = entry;
            fwd_end[{1'(thread), paword}] = cycle + $urandom_range(10, 600);
          end
          if ($urandom_range(0, 99) < 6 * level) begin
            int pick;
            pick = $urandom_range(0, 2);
            dc_tab[paword] = pick == 0 ? RPL_BANK : (pick == 1 ? RPL_MSHR : RPL_MISS);
            dc_end[paword] = cycle + $urandom_range(5, 300);
          end
        end
      end
endtask

task automatic random_phase(int cycles);
  resume();
  issue_on = 1;
  wait_cycles(cycles);
  quiesce();
endtask

// Check that a ready has a given value in the current cycle
task automatic expect_ready(logic [3:0] mask, logic [3:0] value, string what);
  #1;
  if ((ld_ready & mask) !== value) fail($sformatf("%s: ld_ready %b", what, ld_ready));
endtask

// DIRECTED SEQUENCES
task automatic sweep_sizes();
  int pipe;
  pipe = 0;
  for (int size = 0; size < 4; size++)
    for (int addr = 0; addr < 8; addr++)
      for (int sign = 0; sign < 2; sign++)
        for (int crossing = 0; crossing < 2; crossing++) begin
          int thread;
          logic [63:0] va;
          thread = (addr + sign) % 2;
          va = {16'h0, vpn_pool[thread][size], crossing ? 12'hff8 : 12'h100} + 64'(addr);
          directed_ld[pipe].push_back('{1'b1, thread, 0, 8'h00, va, size, sign});
          pipe = 1 - pipe;
        end
  while (directed_ld[0].size() > 0 || directed_ld[1].size() > 0 || pend[0].valid || pend[1].valid)
    @(posedge clk);
  wait_cycles(8);
endtask

task automatic arbitration_checks();
  pend_ld_t load;
  rq_t replay;

  quiesce();
  resume();
  replay.thread = 1;
  replay.lq = LQ_PER_THREAD + 1;
  replay.epoch = 1'b0;
  replay.va = {vpn_pool[1][0], 12'h080};
  replay.size = 3;
  replay.sign = 1'b0;
  replay.split = 1'b0;
  replay.wake = 0;

  // A replay offered with a core load takes the slot after its transfer,
  // and the core ready of that pipe is low there.
  @(posedge clk);
  #1;
  replay.rob = next_rob[1];
  next_rob[1] = next_rob[1] + 1;
  rreg[0] = replay;
  rreg_valid[0] = 1;
  pend[0] = new_load(0, {16'h0, vpn_pool[0][0], 12'h040}, 3, 0);
  @(posedge clk);
  #1;
  if (ld_ready[1:0] !== 2'b00) fail("core ready of pipe 0 high in the slot of a replay");
  wait_cycles(6);

  // A split takes the next slot before the replay, which comes after it.
  @(posedge clk);
  #1;
  replay.rob = next_rob[1];
  next_rob[1] = next_rob[1] + 1;
  rreg[0] = replay;
  rreg_valid[0] = 1;
  pend[0] = new_load(0, {16'h0, vpn_pool[0][1], 12'h044}, 3, 1);
  @(negedge clk);
  #1;
  if (agu_rei_ready[0] !== 1'b0) fail("agu_rei_ready high while a lower half is in stage 1");
  @(posedge clk);
  #1;
  if (ld_ready[1:0] !== 2'b00) fail("core ready high in the slot of an upper half");
  if (agu_rei_ready[0] !== 1'b1) fail("agu_rei_ready low while an upper half is in stage 1");
  @(posedge clk);
  #1;
  if (ld_ready[1:0] !== 2'b00) fail("core ready high in the slot of the replay after a split");
  wait_cycles(6);

  // With a replay on pipe 0 the LQ re-issue goes to pipe 1.
  @(posedge clk);
  #1;
  replay.rob = next_rob[1];
  next_rob[1] = next_rob[1] + 1;
  rreg[0] = replay;
  rreg_valid[0] = 1;
  lqr = '{0, next_rob[0], 3, 1'b0, {vpn_pool[0][2], 12'h010}, 2, 1'b1, 1'b0, 0};
  next_rob[0] = next_rob[0] + 1;
  lqr_valid = 1;
  @(posedge clk);
  #1;
  if (ld_ready !== 4'b0000) fail("core ready high while both re-issues own the slots");
  wait_cycles(6);
  quiesce();
endtask

task automatic kill_checks();
  for (int thread = 0; thread < 2; thread++)
    for (int delay = 0; delay < 5; delay++)
      for (int split = 0; split < 2; split++) begin
        quiesce();
        resume();
        @(posedge clk);
        #1;
        pend[0] = new_load(thread, {16'h0, vpn_pool[thread][0], split ? 12'h0fc : 12'h0f8}, 3, 0);
        pend[1] = new_load(1 - thread, {16'h0, vpn_pool[1-thread][0], 12'h100}, 3, 0);
        kill_plan_rob[thread*8+:8] = pend[0].rob;
        // The kill is driven from the negedge delay cycles after the loads.
        repeat (delay) @(posedge clk);
        #1;
        kill_plan_valid[thread] = 1'b1;
        wait_cycles(8);
      end
  quiesce();
endtask

task automatic store_checks();
  // Sizes and alignments, page crossings, atomics and their misalignment
  for (int size = 0; size < 4; size++)
    for (int addr = 0; addr < 8; addr++)
      for (int crossing = 0; crossing < 2; crossing++)
        directed_st.push_back(
            '{1'b1, addr % 2, KIND_STORE, 8'h00,
            {16'h0, vpn_pool[addr%2][1], crossing ? 12'hff8 : 12'h200} + 64'(addr), size});
  for (int kind = KIND_LR; kind <= KIND_AMO; kind++)
    for (int size = 2; size < 4; size++)
      for (int addr = 0; addr < 8; addr++)
        directed_st.push_back('{1'b1, 0, kind, 8'h00, {16'h0, vpn_pool[0][2], 12'h300} + 64'(addr),
                              size});
  resume();
  while (directed_st.size() > 0 || pend_st.valid) @(posedge clk);
  wait_cycles(8);
endtask

// Every pair of TLB outcomes on the two halves of a page-crossing load
// and store. Misses end after a while, as a walk would.
task automatic half_pair_checks();
  int kinds[4] = '{0, PAGE_MISS, PAGE_FAULT, PAGE_ACCESS};
  quiesce();
  clear_tables();
  for (int lower = 0; lower < 4; lower++)
    for (int upper = 0; upper < 4; upper++) begin
      logic [35:0] vpn;
      vpn = 36'h0_0050_0000 + 36'((lower * 4 + upper) * 2);
      if (kinds[lower] != 0) begin
        page_tab[{1'b0, vpn}] = kinds[lower];
        page_end[{1'b0, vpn}] = cycle + 200;
      end
      if (kinds[upper] != 0) begin
        page_tab[{1'b0, vpn+36'd1}] = kinds[upper];
        page_end[{1'b0, vpn+36'd1}] = cycle + 200;
      end
      directed_ld[(lower+upper)%2].push_back('{1'b1, 0, 0, 8'h00, {16'h0, vpn, 12'hffa}, 2, 1'b1});
      directed_st.push_back('{1'b1, 0, KIND_STORE, 8'h00, {16'h0, vpn, 12'hffc}, 3});
    end
  resume();
  while (directed_ld[0].size() > 0 || directed_ld[1].size() > 0 || directed_st.size() > 0 ||
           pend[0].valid || pend[1].valid || pend_st.valid)
    @(posedge clk);
  wait_cycles(300);
  quiesce();
  clear_tables();
endtask

// A re-issue offered in the cycle of a kill of its range is not taken
// into stage 1.
task automatic reissue_kill_checks();
  rq_t replay;
  for (int source = 0; source < 3; source++) begin
    quiesce();
    resume();
    @(posedge clk);
    #1;
    replay.thread = 1;
    replay.rob = next_rob[1];
    replay.lq = LQ_PER_THREAD + 2;
    replay.epoch = 1'b1;
    replay.va = {vpn_pool[1][1], 12'hffc};
    replay.size = 3;
    replay.sign = 1'b0;
    replay.split = 1'b1;
    replay.wake = 0;
    if (source == 0) begin
      rreg[1] = replay;
      rreg_valid[1] = 1;
    end else if (source == 1) begin
      lqr = replay;
      lqr_valid = 1;
    end else begin
      pend_st_t store;
      store = new_store(1, {16'h0, vpn_pool[1][1], 12'hffc}, 3, KIND_STORE);
      sqr = '{-1, 1, store.sq, store.va, 3};
      sqr_valid = 1;
      replay.rob = store.rob;
    end
    next_rob[1] = next_rob[1] + 1;
    kill_plan_valid[1] = 1'b1;
    kill_plan_rob[15:8] = replay.rob;
    wait_cycles(10);
  end
  quiesce();
endtask

task automatic reset_in_traffic();
  resume();
  issue_on = 1;
  store_on = 1;
  wait_cycles($urandom_range(20, 60));
  @(negedge clk);
  rst_n = 0;
  wait_cycles(2);
  @(negedge clk);
  rst_n = 1;
  // The first edge loads the readies, and the cycle after it is the first
  // in which a transfer can happen.
  @(posedge clk);
  #1;
  if (ld_ready !== 4'b1111 || sta_ready !== 2'b11)
    fail($sformatf("readies %b %b in the first cycle after reset", ld_ready, sta_ready));
  wait_cycles(40);
  quiesce();
endtask

// MSHR QUOTA WITH L1 HITS
// With the sibling active and no MSHR held, a thread whose loads all hit
// the L1 must take two loads in almost every cycle, because its stage 3
// hits leave the quota count. The 240 loads may take at most 124 cycles
// from the first transfer, where counting every stage 3 load would need
// 160.
task automatic quota_hit_rate_check();
  longint first;
  longint last;
  int taken;
  logic [35:0] vpn;
  quiesce();
  clear_tables();
  thr_active = 2'b11;
  dc_mshr_count = 8'h00;
  resume();
  vpn = vpn_pool[0][1];
  for (int i = 0; i < 120; i++)
    for (int pipe = 0; pipe < 2; pipe++)
      directed_ld[pipe].push_back('{1'b1, 0, 0, 8'h00, {16'h0, vpn, 12'((i * 2 + pipe) * 8)}, 3, 1'b0});
  first = -1;
  last  = -1;
  taken = 0;
  while (directed_ld[0].size() > 0 || directed_ld[1].size() > 0 || pend[0].valid || pend[1].valid) begin
    @(negedge clk);
    #1;
    for (int pipe = 0; pipe < 2; pipe++)
      if (ld_valid[pipe] && ld_ready[pipe*2+ld_thread[pipe]]) begin
        taken++;
        if (first < 0) first = cycle;
        last = cycle;
      end
  end
  if (taken != 240 || last - first + 1 > 124)
    fail($sformatf("quota with hits: %0d loads in %0d cycles", taken, last - first + 1));
  $display("quota with hits: %0d loads in %0d cycles", taken, last - first + 1);
  wait_cycles(8);
endtask

task automatic drain();
  clear_tables();
  resume();
  for (int i = 0; i < 4000; i++) begin
    if (rq.size() == 0 && parked.size() == 0 && sq_wait.size() == 0 && !rreg_valid[0] &&
          !rreg_valid[1] && !lqr_valid && !sqr_valid && pending_events() == 0)
      break;
    @(posedge clk);
  end
  if (pending_events() != 0 || rq.size() != 0 || parked.size() != 0 || sq_wait.size() != 0)
    fail($sformatf(
         "%0d expected events and %0d queued re-issues left after the drain",
         pending_events(),
         rq.size() + parked.size() + sq_wait.size()
         ));
endtask

// TEST
initial begin
  for (int thread = 0; thread < 2; thread++) begin
    next_rob[thread] = 8'h10 * thread;
    lq_next[thread]  = 0;
    sq_next[thread]  = 0;
    for (int k = 0; k < 4; k++) vpn_pool[thread][k] = 36'h0_0040_0000 + 36'(thread * 'h100 + k * 3);
  end
  for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
    tb_lq_rob[entry]   = 0;
    tb_lq_epoch[entry] = 0;
  end
  for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
    sq_busy[entry] = 0;
    tb_sq_rob[entry] = 0;
    tb_sq_kind[entry] = KIND_STORE;
  end
  pend[0].valid = 0;
  pend[1].valid = 0;
  pend_st.valid = 0;
  rreg_valid[0] = 0;
  rreg_valid[1] = 0;
  lqr_valid = 0;
  sqr_valid = 0;
  thr_active = 2'b11;
  dc_mshr_count = 8'h00;
  rpl_credit = 10'd0;
  kill_valid = 2'b00;
  kill_rob = 16'h0;
  clear_tables();

  // Reset, with a load on each pipe waiting for the first cycle after it
  #1 rst_n = 0;
  pend[0] = new_load(0, {16'h0, vpn_pool[0][0], 12'h008}, 2, 1);
  pend[1] = new_load(1, {16'h0, vpn_pool[1][0], 12'hffc}, 3, 0);
  wait_cycles(3);
  @(negedge clk);
  rst_n = 1;
  @(posedge clk);
  #1;
  if (ld_ready !== 4'b1111 || sta_ready !== 2'b11)
    fail("readies not high in the first cycle after reset");
  wait_cycles(8);

  $display("phase: sizes and alignments");
  sweep_sizes();

  $display("phase: arbitration");
  arbitration_checks();

  $display("phase: kills per stage");
  kill_checks();

  $display("phase: stores");
  store_checks();
  quiesce();

  $display("phase: half pairs and re-issue kills");
  half_pair_checks();
  reissue_kill_checks();

  $display("phase: random with replays");
  park_enable = 1;
  random_tables(1);
  random_phase(RANDOM_CYCLES);

  $display("phase: random with kills");
  random_tables(2);
  kill_on = 1;
  resume();
  issue_on = 1;
  store_on = 1;
  atomics_on = 1;
  kill_on = 1;
  wait_cycles(RANDOM_CYCLES);
  quiesce();

  $display("phase: credit pressure");
  credit_force = 1;
  credit_max   = 3;
  random_tables(1);
  resume();
  issue_on = 1;
  store_on = 1;
  kill_on  = 1;
  wait_cycles(RANDOM_CYCLES / 2);
  quiesce();
  credit_force = -1;

  $display("phase: MSHR quota");
  random_tables(3);
  quota_random = 1;
  thr_active   = 2'b11;
  resume();
  issue_on = 1;
  wait_cycles(RANDOM_CYCLES / 2);
  quiesce();
  thr_active = 2'b01;
  resume();
  issue_on = 1;
  wait_cycles(RANDOM_CYCLES / 4);
  quiesce();
  quota_random = 0;
  dc_mshr_count = 8'h00;
  thr_active = 2'b11;

  $display("phase: MSHR quota with L1 hits");
  quota_hit_rate_check();

  $display("phase: faults and non-canonical addresses");
  noncanonical_on = 1;
  random_tables(3);
  resume();
  issue_on = 1;
  store_on = 1;
  wait_cycles(RANDOM_CYCLES / 2);
  quiesce();
  noncanonical_on = 0;

  $display("phase: reset in traffic");
  random_tables(1);
  for (int i = 0; i < 3; i++) reset_in_traffic();

  $display("phase: drain");
  quiesce();
  drain();

  $display("outcomes hit %0d sq %0d sb %0d replay %0d except %0d, splits %0d (page %0d)",
           seen_outcome[0], seen_outcome[1], seen_outcome[2], seen_outcome[3], seen_outcome[4],
           seen_split, seen_cross_page);
  $display("reasons %0d %0d %0d %0d %0d %0d %0d %0d", seen_reason[0], seen_reason[1],
           seen_reason[2], seen_reason[3], seen_reason[4], seen_reason[5], seen_reason[6],
           seen_reason[7]);
  $display(
      "kills by stage %0d %0d %0d %0d %0d, re-issues rpl %0d lq %0d sq %0d, store exceptions %0d, held issues %0d",
      seen_kill_stage[0], seen_kill_stage[1], seen_kill_stage[2], seen_kill_stage[3],
      seen_kill_stage[4], seen_rpl_take, seen_lq_take, seen_sq_rei, seen_stc_except,
      seen_ready_held);
  if (errors == 0) $display("TEST PASSED");
  else $fatal(1, "%0d mismatches", errors);
  $finish;
end
