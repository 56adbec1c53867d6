// ACCESSES IN FLIGHT
typedef struct {
  int thread;
  logic [7:0] rob;
  bit store;
  longint s1;
  bit split;
  int pipe;
  longint kill_at;
} acc_t;

typedef struct {
  int id;
  load_t load;
  int thread;
  logic [7:0] rob;
  int lq;
  bit epoch;
  logic [63:0] va;
  int size;
  bit sign;
  bit split;
} wb_exp_t;

typedef struct {
  int id;
  int lq;
  bit epoch;
  int half;
  logic [36:0] word;
  logic [7:0] mask;
  logic [47:0] va;
  int size;
  bit sign;
  bit split;
} s2_exp_t;

typedef struct {
  int id;
  int thread;
  int lq;
  bit epoch;
  int half;
  logic [33:0] line;
} flt_exp_t;

typedef struct {
  int id;
  int lq;
  bit epoch;
  int half;
  bit exec;
  bit fwd_sq;
  logic [7:0] fwd_rob;
  bit fwd_sb;
  bit hit;
} s4_exp_t;

typedef struct {
  int id;
  int sq;
  logic [47:0] va;
  int size;
} sta1_exp_t;

typedef struct {
  int id;
  int sq;
  int half;
  bit miss;
  bit fault;
  logic [27:0] frame;
} sta2_exp_t;

typedef struct {
  int id;
  int thread;
  logic [7:0] rob;
  int sq;
  int half;
  logic [36:0] word;
  logic [7:0] mask;
} probe_exp_t;

typedef struct {
  int id;
  int thread;
  int sq;
  logic [7:0] rob;
  bit except;
  int cause;
  logic [63:0] tval;
} stc_exp_t;

typedef struct {
  int id;
  int thread;
  int sq;
  logic [63:0] va;
  int size;
} sq_wait_t;

typedef struct {
  int thread;
  logic [7:0] rob;
  int lq;
  bit epoch;
  logic [47:0] va;
  int size;
  bit sign;
  bit split;
  longint wake;
} rq_t;

longint cycle = 0;
int errors = 0;
int next_id = 0;
acc_t accs[int];
int acc_order[$];
wb_exp_t exp_wb[longint];  // key cycle * 4 + pipe
s2_exp_t exp_s2[longint];
flt_exp_t exp_flt[longint];
s4_exp_t exp_s4[longint];
sta1_exp_t exp_sta1[longint];  // key cycle
sta2_exp_t exp_sta2[longint];
probe_exp_t exp_probe[longint];
stc_exp_t exp_stc[longint];
sq_wait_t exp_rewalk[longint];
int exp_lookup[longint];  // key cycle * 4 + TLB port, holds the access

// Counters for the coverage summary
int seen_outcome[5];
int seen_reason[8];
int seen_split;
int seen_cross_page;
int seen_kill_stage[5];
int seen_rpl_take;
int seen_lq_take;
int seen_sq_rei;
int seen_stc_except;
int seen_ready_held;

// REPLAY, LQ AND SQ RE-ISSUE MODELS
rq_t rq[$];
rq_t parked[$];
sq_wait_t sq_wait[$];
bit rreg_valid[2];
rq_t rreg[2];
bit lqr_valid;
rq_t lqr;
bit sqr_valid;
sq_wait_t sqr;
bit rei_hold = 1'b0;  // no re-issue is offered while set
bit park_enable = 1'b0;
int credit_force = -1;  // below zero the credits follow the queue model
int credit_max = 3;

// CORE-SIDE STATE
logic [7:0] tb_lq_rob[LQ_ENTRIES];
bit tb_lq_epoch[LQ_ENTRIES];
int tb_sq_kind[SQ_ENTRIES];
bit sq_busy[SQ_ENTRIES];
logic [7:0] tb_sq_rob[SQ_ENTRIES];
logic [7:0] next_rob[2];

// READY REFERENCE
logic [3:0] exp_ld_ready;
logic [1:0] exp_sta_ready;
bit ready_known = 1'b0;
bit prev_reset = 1'b1;

function automatic bit in_range(logic [7:0] rob, logic [7:0] from);
  logic [7:0] distance;
  distance = rob - from;
  return !distance[7];
endfunction

function automatic void fail(string what);
  errors++;
  $error("cycle %0d: %s", cycle, what);
  if (errors > 20) $fatal(1, "too many mismatches");
endfunction

// EXPECTATIONS OF ONE LOAD PASS
function automatic void add_load(int pipe, longint s1, int thread, logic [7:0] rob, int lq,
                                 bit epoch, logic [63:0] va, int size, bit sign);
  half_t lower;
  half_t upper;
  bit split;
  logic [15:0] wmask;
  wb_exp_t wb;
  int id;
  split = crosses(va, size);
  wmask = window_mask(va, size);
  lower = eval_half(thread, va, wmask[7:0], s1 + 1);
  upper = split ? eval_half(thread, upper_va(va), wmask[15:8], s1 + 2) : '{default: 0};
  id = next_id++;
  accs[id] = '{thread, rob, 1'b0, s1, split, pipe, -1};
  acc_order.push_back(id);
  if (split) seen_split++;
  if (split && va[11:3] == 9'h1ff) seen_cross_page++;

  for (int half = 0; half <= int'(split); half++) begin
    half_t  h;
    longint base;
    h = half ? upper : lower;
    base = s1 + half;
    exp_lookup[(base+1)*4+pipe] = id;
    if (h.hit) begin
      exp_s2[(base+1)*4+pipe] = '{
          id,
          lq,
          epoch,
          half,
          h.pa[39:3],
          half ? wmask[15:8] : wmask[7:0],
          va[47:0],
          size,
          sign,
          split
      };
      exp_flt[(base+2)*4+pipe] = '{id, thread, lq, epoch, half, h.pa[39:6]};
    end
    // an upper half is executed only when the lower half took its data too
    exp_s4[(base+3)*4+pipe] = '{
        id,
        lq,
        epoch,
        half,
        !h.except && !h.replay && !(half && (lower.except || lower.replay)),
        h.fwd_sq && !h.fwd_committed && !h.replay && !h.except &&
            !(half && (lower.except || lower.replay)),
        h.fwd_rob,
        (h.fwd_sb || h.fwd_committed) && !h.replay && !h.except &&
            !(half && (lower.except || lower.replay)),
        h.hit
    };
  end

  wb.id = id;
  wb.load = combine(split, va, size, sign, lower, upper);
  wb.thread = thread;
  wb.rob = rob;
  wb.lq = lq;
  wb.epoch = epoch;
  wb.va = va;
  wb.size = size;
  wb.sign = sign;
  wb.split = split;
  exp_wb[(s1+3+split)*4+pipe] = wb;
endfunction

// EXPECTATIONS OF ONE STORE PASS
function automatic void add_store(longint s1, int thread, int sq, logic [63:0] va, int size);
  int kind;
  bit plain;
  bit lr;
  bit split;
  bit misaligned;
  logic [15:0] wmask;
  xlat_t lx;
  xlat_t ux;
  bit lower_miss;
  bit lower_fault;
  int lower_cause;
  int id;
  longint done;
  stc_exp_t stc;
  kind = tb_sq_kind[sq];
  plain = kind == KIND_STORE;
  lr = kind == KIND_LR;
  split = plain && crosses(va, size);
  misaligned = !plain && (int'(va[2:0]) & ((1 << size) - 1)) != 0;
  wmask = window_mask(va, size);
  id = next_id++;
  accs[id] = '{thread, tb_sq_rob[sq], 1'b1, s1, split, 0, -1};
  acc_order.push_back(id);

  exp_sta1[s1] = '{id, sq, va[47:0], size};
  if (!misaligned) exp_lookup[(s1+1)*4+2] = id;
  lx = tlb_eval(thread, va, !lr, s1 + 1);
  lower_miss = !misaligned && lx.kind == 1;
  lower_fault = misaligned || lx.kind == 2;
  lower_cause = misaligned ? (lr ? 4 : 6) : lx.cause;
  exp_sta2[s1+1] = '{id, sq, 0, lower_miss, lower_fault, lx.pa[39:12]};
  if (!lower_miss && !lower_fault && !lr)
    exp_probe[s1+2] = '{id, thread, tb_sq_rob[sq], sq, 0, lx.pa[39:3], wmask[7:0]};

  stc  = '{id, thread, sq, tb_sq_rob[sq], 1'b0, 0, 64'h0};
  done = s1 + 4 + split;
  if (split) begin
    ux = tlb_eval(thread, upper_va(va), 1'b1, s1 + 2);
    if (!lower_fault) begin
      exp_lookup[(s1+2)*4+2] = id;
      exp_sta2[s1+2] = '{
          id,
          sq,
          1,
          ux.kind == 1 || (lower_miss && ux.kind == 2),
          ux.kind == 2 && !lower_miss,
          ux.pa[39:12]
      };
      if (ux.kind == 0)
        exp_probe[s1+3] = '{id, thread, tb_sq_rob[sq], sq, 1, ux.pa[39:3], wmask[15:8]};
    end
    if (lower_fault) begin
      stc.except = 1;
      stc.cause = lower_cause;
      stc.tval = va;
      exp_stc[done] = stc;
    end else if (!lower_miss && ux.kind == 2) begin
      stc.except = 1;
      stc.cause = ux.cause;
      stc.tval = upper_va(va);
      exp_stc[done] = stc;
    end else if (!lower_miss && ux.kind == 0) begin
      exp_stc[done] = stc;
    end else exp_rewalk[done] = '{id, thread, sq, va, size};
  end else begin
    if (lower_fault) begin
      stc.except = 1;
      stc.cause = lower_cause;
      stc.tval = va;
      exp_stc[done] = stc;
    end else if (!lower_miss) exp_stc[done] = stc;
    else exp_rewalk[done] = '{id, thread, sq, va, size};
  end
endfunction

// KILL
// Every event of a killed access after the kill cycle disappears, and so
// does its SQ write in the kill cycle itself.
function automatic void apply_kill(int thread, logic [7:0] from);
  longint keys[$];
  foreach (accs[id]) begin
    if (accs[id].kill_at < 0 && accs[id].thread == thread && in_range(accs[id].rob, from)) begin
      accs[id].kill_at = cycle;
      if (!accs[id].store && cycle >= accs[id].s1 && cycle - accs[id].s1 <= 4)
        seen_kill_stage[cycle-accs[id].s1]++;
    end
  end
  keys.delete();
  foreach (exp_wb[key])
  if (key / 4 > cycle && accs[exp_wb[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_wb.delete(keys[i]);
  keys.delete();
  foreach (exp_s2[key])
  if (key / 4 > cycle && accs[exp_s2[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_s2.delete(keys[i]);
  keys.delete();
  foreach (exp_flt[key])
  if (key / 4 > cycle && accs[exp_flt[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_flt.delete(keys[i]);
  keys.delete();
  foreach (exp_s4[key])
  if (key / 4 > cycle && accs[exp_s4[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_s4.delete(keys[i]);
  keys.delete();
  foreach (exp_sta1[key])
  if (key >= cycle && accs[exp_sta1[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_sta1.delete(keys[i]);
  keys.delete();
  foreach (exp_sta2[key])
  if (key > cycle && accs[exp_sta2[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_sta2.delete(keys[i]);
  keys.delete();
  foreach (exp_probe[key])
  if (key > cycle && accs[exp_probe[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_probe.delete(keys[i]);
  keys.delete();
  foreach (exp_stc[key])
  if (key > cycle && accs[exp_stc[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_stc.delete(keys[i]);
  keys.delete();
  foreach (exp_lookup[key])
  if (key / 4 > cycle && accs[exp_lookup[key]].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_lookup.delete(keys[i]);
  keys.delete();
  foreach (exp_rewalk[key])
  if (key > cycle && accs[exp_rewalk[key].id].kill_at == cycle) keys.push_back(key);
  foreach (keys[i]) exp_rewalk.delete(keys[i]);

  // The queues drop the killed loads and stores too
  for (int i = rq.size() - 1; i >= 0; i--)
  if (rq[i].thread == thread && in_range(rq[i].rob, from)) rq.delete(i);
  for (int i = parked.size() - 1; i >= 0; i--)
  if (parked[i].thread == thread && in_range(parked[i].rob, from)) parked.delete(i);
  for (int i = sq_wait.size() - 1; i >= 0; i--)
  if (sq_wait[i].thread == thread && in_range(tb_sq_rob[sq_wait[i].sq], from)) sq_wait.delete(i);
endfunction

function automatic void clear_state();
  foreach (sq_busy[sq]) sq_busy[sq] = 0;
  accs.delete();
  acc_order.delete();
  exp_wb.delete();
  exp_s2.delete();
  exp_flt.delete();
  exp_s4.delete();
  exp_sta1.delete();
  exp_sta2.delete();
  exp_probe.delete();
  exp_stc.delete();
  exp_rewalk.delete();
  exp_lookup.delete();
  rq.delete();
  parked.delete();
  sq_wait.delete();
  rreg_valid[0] = 0;
  rreg_valid[1] = 0;
  lqr_valid = 0;
  sqr_valid = 0;
endfunction

function automatic int pending_events();
  return exp_wb.size() + exp_s2.size() + exp_flt.size() + exp_s4.size() + exp_sta1.size() +
        exp_sta2.size() + exp_probe.size() + exp_stc.size() + exp_rewalk.size() + exp_lookup.size();
endfunction

// OCCUPANCY OF THE REFERENCE PIPES
function automatic int loads_in(int thread, longint when, int last_stage);
  int count;
  count = 0;
  foreach (accs[id]) begin
    longint last;
    if (accs[id].store || accs[id].thread != thread) continue;
    last = accs[id].s1 + last_stage - 1 + accs[id].split;
    if (accs[id].kill_at >= 0 && accs[id].kill_at < last) last = accs[id].kill_at;
    if (accs[id].s1 <= when && when <= last) count++;
  end
  return count;
endfunction

// Halves of a thread that can still take an MSHR: those in stages 1 and 2,
// and those in stage 3 for which the L1 shows no tag hit. The lower half of
// a split in stage 1 also stands for its upper half, which follows it
// without a ready.
function automatic int mshr_candidates(int thread, longint when);
  int count;
  count = 0;
  foreach (accs[id]) begin
    if (accs[id].store || accs[id].thread != thread) continue;
    if (accs[id].kill_at >= 0 && accs[id].kill_at < when) continue;
    for (int half = 0; half <= int'(accs[id].split); half++) begin
      longint stage;
      stage = when - accs[id].s1 - half + 1;
      if (stage == 1 || stage == 2) count++;
      if (stage == 1 && half == 0 && accs[id].split) count++;
      if (stage == 3 && !dc_ld_hit_s3[accs[id].pipe]) count++;
    end
  end
  return count;
endfunction

// Loads of a thread whose stage 4 in this cycle ends in a replay insert.
function automatic int inserts_in(int thread, longint when);
  int count;
  count = 0;
  for (int pipe = 0; pipe < 2; pipe++) begin
    longint key;
    key = when * 4 + pipe;
    if (exp_wb.exists(key) && exp_wb[key].thread == thread && exp_wb[key].load.outcome == OUT_REPLAY)
      count++;
  end
  return count;
endfunction

// A re-issue killed at its transfer never reaches stage 1.
function automatic bit split_lower_in_s1(int pipe, bit store);
  foreach (accs[id])
  if (accs[id].store == store && accs[id].s1 == cycle && accs[id].split &&
          (store || accs[id].pipe == pipe) && !(accs[id].kill_at >= 0 && accs[id].kill_at < cycle))
    return 1;
  return 0;
endfunction

// RE-ISSUE PORTS
// The models change at the clock edge, so their ports are driven from the
// falling edge to keep the edge free of races.
always @(negedge clk) begin
  for (int pipe = 0; pipe < 2; pipe++) begin
    rpl_rei_valid[pipe] = rreg_valid[pipe] && !rei_hold;
    rpl_rei_thread[pipe] = 1'(rreg[pipe].thread);
    rpl_rei_rob[pipe*8+:8] = rreg[pipe].rob;
    rpl_rei_lq[pipe*IW+:IW] = IW'(rreg[pipe].lq);
    rpl_rei_epoch[pipe] = rreg[pipe].epoch;
    rpl_rei_va[pipe*48+:48] = rreg[pipe].va;
    rpl_rei_size[pipe*2+:2] = 2'(rreg[pipe].size);
    rpl_rei_signed[pipe] = rreg[pipe].sign;
    rpl_rei_split[pipe] = rreg[pipe].split;
  end
  lq_rei_valid = lqr_valid && !rei_hold;
  lq_rei_thread = 1'(lqr.thread);
  lq_rei_lq = IW'(lqr.lq);
  lq_rei_epoch = lqr.epoch;
  lq_rei_rob = lqr.rob;
  lq_rei_va = lqr.va;
  lq_rei_size = 2'(lqr.size);
  lq_rei_signed = lqr.sign;
  lq_rei_split = lqr.split;
  sq_rei_valid = sqr_valid && !rei_hold;
  sq_rei_thread = 1'(sqr.thread);
  sq_rei_sq = JW'(sqr.sq);
  sq_rei_va = sqr.va[47:0];
  sq_rei_size = 2'(sqr.size);
end

always_comb begin
  for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
    lq_rob[entry*8+:8] = tb_lq_rob[entry];
    lq_epoch[entry] = tb_lq_epoch[entry];
  end
  for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
    sq_fwd_kind[entry*3+:3] = 3'(tb_sq_kind[entry]);
    sq_fwd_rob[entry*8+:8]  = tb_sq_rob[entry];
  end
end

// MONITOR
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  if (!rst_n) begin
    if (ld_ready !== 4'b0000 || sta_ready !== 2'b00) fail("a ready is high in reset");
    if (wb_valid !== 2'b00 || stc_valid !== 1'b0) fail("an output valid is high in reset");
    clear_state();
    rpl_credit  <= 10'd0;
    prev_reset  <= 1'b1;
    ready_known <= 1'b0;
  end else begin
    monitor_cycle();
    prev_reset <= 1'b0;
  end
end

task automatic monitor_cycle();
  bit split_lower[2];
  bit store_split_lower;
  bit rpl_take[2];
  bit lq_take;
  int lq_pipe;
  bit sq_take;
  bit rei_next[2];
  int rei_next_thread[2];
  int budget[2];
  int room[2];
  logic [3:0] ready_next;

  // Readies loaded at the last edge
  if (ready_known) begin
    if (ld_ready !== exp_ld_ready)
      fail($sformatf("ld_ready %b, expected %b", ld_ready, exp_ld_ready));
    if (sta_ready !== exp_sta_ready)
      fail($sformatf("sta_ready %b, expected %b", sta_ready, exp_sta_ready));
  end
  if (prev_reset && (ld_ready !== 4'b0000 || sta_ready !== 2'b00))
    fail("a ready is high before the first edge after reset");

  // Store data pass
  if (std_ready !== sq_std_ready) fail("std_ready differs from the SQ ready");
  if (agu_std_valid !== (std_valid && sq_std_ready[std_thread])) fail("agu_std_valid wrong");

  // Core transfers of this cycle enter stage 1 now
  for (int pipe = 0; pipe < 2; pipe++) begin
    if (ld_valid[pipe] && ld_ready[pipe*2+ld_thread[pipe]]) begin
      int lq;
      lq = int'(ld_lq[pipe*IW+:IW]);
      add_load(pipe, cycle, int'(ld_thread[pipe]), tb_lq_rob[lq], lq, tb_lq_epoch[lq],
               ld_base[pipe*64+:64] + {{52{ld_offset[pipe*12+11]}}, ld_offset[pipe*12+:12]},
               int'(ld_size[pipe*2+:2]), ld_signed[pipe]);
      core_accepted(pipe);
    end else if (ld_valid[pipe] && !ld_ready[pipe*2+ld_thread[pipe]]) seen_ready_held++;
  end
  if (sta_valid && sta_ready[sta_thread]) begin
    add_store(cycle, int'(sta_thread), int'(sta_sq), sta_base + {{52{sta_offset[11]}}, sta_offset},
              int'(sta_size));
    store_accepted();
  end

  // Re-issue handshakes
  for (int pipe = 0; pipe < 2; pipe++) split_lower[pipe] = split_lower_in_s1(pipe, 1'b0);
  store_split_lower = split_lower_in_s1(0, 1'b1);
  for (int pipe = 0; pipe < 2; pipe++) begin
    if (agu_rei_ready[pipe] !== !split_lower[pipe])
      fail($sformatf("agu_rei_ready[%0d] wrong", pipe));
    rpl_take[pipe] = rpl_rei_valid[pipe] && !split_lower[pipe];
  end
  if (sq_rei_ready !== !store_split_lower) fail("sq_rei_ready wrong");
  sq_take = sq_rei_valid && !store_split_lower;

  for (int thread = 0; thread < 2; thread++) begin
    if (prev_reset) budget[thread] = 2;
    else budget[thread] = int'(rpl_credit[thread*5+:5]) - loads_in(thread, cycle, 3) -
        inserts_in(thread, cycle);
  end
  lq_pipe = (!split_lower[0] && !rpl_rei_valid[0]) ? 0 : 1;
  begin
    bit free_pipe;
    free_pipe = (!split_lower[0] && !rpl_rei_valid[0]) || (!split_lower[1] && !rpl_rei_valid[1]);
    if (agu_lq_rei_ready !== (free_pipe && budget[lq_rei_thread] > 0))
      fail("agu_lq_rei_ready wrong");
    lq_take = lq_rei_valid && free_pipe && budget[lq_rei_thread] > 0;
  end

  for (int pipe = 0; pipe < 2; pipe++) begin
    rei_next[pipe] = rpl_take[pipe] || (lq_take && lq_pipe == pipe);
    rei_next_thread[pipe] = rpl_take[pipe] ? int'(rpl_rei_thread[pipe]) : int'(lq_rei_thread);
    if (rpl_take[pipe]) begin
      add_load(pipe, cycle + 1, rreg[pipe].thread, rreg[pipe].rob, rreg[pipe].lq, rreg[pipe].epoch,
               {{16{rreg[pipe].va[47]}}, rreg[pipe].va}, rreg[pipe].size, rreg[pipe].sign);
      rreg_valid[pipe] = 0;
      seen_rpl_take++;
    end
  end
  if (lq_take) begin
    add_load(lq_pipe, cycle + 1, lqr.thread, lqr.rob, lqr.lq, lqr.epoch, {{16{lqr.va[47]}}, lqr.va},
             lqr.size, lqr.sign);
    lqr_valid = 0;
    seen_lq_take++;
  end
  if (sq_take) begin
    add_store(cycle + 1, sqr.thread, sqr.sq, sqr.va, sqr.size);
    sqr_valid = 0;
    seen_sq_rei++;
  end

  // Readies for the next cycle, by the rules of the unit note
  for (int thread = 0; thread < 2; thread++) begin
    int entering;
    room[thread] = budget[thread] - int'(lq_take && lq_rei_thread == thread);
    entering = 0;
    for (int pipe = 0; pipe < 2; pipe++)
    if (rei_next[pipe] && rei_next_thread[pipe] == thread) entering++;
    if (thr_active[1-thread]) begin
      int quota;
      quota = LK_MSHR_QUOTA_SHARED - int'(dc_mshr_count[thread*4+:4]) -
          mshr_candidates(thread, cycle) - entering;
      if (quota < room[thread]) room[thread] = quota;
    end
  end
  for (int thread = 0; thread < 2; thread++) begin
    bit lower_free;
    lower_free = 0;
    for (int pipe = 0; pipe < 2; pipe++) begin
      bit free;
      free = !split_lower[pipe] && !rei_next[pipe];
      ready_next[pipe*2+thread] = free && (room[thread] >= 2 || (room[thread] == 1 && !lower_free));
      if (free) lower_free = 1;
    end
  end
  exp_ld_ready  <= ready_next;
  exp_sta_ready <= {2{!store_split_lower && !sq_take}};
  ready_known   <= 1'b1;

  // Kills of this cycle
  for (int thread = 0; thread < 2; thread++)
    if (kill_valid[thread]) begin
      apply_kill(thread, kill_rob[thread*8+:8]);
      core_killed(thread, kill_rob[thread*8+:8]);
    end

  compare_cycle();
  replay_models();

  // Forget accesses whose last event has passed
  while (acc_order.size() > 0 && accs[acc_order[0]].s1 + 8 < cycle)
    accs.delete(acc_order.pop_front());
endtask

// COMPARE THIS CYCLE'S EVENTS
task automatic compare_cycle();
  for (int pipe = 0; pipe < 2; pipe++) begin
    longint key;
    key = cycle * 4 + pipe;

    if (exp_wb.exists(key)) begin
      wb_exp_t e;
      load_t   l;
      e = exp_wb[key];
      l = e.load;
      exp_wb.delete(key);
      seen_outcome[l.outcome]++;
      if (l.outcome == OUT_REPLAY) seen_reason[l.reason]++;
      if (!wb_valid[pipe]) fail($sformatf("pipe %0d: writeback missing (rob %0h)", pipe, e.rob));
      else begin
        if (wb_thread[pipe] != e.thread || wb_lq[pipe*IW+:IW] != e.lq || wb_rob[pipe*8+:8] != e.rob)
          fail($sformatf(
               "pipe %0d: writeback names t%0d lq %0d rob %0h, expected t%0d lq %0d rob %0h",
               pipe,
               wb_thread[pipe],
               wb_lq[pipe*IW+:IW],
               wb_rob[pipe*8+:8],
               e.thread,
               e.lq,
               e.rob
               ));
        if (int'(wb_outcome[pipe*3+:3]) != l.outcome)
          fail($sformatf(
               "pipe %0d rob %0h va %h size %0d: outcome %0d, expected %0d",
               pipe,
               e.rob,
               e.va,
               e.size,
               wb_outcome[pipe*3+:3],
               l.outcome
               ));
        else if (l.outcome <= OUT_FWD_SB && wb_data[pipe*64+:64] !== l.data)
          fail($sformatf(
               "pipe %0d va %h size %0d sign %0d: data %h, expected %h",
               pipe,
               e.va,
               e.size,
               e.sign,
               wb_data[pipe*64+:64],
               l.data
               ));
        else if (l.outcome == OUT_FWD_SQ && int'(wb_fwd_sq[pipe*JW+:JW]) != l.fwd_sq)
          fail($sformatf(
               "pipe %0d: wb_fwd_sq %0d, expected %0d", pipe, wb_fwd_sq[pipe*JW+:JW], l.fwd_sq));
        else if (l.outcome == OUT_REPLAY && int'(wb_reason[pipe*3+:3]) != l.reason)
          fail($sformatf("pipe %0d: reason %0d, expected %0d", pipe, wb_reason[pipe*3+:3], l.reason
               ));
        else if (l.outcome == OUT_EXCEPT &&
                   (int'(wb_cause[pipe*5+:5]) != l.cause || wb_tval[pipe*64+:64] !== l.tval))
          fail($sformatf(
               "pipe %0d: cause %0d tval %h, expected %0d %h",
               pipe,
               wb_cause[pipe*5+:5],
               wb_tval[pipe*64+:64],
               l.cause,
               l.tval
               ));
      end
      if (l.outcome == OUT_REPLAY) begin
        if (!ins_valid_s4[pipe]) fail($sformatf("pipe %0d: replay insert missing", pipe));
        else if (ins_thread_s4[pipe] != e.thread || ins_rob_s4[pipe*8+:8] != e.rob ||
                   ins_lq_s4[pipe*IW+:IW] != e.lq || ins_epoch_s4[pipe] != e.epoch ||
                   int'(ins_reason_s4[pipe*3+:3]) != l.reason || ins_event_s4[pipe*8+:8] != l.event_id ||
                   ins_va_s4[pipe*48+:48] != e.va[47:0] || int'(ins_size_s4[pipe*2+:2]) != e.size ||
                   ins_signed_s4[pipe] != e.sign || ins_split_s4[pipe] != e.split)
          fail($sformatf(
               "pipe %0d: replay insert fields (event %0h, expected %0h)",
               pipe,
               ins_event_s4[pipe*8+:8],
               l.event_id
               ));
        else if (!(kill_valid[e.thread] && in_range(e.rob, kill_rob[e.thread*8+:8])))
          replay_insert(e, l);
      end else if (ins_valid_s4[pipe])
        fail($sformatf("pipe %0d: replay insert without a replay", pipe));
    end else begin
      if (wb_valid[pipe])
        fail($sformatf("pipe %0d: unexpected writeback rob %0h", pipe, wb_rob[pipe*8+:8]));
      if (ins_valid_s4[pipe]) fail($sformatf("pipe %0d: unexpected replay insert", pipe));
    end

    if (exp_s2.exists(key)) begin
      s2_exp_t e;
      e = exp_s2[key];
      exp_s2.delete(key);
      if (!agu_s2_valid[pipe] || agu_s2_lq[pipe*IW+:IW] != e.lq || agu_s2_epoch[pipe] != e.epoch ||
            agu_s2_half[pipe] != e.half || agu_s2_word[pipe*37+:37] != e.word ||
            agu_s2_mask[pipe*8+:8] != e.mask ||
            (e.half == 0 && (agu_s2_va[pipe*48+:48] != e.va || int'(agu_s2_size[pipe*2+:2]) != e.size ||
                             agu_s2_signed[pipe] != e.sign || agu_s2_split[pipe] != e.split)))
        fail($sformatf("pipe %0d: LQ stage 2 write wrong or missing", pipe));
    end else if (agu_s2_valid[pipe]) fail($sformatf("pipe %0d: unexpected LQ stage 2 write", pipe));

    if (exp_flt.exists(key)) begin
      flt_exp_t e;
      e = exp_flt[key];
      exp_flt.delete(key);
      if (!agu_flt_valid_s3[pipe] || agu_flt_thread_s3[pipe] != e.thread ||
            agu_flt_lq_s3[pipe*IW+:IW] != e.lq || agu_flt_epoch_s3[pipe] != e.epoch ||
            agu_flt_half_s3[pipe] != e.half || agu_flt_line_s3[pipe*34+:34] != e.line)
        fail($sformatf("pipe %0d: filter insert wrong or missing", pipe));
      if (!agu_snap_valid[pipe] || agu_snap_lq[pipe*IW+:IW] != e.lq || agu_snap_half[pipe] != e.half)
        fail($sformatf("pipe %0d: stage 3 snapshot lane wrong", pipe));
    end else if (agu_flt_valid_s3[pipe] || agu_snap_valid[pipe])
      fail($sformatf("pipe %0d: unexpected filter insert", pipe));

    if (exp_s4.exists(key)) begin
      s4_exp_t e;
      e = exp_s4[key];
      exp_s4.delete(key);
      if (!agu_s4_valid[pipe] || agu_s4_lq[pipe*IW+:IW] != e.lq || agu_s4_epoch[pipe] != e.epoch ||
            agu_s4_half[pipe] != e.half || agu_s4_exec[pipe] != e.exec || agu_s4_fwd_sq[pipe] != e.fwd_sq ||
            agu_s4_fwd_sb[pipe] != e.fwd_sb || (e.fwd_sq && agu_s4_fwd_rob[pipe*8+:8] != e.fwd_rob))
        fail($sformatf(
             "pipe %0d: LQ stage 4 write wrong or missing (exec %0d, expected %0d)",
             pipe,
             agu_s4_exec[pipe],
             e.exec
             ));
      if (agu_snap_valid[2+pipe] != e.hit || (e.hit && (agu_snap_lq[(2+pipe)*IW+:IW] != e.lq ||
                                                          agu_snap_half[2+pipe] != e.half)))
        fail($sformatf("pipe %0d: stage 4 snapshot lane wrong", pipe));
    end else if (agu_s4_valid[pipe] || agu_snap_valid[2+pipe])
      fail($sformatf("pipe %0d: unexpected LQ stage 4 write", pipe));
  end

  // TLB lookups, none for a misaligned atomic or after a faulting lower half
  for (int port = 0; port < 3; port++) begin
    bit expected;
    expected = exp_lookup.exists(cycle * 4 + port);
    if (expected) exp_lookup.delete(cycle * 4 + port);
    if (tlb_lookup_valid_s2[port] !== expected)
      fail($sformatf(
           "TLB port %0d lookup %b, expected %b", port, tlb_lookup_valid_s2[port], expected));
    if (port == 2 && expected &&
          (tlb_lookup_write_s2[2] !== (tb_sq_kind[int'(sta_s2_sq)] != KIND_LR) ||
           tlb_lookup_read_s2[2] !== (tb_sq_kind[int'(sta_s2_sq)] inside {KIND_LR, KIND_AMO})))
      fail("store lookup read or write flag wrong");
    if (port < 2 && expected && (tlb_lookup_write_s2[port] !== 1'b0 || tlb_lookup_read_s2[port] !== 1'b1))
      fail("load lookup read or write flag wrong");
  end

  // Store-address pipe
  if (exp_sta1.exists(cycle)) begin
    sta1_exp_t e;
    e = exp_sta1[cycle];
    exp_sta1.delete(cycle);
    if (!sta_s1_valid || int'(sta_s1_sq) != e.sq || sta_s1_va != e.va || int'(sta_s1_size) != e.size)
      fail("SQ S1 write wrong or missing");
  end else if (sta_s1_valid) fail("unexpected SQ S1 write");

  if (exp_sta2.exists(cycle)) begin
    sta2_exp_t e;
    e = exp_sta2[cycle];
    exp_sta2.delete(cycle);
    if (!sta_s2_valid || int'(sta_s2_sq) != e.sq || sta_s2_half != e.half || sta_s2_miss != e.miss ||
          sta_s2_fault != e.fault || (!e.miss && !e.fault && sta_s2_frame != e.frame))
      fail($sformatf(
           "SQ S2 write wrong or missing (miss %0d fault %0d, expected %0d %0d)",
           sta_s2_miss,
           sta_s2_fault,
           e.miss,
           e.fault
           ));
  end else if (sta_s2_valid) fail("unexpected SQ S2 write");

  if (exp_probe.exists(cycle)) begin
    probe_exp_t e;
    e = exp_probe[cycle];
    exp_probe.delete(cycle);
    if (!agu_sta_valid_s3 || agu_sta_thread_s3 != e.thread || agu_sta_rob_s3 != e.rob ||
          int'(agu_sta_sq_s3) != e.sq || agu_sta_half_s3 != e.half || agu_sta_word_s3 != e.word ||
          agu_sta_mask_s3 != e.mask)
      fail("store probe wrong or missing");
  end else if (agu_sta_valid_s3) fail("unexpected store probe");

  if (exp_stc.exists(cycle)) begin
    stc_exp_t e;
    e = exp_stc[cycle];
    exp_stc.delete(cycle);
    if (e.except) seen_stc_except++;
    sq_busy[e.sq] = 0;
    if (!stc_valid || stc_thread != e.thread || int'(stc_sq) != e.sq || stc_rob != e.rob ||
          stc_except != e.except || (e.except && (int'(stc_cause) != e.cause || stc_tval != e.tval)))
      fail($sformatf(
           "store complete wrong or missing (except %0d cause %0d tval %h, expected %0d %0d %h)",
           stc_except,
           stc_cause,
           stc_tval,
           e.except,
           e.cause,
           e.tval
           ));
  end else if (stc_valid) fail("unexpected store complete");

  if (exp_rewalk.exists(cycle)) begin
    sq_wait_t w;
    w = exp_rewalk[cycle];
    exp_rewalk.delete(cycle);
    if (!(kill_valid[w.thread] && in_range(tb_sq_rob[w.sq], kill_rob[w.thread*8+:8])))
      sq_wait.push_back(w);
  end
endtask

// REPLAY QUEUE MODEL
// Loads wait a few cycles and come back through a per-pipe register. Waits
// on a fill or a store may park in the LQ model instead.
function automatic void replay_insert(wb_exp_t e, load_t l);
  rq_t entry;
  entry = '{
      e.thread,
      e.rob,
      e.lq,
      e.epoch,
      e.va[47:0],
      e.size,
      e.sign,
      e.split,
      cycle + $urandom_range(1, 6)
  };
  if (park_enable && (l.reason == RPL_MISS || l.reason == RPL_STDATA) && $urandom_range(0, 1))
    parked.push_back(entry);
  else rq.push_back(entry);
endfunction

task automatic replay_models();
  int held[2];
  for (int pipe = 0; pipe < 2; pipe++) begin
    if (rreg_valid[pipe] && kill_valid[rreg[pipe].thread] && in_range(
            rreg[pipe].rob, kill_rob[rreg[pipe].thread*8+:8]
        ))
      rreg_valid[pipe] = 0;
    if (!rreg_valid[pipe])
      for (int i = 0; i < rq.size(); i++)
      if (rq[i].wake <= cycle) begin
        rreg[pipe] = rq[i];
        rreg_valid[pipe] = 1;
        rq.delete(i);
        break;
      end
  end
  if (lqr_valid && kill_valid[lqr.thread] && in_range(lqr.rob, kill_rob[lqr.thread*8+:8]))
    lqr_valid = 0;
  if (!lqr_valid && parked.size() > 0 && parked[0].wake + 3 <= cycle) begin
    lqr = parked.pop_front();
    lqr_valid = 1;
  end
  if (sqr_valid && kill_valid[sqr.thread] && in_range(tb_sq_rob[sqr.sq], kill_rob[sqr.thread*8+:8]))
    sqr_valid = 0;
  if (!sqr_valid && sq_wait.size() > 0 && $urandom_range(0, 3) == 0) begin
    sqr = sq_wait.pop_front();
    sqr_valid = 1;
  end

  // Credits: the thread's cap less the entries it holds
  for (int thread = 0; thread < 2; thread++) begin
    held[thread] = 0;
    foreach (rq[i]) if (rq[i].thread == thread) held[thread]++;
    for (int pipe = 0; pipe < 2; pipe++)
    if (rreg_valid[pipe] && rreg[pipe].thread == thread) held[thread]++;
  end
  for (int thread = 0; thread < 2; thread++) begin
    int credit;
    credit = (thr_active[1-thread] ? LK_RPL_SHARED_MAX : LK_RPL_ENTRIES) - held[thread];
    if (credit_force >= 0) credit = $urandom_range(0, credit_max);
    if (credit < 0) credit = 0;
    rpl_credit[thread*5+:5] <= 5'(credit);
  end
endtask
