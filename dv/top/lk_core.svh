typedef class lk_gen;
typedef class lk_case;

// A thread's translation levels as driven on the xlat ports, first in cycle from.
class lk_levels;
  longint from;
  bit translating;
  int priv;
  bit sum_enable;
  bit mxr_enable;
  int mode;
  bit [43:0] root;
  bit [63:0] satp;

  function bit same(lk_levels other);
    return translating == other.translating && priv == other.priv &&
        sum_enable == other.sum_enable && mxr_enable == other.mxr_enable && mode == other.mode &&
        root == other.root && satp == other.satp;
  endfunction

  function string describe();
    string privs[4] = '{"u", "s", "?", "m"};
    if (!translating) return $sformatf("bare priv=%s", privs[priv]);
    return $sformatf(
        "priv=%s sum=%0d mxr=%0d satp=0x%016h", privs[priv], sum_enable, mxr_enable, satp
    );
  endfunction
endclass

class lk_op;
  // PROGRAM
  int thread;
  int kind;
  int amo_op;
  bit aq;
  bit rl;
  bit [47:0] pc;
  bit [63:0] va;
  bit [11:0] offset;
  int size;
  bit sign;
  bit [63:0] data;
  lk_op producer;  // load whose value is this load's base
  int delay;  // cycles from alloc to the earliest load or sta issue
  int data_delay;  // the same for std
  bit run_ahead;  // issue without waiting for older ops on its line

  // CASE FILE TIMING (relative cycles, -1 when not given)
  longint alloc_at = -1;
  longint ld_at = -1;
  longint sta_at = -1;
  longint std_at = -1;
  longint commit_at = -1;
  bit fixed_rob;
  int case_lq = -1;
  int case_sq = -1;
  int case_pipe = -1;  // load pipe named by the issue line, -1 for either

  // STATE
  bit [7:0] rob;
  bit allocated;
  bit discarded;
  longint alloc_cycle;
  int lq;
  int sq;
  bit [39:0] pa;
  bit [39:0] pa_next_page;
  bit ld_done;
  longint ld_cycle;
  bit sta_done;
  longint sta_cycle;
  bit std_done;
  longint std_cycle;
  bit final_wb;
  longint wb_cycle;
  int outcome;
  bit [63:0] result;
  int replays;
  bit stc_done;
  longint stc_cycle;
  bit except;
  int cause;
  bit [63:0] tval;
  bit committed;
  longint commit_cycle;
  bit ord_done;
  longint ord_cycle;
  bit pred_valid;
  lk_op pred_store;
  bit violated;  // named by a violation
  lk_op rerun;  // copy that runs again after a discard
  // Levels driven from the issue cycle until the access completed, oldest first.
  // A lookup may have used any of them, each half on its own.
  lk_levels levels[$];

  function bit is_store_kind();
    return kind != LK_KIND_LOAD;
  endfunction

  function bit is_ordered();
    return kind == LK_KIND_FENCE || kind == LK_KIND_LR || kind == LK_KIND_SC || kind == LK_KIND_AMO;
  endfunction

  function bit needs_sta();
    return kind == LK_KIND_STORE || kind == LK_KIND_LR || kind == LK_KIND_SC || kind == LK_KIND_AMO;
  endfunction

  function bit needs_std();
    return kind == LK_KIND_STORE || kind == LK_KIND_SC || kind == LK_KIND_AMO;
  endfunction

  function bit is_acquire();
    return kind == LK_KIND_FENCE || (is_ordered() && aq);
  endfunction

  function int bytes();
    return 1 << size;
  endfunction

  // Lines touched by the access, both halves.
  function bit [33:0] first_line();
    return va[39:6];
  endfunction

  function bit [33:0] last_line();
    bit [63:0] last = va + 64'(bytes() - 1);
    return last[39:6];
  endfunction

  function bit same_line(lk_op other);
    return !(last_line() < other.first_line() || other.last_line() < first_line());
  endfunction

  // A fresh copy of the program fields, for ops that run again after a flush.
  function lk_op again();
    lk_op op = new();
    op.thread = thread;
    op.kind = kind;
    op.amo_op = amo_op;
    op.aq = aq;
    op.rl = rl;
    op.pc = pc;
    op.va = va;
    op.offset = offset;
    op.size = size;
    op.sign = sign;
    op.data = data;
    op.producer = producer;
    op.delay = delay;
    op.data_delay = data_delay;
    return op;
  endfunction

  function string describe();
    string kinds[6] = '{"ld", "st", "fence", "lr", "sc", "amo"};
    return $sformatf("t%0d %s rob=0x%02h va=0x%0h sz=%0d", thread, kinds[kind], rob, va, bytes());
  endfunction
endclass

class lk_sfence;
  int thread;
  bit va_valid;
  bit [47:0] va;
  bit asid_valid;
  bit [15:0] asid;
  longint cycle = -1;
endclass

class lk_core;
  virtual lk_core_if vif;
  virtual lk_l2_if l2_vif;
  lk_rvwmo model;
  lk_gen gen;
  lk_ptw_model ptw;
  lk_case script;

  // KNOBS
  bit dis = 0;  // the disambiguation unit orders loads against stores
  bit follow_pred = 1;
  int flush_per_mille = 0;
  int alloc_pct = 100;
  bit perf_banks = 0;  // keep the two loads of a cycle on different banks
  bit viol_transfers = 0;  // a thread keeps its transfers and flush in its violation cycle
  int viol_flush_pct = 50;  // with viol_transfers, random runs flush a thread in its violation cycle
  bit xlat = 0;
  bit [63:0] satp[2];
  bit [43:0] root[2];
  int mode[2];
  int priv[2] = '{LK_PRIV_S, LK_PRIV_S};
  bit sum_enable[2];
  bit mxr_enable[2];
  bit hold_issue[2];  // no load or sta issue, while the levels change
  bit serialize[2];  // flush the thread's uncommitted ops in this cycle
  int window = 120;  // uncommitted ops per thread
  int pending_depth = 8;
  longint watchdog = 5000;

  // THREAD STATE
  lk_op pending[2][$];  // program order, not yet allocated
  lk_op live[2][$];  // allocated, not yet finished
  bit [7:0] next_rob[2];
  lk_op ord_wait[2];
  longint ord_release[2];
  bit [47:0] next_pc[2];

  // DRIVEN IN THE CURRENT CYCLE
  lk_op drv_alloc[4];
  lk_op drv_ld[2];
  lk_op drv_sta;
  lk_op drv_std;
  lk_op drv_cmt[4];
  bit drv_flush;
  int drv_flush_thread;
  bit [7:0] drv_flush_rob;
  lk_op last_alloc[4];
  lk_levels presented[2];  // levels driven in the current cycle
  lk_op reporting;  // op whose completion the model is judging
  bit driving;
  lk_sfence sfences[$];  // to drive, one per cycle

  // RESET TRACKING
  int edges_high;
  bit first_cycle_checked;
  int resets_seen;

  // COUNTS
  longint last_progress;
  longint loads_done;
  longint stores_done;
  longint loads_by[2];
  longint stores_by[2];
  longint last_viol_cycle = -1;
  longint ops_committed;
  longint stores_committed;
  longint flushes;
  longint violations;
  longint viol_meets[3];  // core flush in a violation cycle of its thread, older, equal, younger
  longint replays;
  longint exceptions;
  longint ordered_done;
  longint predictions;  // loads told of a producer store
  longint predictions_honoured;  // issued after that store's sta
  longint predictions_late;  // issued before the prediction arrived
  longint predictions_ignored;  // issued before the store's sta, prediction known
  int errors;
  bit stalled;

  function new(virtual lk_core_if vif, virtual lk_l2_if l2_vif, lk_rvwmo model, lk_gen gen,
               lk_ptw_model ptw);
    this.vif = vif;
    this.l2_vif = l2_vif;
    this.model = model;
    this.gen = gen;
    this.ptw = ptw;
    for (int t = 0; t < 2; t++) begin
      next_pc[t] = 48'h1000 + 48'(t) * 48'h10_0000;
      satp[t] = 0;
    end
  endfunction

  function void fail(string message);
    errors++;
    $error("cycle %0d: %s", lk_cycle, message);
  endfunction

  // QUERIES
  function bit idle();
    for (int t = 0; t < 2; t++) begin
      if (pending[t].size() != 0 || live[t].size() != 0 || gen.queued[t].size() != 0) return 0;
    end
    return 1;
  endfunction

  function int outstanding();
    return live[0].size() + live[1].size();
  endfunction

  function lk_op find(int t, bit [7:0] rob);
    for (int i = 0; i < live[t].size(); i++) begin
      if (!live[t][i].committed && live[t][i].rob == rob) return live[t][i];
    end
    return null;
  endfunction

  function int index_of(int t, bit [7:0] rob);
    for (int i = 0; i < live[t].size(); i++) begin
      if (!live[t][i].committed && live[t][i].rob == rob) return i;
    end
    return -1;
  endfunction

  function lk_op find_sq(int t, int sq);
    for (int i = 0; i < live[t].size(); i++) begin
      if (live[t][i].is_store_kind() && live[t][i].sq == sq) return live[t][i];
    end
    return null;
  endfunction

  // True when the thread's accesses translate with its current levels.
  function bit translating(int t);
    return xlat && priv[t] != LK_PRIV_M && (mode[t] == LK_SATP_SV39 || mode[t] == LK_SATP_SV48);
  endfunction

  // An issued load or store address of the thread that has not completed.
  function bit in_flight(int t);
    foreach (live[t][i]) begin
      lk_op op = live[t][i];
      if (op.kind == LK_KIND_LOAD && op.ld_done && !op.final_wb) return 1;
      if (op.needs_sta() && op.sta_done && !op.stc_done) return 1;
    end
    if (drv_sta != null && drv_sta.thread == t) return 1;
    foreach (drv_ld[p]) if (drv_ld[p] != null && drv_ld[p].thread == t) return 1;
    return 0;
  endfunction

  // An issued load or store address whose completion has not arrived, so that
  // it may still look up the TLB.
  static function bit translation_open(lk_op op);
    if (op.kind == LK_KIND_LOAD) return op.ld_done && !op.final_wb;
    return op.needs_sta() && op.sta_done && !op.stc_done;
  endfunction

  // PA of the access and of the page after it, under the levels it issued with.
  // A page that does not translate gets PA 0.
  function void translate(lk_op op);
    bit [63:0] next_page = (op.va & ~64'hfff) + 64'h1000;
    lk_levels issued = presented[op.thread] != null ? presented[op.thread] : levels_now(op.thread);
    op.levels.delete();
    op.levels.push_back(issued);
    if (!issued.translating) begin
      op.pa = op.va[39:0];
      op.pa_next_page = next_page[39:0];
      return;
    end
    if (!ptw.translate(issued.root, issued.mode, op.va[47:0], op.pa)) op.pa = 0;
    if (!ptw.translate(issued.root, issued.mode, next_page[47:0], op.pa_next_page))
      op.pa_next_page = 0;
  endfunction

  // LEVEL TRACKING
  function lk_levels levels_now(int t);
    lk_levels levels = new();
    levels.from = lk_cycle;
    levels.translating = translating(t);
    levels.priv = priv[t];
    levels.sum_enable = sum_enable[t];
    levels.mxr_enable = mxr_enable[t];
    levels.mode = mode[t];
    levels.root = root[t];
    levels.satp = satp[t];
    return levels;
  endfunction

  // Called once the levels of the cycle are driven. A new set is added to every
  // access of the thread that may still look up.
  function void track_levels();
    for (int t = 0; t < 2; t++) begin
      lk_levels levels = levels_now(t);
      if (presented[t] != null && presented[t].same(levels)) continue;
      presented[t] = levels;
      foreach (live[t][i]) if (translation_open(live[t][i])) add_levels(live[t][i], levels);
    end
  endfunction

  // Every translating set maps a page to the same frame, so the PA can only
  // change from a page that did not translate to one that does. The model then
  // learns the address again.
  function void add_levels(lk_op op, lk_levels levels);
    bit [63:0] next_page = (op.va & ~64'hfff) + 64'h1000;
    bit [39:0] pa;
    bit changed = 0;
    op.levels.push_back(levels);
    if (!levels.translating || !op.levels[0].translating) return;
    if (op.pa == 0 && ptw.translate(levels.root, levels.mode, op.va[47:0], pa)) begin
      op.pa   = pa;
      changed = 1;
    end
    if (op.pa_next_page == 0 && ptw.translate(levels.root, levels.mode, next_page[47:0], pa)) begin
      op.pa_next_page = pa;
      changed = 1;
    end
    if (!changed) return;
    if (op.kind == LK_KIND_LOAD)
      model.load_addr(op.thread, op.rob, op.va, op.pa, op.pa_next_page, op.size, op.sign);
    else model.store_addr(op.thread, op.rob, op.va, op.pa, op.pa_next_page, op.size);
  endfunction

  function bit violation_now(int t);
    return vif.viol_valid === 1'b1 && vif.viol_thread == t;
  endfunction

  // RESET
  function void on_reset();
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < live[t].size(); i++) live[t][i].discarded = 1;
      live[t].delete();
      pending[t].delete();
      ord_wait[t] = null;
      ord_release[t] = 0;
    end
    foreach (last_alloc[i]) last_alloc[i] = null;
    foreach (serialize[t]) serialize[t] = 0;
    edges_high = 0;
    first_cycle_checked = 0;
    driving = 0;
    model.reset();
  endfunction

  // The first cycle after reset is the one after the third rising edge with rst_n high.
  function bit active();
    return edges_high >= 3;
  endfunction

  function void check_first_cycle();
    if (vif.alloc_ready !== 2'b11 || vif.ld_ready !== 4'b1111 || vif.sta_ready !== 2'b11 ||
        vif.std_ready !== 2'b11 || l2_vif.snp_ready !== 1'b1)
      fail($sformatf(
           "first cycle after reset: readies alloc %b ld %b sta %b std %b snp %b, all expected high",
           vif.alloc_ready,
           vif.ld_ready,
           vif.sta_ready,
           vif.std_ready,
           l2_vif.snp_ready
           ));
  endfunction

  // DRIVE
  function void drive_idle();
    vif.alloc_valid <= '0;
    vif.alloc_thread <= '0;
    vif.alloc_kind <= '0;
    vif.alloc_amo_op <= '0;
    vif.alloc_aq <= '0;
    vif.alloc_rl <= '0;
    vif.alloc_rob <= '0;
    vif.alloc_pc <= '0;
    vif.ld_valid <= '0;
    vif.ld_thread <= '0;
    vif.ld_lq <= '0;
    vif.ld_base <= '0;
    vif.ld_offset <= '0;
    vif.ld_size <= '0;
    vif.ld_signed <= '0;
    vif.sta_valid <= 1'b0;
    vif.sta_thread <= '0;
    vif.sta_sq <= '0;
    vif.sta_base <= '0;
    vif.sta_offset <= '0;
    vif.sta_size <= '0;
    vif.std_valid <= 1'b0;
    vif.std_thread <= '0;
    vif.std_sq <= '0;
    vif.std_data <= '0;
    vif.cmt_valid <= '0;
    vif.cmt_thread <= '0;
    vif.cmt_rob <= '0;
    vif.cmt_kind <= '0;
    vif.flush_valid <= 1'b0;
    vif.flush_thread <= '0;
    vif.flush_rob <= '0;
    vif.sfence_valid <= 1'b0;
    vif.sfence_thread <= '0;
    vif.sfence_va_valid <= 1'b0;
    vif.sfence_va <= '0;
    vif.sfence_asid_valid <= 1'b0;
    vif.sfence_asid <= '0;
    vif.reg_valid <= 1'b0;
    vif.reg_write <= 1'b0;
    vif.reg_addr <= '0;
    vif.reg_wdata <= '0;
    for (int t = 0; t < 2; t++) begin
      vif.xlat_satp[t*LK_SATP_W+:LK_SATP_W] <= satp[t];
      vif.xlat_priv[t*LK_PRIV_W+:LK_PRIV_W] <= LK_PRIV_W'(priv[t]);
      vif.xlat_sum[t] <= sum_enable[t];
      vif.xlat_mxr[t] <= mxr_enable[t];
    end
    foreach (drv_alloc[i]) drv_alloc[i] = null;
    foreach (drv_ld[i]) drv_ld[i] = null;
    foreach (drv_cmt[i]) drv_cmt[i] = null;
    drv_sta   = null;
    drv_std   = null;
    drv_flush = 0;
  endfunction

  function void drive();
    longint now = lk_cycle;
    bit blocked[2];
    drive_idle();
    track_levels();
    driving = active() && vif.rst_n === 1'b1;
    if (!driving) return;
    if (!first_cycle_checked) begin
      check_first_cycle();
      first_cycle_checked = 1;
      if (script != null) script.start(now);
    end
    if (script != null) script.step(now);
    for (int t = 0; t < 2; t++) top_up(t);

    // A load allocated in the previous cycle learns its prediction in this one,
    // before it may issue.
    take_predictions(0);

    // A thread with a violation in this cycle gets no transfers, so that none
    // names an op that the violation discards. A case that tests such transfers
    // turns this off (+VIOL_TRANSFERS).
    for (int t = 0; t < 2; t++) blocked[t] = !viol_transfers && violated_now(t);
    choose_flush(now, blocked);
    if (drv_flush) blocked[drv_flush_thread] = 1;
    if (drv_flush) begin
      vif.flush_valid <= 1'b1;
      vif.flush_thread <= drv_flush_thread;
      vif.flush_rob <= drv_flush_rob;
    end
    drive_commit(now, blocked);
    drive_alloc(now, blocked);
    drive_loads(now, blocked);
    drive_sta(now, blocked);
    drive_std(now, blocked);
    drive_sfence();
  endfunction

  function void drive_sfence();
    lk_sfence f;
    if (sfences.size() == 0) return;
    f = sfences.pop_front();
    f.cycle = lk_cycle;
    vif.sfence_valid <= 1'b1;
    vif.sfence_thread <= f.thread[0];
    vif.sfence_va_valid <= f.va_valid;
    vif.sfence_va <= f.va;
    vif.sfence_asid_valid <= f.asid_valid;
    vif.sfence_asid <= f.asid;
  endfunction

  function void top_up(int t);
    while (pending[t].size() < pending_depth) begin
      lk_op op = gen.next(t);
      if (op == null) break;
      op.thread = t;
      if (op.pc == 0) begin
        op.pc = next_pc[t];
        next_pc[t] += 4;
      end
      pending[t].push_back(op);
    end
  endfunction

  // FLUSH
  // A thread whose oldest op raised an exception takes the trap: the op is
  // flushed and dropped, and its younger ops run again.
  function void choose_flush(longint now, bit blocked[2]);
    int first = $urandom_range(1);

    // A serializing change of the levels flushes every uncommitted op of its
    // thread in the cycle of the change, ahead of any other flush.
    for (int t = 0; t < 2; t++) begin
      lk_op oldest = oldest_uncommitted(t);
      if (!serialize[t]) continue;
      serialize[t] = 0;
      if (blocked[t] || drv_flush)
        fail($sformatf("serializing flush of t%0d refused by another flush or a violation", t));
      else if (oldest != null) flush_at(t, oldest);
    end

    for (int k = 0; k < 2 && !drv_flush; k++) begin
      int   t = first ^ k;
      lk_op oldest;
      if (blocked[t]) continue;
      oldest = oldest_uncommitted(t);
      if (oldest == null) continue;
      if (oldest.except && oldest.alloc_cycle < now) begin
        flush_at(t, oldest);
      end else if (script != null) begin
        lk_op target = script.flush_due(t, now);
        if (target != null) flush_at(t, target);
      end else if (viol_transfers && violated_now(t) && $urandom_range(99) < viol_flush_pct) begin
        lk_op target = around_violation(t, vif.viol_rob);
        if (target != null) flush_at(t, target);
      end else if (flush_per_mille != 0 && $urandom_range(999) < flush_per_mille) begin
        int first_open = index_of(t, oldest.rob);
        int pick = $urandom_range(live[t].size() - 1, first_open);
        flush_at(t, live[t][pick]);
      end
    end
  endfunction

  // An uncommitted op older than the violation's load, the load itself or a
  // younger op, one of the three at random where the thread has it.
  function bit violated_now(int t);
    return vif.viol_valid === 1'b1 && vif.viol_thread == t;
  endfunction

  function lk_op around_violation(int t, bit [7:0] rob);
    int first_open;
    int at = index_of(t, rob);
    int side = $urandom_range(2);
    int pick;
    if (at < 0) return null;
    first_open = index_of(t, oldest_uncommitted(t).rob);
    case (side)
      0: pick = at > first_open ? $urandom_range(at - 1, first_open) : at;
      1: pick = at;
      default: pick = at < live[t].size() - 1 ? $urandom_range(live[t].size() - 1, at + 1) : at;
    endcase
    return live[t][pick];
  endfunction

  function void flush_at(int t, lk_op op);
    drv_flush = 1;
    drv_flush_thread = t;
    drv_flush_rob = op.rob;
  endfunction

  function lk_op oldest_uncommitted(int t);
    for (int i = 0; i < live[t].size(); i++) if (!live[t][i].committed) return live[t][i];
    return null;
  endfunction

  // COMMIT
  function bit can_commit(lk_op op, longint now);
    if (op.alloc_cycle >= now || op.except) return 0;
    if (script != null && !script.commit_allowed(op, now)) return 0;
    case (op.kind)
      LK_KIND_LOAD: return op.final_wb && op.wb_cycle < now && op.outcome != LK_OUT_EXCEPT;
      LK_KIND_FENCE: return 1;
      LK_KIND_LR: return op.stc_done && op.stc_cycle < now;
      default: return op.stc_done && op.stc_cycle < now && op.std_done && op.std_cycle < now;
    endcase
  endfunction

  function void drive_commit(longint now, bit blocked[2]);
    int lane = 0;
    int loads = 0;
    int stores = 0;
    int first = $urandom_range(1);
    for (int k = 0; k < 2; k++) begin
      int t = first ^ k;
      if (blocked[t] || ord_wait[t] != null || now <= ord_release[t]) continue;
      for (int i = 0; i < live[t].size(); i++) begin
        lk_op op = live[t][i];
        if (op.committed) continue;
        if (lane == LK_CMT_LANES || !can_commit(op, now)) break;
        if (op.kind == LK_KIND_LOAD ? loads == LK_CMT_LOADS_MAX : stores == 1) break;
        if (op.kind == LK_KIND_LOAD) loads++;
        else stores++;
        drv_cmt[lane] = op;
        vif.cmt_valid[lane] <= 1'b1;
        vif.cmt_thread[lane] <= t[0];
        vif.cmt_rob[lane*LK_ROB_W+:LK_ROB_W] <= op.rob;
        vif.cmt_kind[lane*LK_KIND_W+:LK_KIND_W] <= op.kind[LK_KIND_W-1:0];
        lane++;
        if (op.is_ordered()) break;
      end
    end
  endfunction

  // ALLOCATION
  function void drive_alloc(longint now, bit blocked[2]);
    int lane = 0;
    int loads = 0;
    int stores = 0;
    int first = $urandom_range(1);
    for (int k = 0; k < 2; k++) begin
      int t = first ^ k;
      bit [7:0] rob = next_rob[t];
      bit [7:0] oldest;
      if (blocked[t] || vif.alloc_ready[t] !== 1'b1) continue;
      if (script == null && $urandom_range(99) >= alloc_pct) continue;
      for (int i = 0; i < pending[t].size() && lane < LK_ALLOC_LANES; i++) begin
        lk_op op = pending[t][i];
        if (script != null && !script.alloc_allowed(op, now)) break;
        if (op.fixed_rob) rob = op.rob;
        if (i == 0) oldest = live[t].size() != 0 ? live[t][0].rob : rob;
        if (8'(rob - oldest) >= 8'(window)) break;
        if (op.kind == LK_KIND_LOAD ? loads == LK_ALLOC_LOADS_MAX : stores == 1) break;
        if (op.kind == LK_KIND_LOAD) loads++;
        else stores++;
        op.rob = rob;
        drv_alloc[lane] = op;
        vif.alloc_valid[lane] <= 1'b1;
        vif.alloc_thread[lane] <= t[0];
        vif.alloc_kind[lane*LK_KIND_W+:LK_KIND_W] <= op.kind[LK_KIND_W-1:0];
        vif.alloc_amo_op[lane*LK_AMO_OP_W+:LK_AMO_OP_W] <=
            op.kind == LK_KIND_AMO ? op.amo_op[LK_AMO_OP_W-1:0] : '0;
        vif.alloc_aq[lane] <= op.is_ordered() && op.kind != LK_KIND_FENCE && op.aq;
        vif.alloc_rl[lane] <= op.is_ordered() && op.kind != LK_KIND_FENCE && op.rl;
        vif.alloc_rob[lane*LK_ROB_W+:LK_ROB_W] <= rob;
        vif.alloc_pc[lane*LK_PC_W+:LK_PC_W] <= op.pc;
        rob++;
        lane++;
      end
    end
  endfunction

  // ISSUE
  function bit issue_time_ok(lk_op op, longint now, longint at, int delay);
    if (!op.allocated || op.alloc_cycle >= now) return 0;
    if (script != null) return script.issue_allowed(op, now, at);
    return now >= op.alloc_cycle + 1 + delay;
  endfunction

  // Until the disambiguation unit orders them, a load waits for every older
  // store-kind op of its thread on the same line to complete, and for every older
  // load of its thread on the same line to write back its final value. A load
  // also waits for an older FENCE or acquire to complete.
  function bit load_order_ok(lk_op op, longint now);
    if (op.run_ahead) return 1;
    for (int i = 0; i < live[op.thread].size(); i++) begin
      lk_op older = live[op.thread][i];
      bit   near = older.same_line(op);
      if (older == op) break;
      if (older.committed && !older.is_ordered()) continue;
      if (!dis && older.is_acquire() && !(older.ord_done && older.ord_cycle < now)) return 0;
      if (!dis && near && older.needs_sta() && !(older.stc_done && older.stc_cycle < now)) return 0;
      if (!dis && near && older.kind == LK_KIND_LOAD && !(older.final_wb && older.wb_cycle < now))
        return 0;
      if (follow_pred && op.pred_valid && older == op.pred_store && !older.sta_done) return 0;
    end
    return 1;
  endfunction

  function bit load_ready(lk_op op, longint now);
    if (op.kind != LK_KIND_LOAD || op.ld_done || op.discarded) return 0;
    if (!issue_time_ok(op, now, op.ld_at, op.delay)) return 0;
    if (op.producer != null && !(op.producer.final_wb && op.producer.wb_cycle < now)) return 0;
    return script != null || load_order_ok(op, now);
  endfunction

  function void drive_loads(longint now, bit blocked[2]);
    for (int p = 0; p < LK_LD_PIPES; p++) begin
      // In Verilator a handle declared in a loop body keeps the previous pass's
      // value, so it is cleared here by hand.
      lk_op pick = null;
      int   first = $urandom_range(1);
      // A load whose issue line names this pipe goes first.
      for (int t = 0; t < 2 && pick == null; t++) begin
        if (blocked[t] || hold_issue[t] || vif.ld_ready[p*2+t] !== 1'b1) continue;
        for (int i = 0; i < live[t].size(); i++) begin
          if (live[t][i].case_pipe != p || !load_ready(live[t][i], now)) continue;
          pick = live[t][i];
          break;
        end
      end
      for (int k = 0; k < 2 && pick == null; k++) begin
        int t = first ^ k;
        if (blocked[t] || hold_issue[t] || vif.ld_ready[p*2+t] !== 1'b1) continue;
        for (int i = 0; i < live[t].size(); i++) begin
          lk_op op = live[t][i];
          if (op.kind != LK_KIND_LOAD || op == drv_ld[0]) continue;
          if (op.case_pipe >= 0 && op.case_pipe != p) continue;
          if (!load_ready(op, now)) continue;
          if (p == 1 && perf_banks && drv_ld[0] != null && bank_clash(drv_ld[0], op)) continue;
          pick = op;
          break;
        end
      end
      if (pick == null) continue;
      if (pick.producer != null)
        pick.va = pick.producer.result + {{52{pick.offset[11]}}, pick.offset};
      drv_ld[p] = pick;
      vif.ld_valid[p] <= 1'b1;
      vif.ld_thread[p] <= pick.thread[0];
      vif.ld_lq[p*8+:8] <= pick.lq[7:0];
      vif.ld_base[p*LK_XLEN+:LK_XLEN] <= base_of(pick);
      vif.ld_offset[p*LK_OFFSET_W+:LK_OFFSET_W] <= pick.offset;
      vif.ld_size[p*LK_SIZE_W+:LK_SIZE_W] <= pick.size[LK_SIZE_W-1:0];
      vif.ld_signed[p] <= pick.sign;
    end
  endfunction

  function bit bank_clash(lk_op a, lk_op b);
    return a.va[5:3] == b.va[5:3] && a.va[63:3] != b.va[63:3];
  endfunction

  function bit [63:0] base_of(lk_op op);
    return op.va - {{52{op.offset[11]}}, op.offset};
  endfunction

  function void drive_sta(longint now, bit blocked[2]);
    int first = $urandom_range(1);
    for (int k = 0; k < 2 && drv_sta == null; k++) begin
      int t = first ^ k;
      if (blocked[t] || hold_issue[t] || vif.sta_ready[t] !== 1'b1) continue;
      for (int i = 0; i < live[t].size(); i++) begin
        lk_op op = live[t][i];
        if (!op.needs_sta() || op.sta_done || op.committed) continue;
        if (!issue_time_ok(op, now, op.sta_at, op.delay)) continue;
        drv_sta = op;
        break;
      end
    end
    if (drv_sta == null) return;
    vif.sta_valid <= 1'b1;
    vif.sta_thread <= drv_sta.thread[0];
    vif.sta_sq <= drv_sta.sq[7:0];
    vif.sta_base <= base_of(drv_sta);
    vif.sta_offset <= drv_sta.offset;
    vif.sta_size <= drv_sta.size[LK_SIZE_W-1:0];
  endfunction

  function void drive_std(longint now, bit blocked[2]);
    int first = $urandom_range(1);
    for (int k = 0; k < 2 && drv_std == null; k++) begin
      int t = first ^ k;
      if (blocked[t] || vif.std_ready[t] !== 1'b1) continue;
      for (int i = 0; i < live[t].size(); i++) begin
        lk_op op = live[t][i];
        if (!op.needs_std() || op.std_done || op.committed) continue;
        if (!issue_time_ok(op, now, op.std_at, op.data_delay)) continue;
        drv_std = op;
        break;
      end
    end
    if (drv_std == null) return;
    vif.std_valid <= 1'b1;
    vif.std_thread <= drv_std.thread[0];
    vif.std_sq <= drv_std.sq[7:0];
    vif.std_data <= drv_std.data;
  endfunction

  // SAMPLE
  function void sample ();
    longint now = lk_cycle;
    if (vif.rst_n !== 1'b1) begin
      if (edges_high != 0 || driving || outstanding() != 0) begin
        resets_seen++;
        $display("cycle %0d: reset with %0d ops allocated", now, outstanding());
        on_reset();
      end
      edges_high = 0;
      last_progress = now;
      return;
    end
    if (!driving) begin
      if (edges_high < 3) edges_high++;
      last_progress = now;
      return;
    end
    take_transfers(now);
    take_responses(now);
    take_discards(now);
    if (script != null) script.check(now);
    if (idle()) last_progress = now;
    if (now - last_progress > watchdog) begin
      fail($sformatf(
           "no op completed for %0d cycles, %0d allocated and %0d waiting for alloc",
           watchdog,
           outstanding(),
           pending[0].size() + pending[1].size()
           ));
      for (int t = 0; t < 2; t++) begin
        if (live[t].size() != 0) $display("  oldest of t%0d: %s", t, live[t][0].describe());
      end
      last_progress = now;
      stalled = 1;
    end
  endfunction

  function void take_transfers(longint now);
    lk_op lanes[4];
    for (int i = 0; i < LK_ALLOC_LANES; i++) begin
      lk_op op = drv_alloc[i];
      lanes[i] = null;
      if (op == null || vif.alloc_ready[op.thread] !== 1'b1) continue;
      void'(pending[op.thread].pop_front());
      op.allocated = 1;
      op.alloc_cycle = now;
      op.lq = vif.alloc_lq[i*8+:8];
      op.sq = vif.alloc_sq[i*8+:8];
      next_rob[op.thread] = op.rob + 1;
      live[op.thread].push_back(op);
      lanes[i] = op;
      if (script != null) script.note("alloc", op, op.alloc_at, now);
      model.alloc(op.thread, op.rob, op.kind, op.amo_op, op.aq, op.rl);
      if (op.is_store_kind()) model.alloc_sq(op.thread, op.rob, op.sq);
    end
    for (int p = 0; p < LK_LD_PIPES; p++) begin
      lk_op op = drv_ld[p];
      if (op == null || vif.ld_ready[p*2+op.thread] !== 1'b1) continue;
      op.ld_done  = 1;
      op.ld_cycle = now;
      count_prediction(op);
      if (script != null) script.note("ld issue", op, op.ld_at, now);
      translate(op);
      model.load_addr(op.thread, op.rob, op.va, op.pa, op.pa_next_page, op.size, op.sign);
    end
    if (drv_sta != null && vif.sta_ready[drv_sta.thread] === 1'b1) begin
      drv_sta.sta_done  = 1;
      drv_sta.sta_cycle = now;
      if (script != null) script.note("sta", drv_sta, drv_sta.sta_at, now);
      translate(drv_sta);
      model.store_addr(drv_sta.thread, drv_sta.rob, drv_sta.va, drv_sta.pa, drv_sta.pa_next_page,
                       drv_sta.size);
    end
    if (drv_std != null && vif.std_ready[drv_std.thread] === 1'b1) begin
      drv_std.std_done  = 1;
      drv_std.std_cycle = now;
      if (script != null) script.note("std", drv_std, drv_std.std_at, now);
      model.store_data(drv_std.thread, drv_std.rob, drv_std.data);
    end
    foreach (drv_cmt[i]) begin
      lk_op op = drv_cmt[i];
      if (op == null) continue;
      op.committed = 1;
      op.commit_cycle = now;
      if (script != null) script.note("commit", op, op.commit_at, now);
      ops_committed++;
      if (op.kind == LK_KIND_STORE) stores_committed++;
      last_progress = now;
      model.commit(op.thread, op.rob);
      if (op.is_ordered()) ord_wait[op.thread] = op;
    end
    for (int t = 0; t < 2; t++) begin
      while (live[t].size() != 0 && live[t][0].committed && !live[t][0].is_ordered())
      void'(live[t].pop_front());
      while (live[t].size() != 0 && live[t][0].committed && live[t][0].ord_done)
      void'(live[t].pop_front());
    end
    take_predictions(1);
    last_alloc = lanes;
  endfunction

  // Predictions arrive in the cycle after the alloc of their lane.
  function void take_predictions(bit check);
    for (int i = 0; i < LK_ALLOC_LANES; i++) begin
      lk_op op = last_alloc[i];
      if (vif.pred_valid[i] !== 1'b1) continue;
      if (op == null || op.kind != LK_KIND_LOAD) begin
        if (check)
          fail($sformatf("pred_valid on lane %0d, which allocated no load in the previous cycle", i
               ));
        continue;
      end
      if (op.discarded || op.pred_valid) continue;
      op.pred_valid = 1;
      op.pred_store = find_sq(op.thread, vif.pred_sq[i*8+:8]);
      predictions++;
      if (op.ld_done) predictions_late++;
    end
  endfunction

  function void count_prediction(lk_op op);
    if (!op.pred_valid) return;
    if (op.pred_store == null || op.pred_store.sta_done) predictions_honoured++;
    else predictions_ignored++;
  endfunction

  function longint viol_meet_count();
    return viol_meets[0] + viol_meets[1] + viol_meets[2];
  endfunction

  function void report();
    $display(
        "core: %0d flushes in a violation cycle of their thread (%0d older, %0d equal, %0d younger)",
        viol_meet_count(), viol_meets[0], viol_meets[1], viol_meets[2]);
    $display(
        "core: %0d predictions, %0d honoured, %0d issued before the prediction, %0d issued before their store's sta",
        predictions, predictions_honoured, predictions_late, predictions_ignored);
  endfunction

  function void take_responses(longint now);
    for (int p = 0; p < LK_LD_PIPES; p++) begin
      int t;
      bit [7:0] rob;
      lk_op op;
      int outcome;
      if (vif.wb_valid[p] !== 1'b1) continue;
      t = vif.wb_thread[p];
      rob = vif.wb_rob[p*LK_ROB_W+:LK_ROB_W];
      outcome = vif.wb_outcome[p*LK_OUTCOME_W+:LK_OUTCOME_W];
      op = find(t, rob);
      if (op == null || op.kind != LK_KIND_LOAD || !op.ld_done || op.final_wb) begin
        fail(
            $sformatf(
            "writeback on pipe %0d for t%0d rob=0x%02h, which has no load waiting for it", p, t, rob
            ));
        continue;
      end
      if (vif.wb_lq[p*8+:8] != op.lq)
        fail($sformatf(
             "writeback of %s names LQ %0d, allocated %0d", op.describe(), vif.wb_lq[p*8+:8], op.lq
             ));
      if (outcome == LK_OUT_REPLAY) begin
        op.replays++;
        replays++;
        model.load_wb(t, rob, outcome, 0, 0, 0, 0);
        continue;
      end
      if (outcome > LK_OUT_EXCEPT) begin
        fail($sformatf("writeback of %s with reserved outcome %0d", op.describe(), outcome));
        continue;
      end
      op.final_wb = 1;
      op.wb_cycle = now;
      op.outcome = outcome;
      op.result = vif.wb_data[p*LK_XLEN+:LK_XLEN];
      last_progress = now;
      if (outcome == LK_OUT_EXCEPT) begin
        op.except = 1;
        op.cause  = vif.wb_cause[p*LK_CAUSE_W+:LK_CAUSE_W];
        op.tval   = vif.wb_tval[p*LK_XLEN+:LK_XLEN];
        exceptions++;
      end else begin
        loads_done++;
        loads_by[t]++;
      end
      reporting = op;
      model.load_wb(t, rob, outcome, op.result, vif.wb_fwd_sq[p*8+:8], op.cause, op.tval);
      reporting = null;
    end

    if (vif.stc_valid === 1'b1) begin
      int   t = vif.stc_thread;
      lk_op op = find(t, vif.stc_rob);
      if (op == null || !op.needs_sta() || !op.sta_done || op.stc_done) begin
        fail($sformatf(
             "store complete for t%0d rob=0x%02h, which has no store waiting for it", t, vif.stc_rob
             ));
      end else begin
        if (vif.stc_sq != op.sq)
          fail($sformatf(
               "store complete of %s names SQ %0d, allocated %0d", op.describe(), vif.stc_sq, op.sq
               ));
        op.stc_done = 1;
        op.stc_cycle = now;
        op.except = vif.stc_except;
        op.cause = vif.stc_cause;
        op.tval = vif.stc_tval;
        last_progress = now;
        if (op.except) exceptions++;
        else if (op.kind == LK_KIND_STORE) begin
          stores_done++;
          stores_by[t]++;
        end
        reporting = op;
        model.store_complete(t, op.rob, op.except, op.cause, op.tval);
        reporting = null;
      end
    end

    if (vif.ord_valid === 1'b1) begin
      int   t = vif.ord_thread;
      lk_op op = ord_wait[t];
      if (op == null || op.rob != vif.ord_rob) begin
        fail($sformatf(
             "ordered completion for t%0d rob=0x%02h, which has no committed op waiting",
             t,
             vif.ord_rob
             ));
      end else begin
        op.ord_done = 1;
        op.ord_cycle = now;
        ord_wait[t] = null;
        ord_release[t] = now;
        ordered_done++;
        last_progress = now;
        model.ord(t, op.rob, vif.ord_data);
        while (live[t].size() != 0 && live[t][0].committed &&
               (live[t][0].ord_done || !live[t][0].is_ordered()))
        void'(live[t].pop_front());
      end
    end
  endfunction

  // A core flush and a violation of one cycle each discard from their own id,
  // and the violation is ignored when the flush already took its load. The load
  // it names is looked up before the flush, so that a flush in its cycle
  // excuses no violation of an op that was never live.
  function void take_discards(longint now);
    lk_op viol_op = null;
    bit viol = vif.viol_valid === 1'b1;
    int viol_thread = vif.viol_thread;
    bit [7:0] viol_rob = vif.viol_rob;
    if (viol) begin
      viol_op = find(viol_thread, viol_rob);
      violations++;
      last_viol_cycle = now;
      if (viol_op == null)
        fail($sformatf(
             "violation names t%0d rob=0x%02h, which is no live uncommitted op",
             viol_thread,
             viol_rob
             ));
      else if (viol_op.kind != LK_KIND_LOAD)
        fail($sformatf("violation names %s, which is no load", viol_op.describe()));
      else if (!viol_op.ld_done)
        fail($sformatf("violation names %s, which has not issued", viol_op.describe()));
      else if (vif.viol_pc != viol_op.pc)
        fail($sformatf(
             "violation of %s carries pc 0x%0h, expected 0x%0h",
             viol_op.describe(),
             vif.viol_pc,
             viol_op.pc
             ));
    end
    if (drv_flush) begin
      lk_op op = find(drv_flush_thread, drv_flush_rob);
      lk_op trapped = oldest_uncommitted(drv_flush_thread);
      bit   trap = trapped != null && trapped.except && trapped.rob == drv_flush_rob;
      if (viol_op != null && drv_flush_thread == viol_thread && op != null) begin
        int flush_index = index_of(viol_thread, drv_flush_rob);
        int viol_index = index_of(viol_thread, viol_rob);
        if (flush_index < viol_index) viol_meets[0]++;
        else if (flush_index == viol_index) viol_meets[1]++;
        else viol_meets[2]++;
      end
      flushes++;
      discard(drv_flush_thread, drv_flush_rob, trap);
      if (op == null)
        fail($sformatf("flush of t%0d rob=0x%02h found no op", drv_flush_thread, drv_flush_rob));
    end
    if (viol_op != null && !viol_op.discarded) begin
      viol_op.violated = 1;
      discard(viol_thread, viol_rob, 0);
    end
  endfunction

  // Discards rob and younger. Their programs run again, except a trapped op,
  // which is dropped.
  function void discard(int t, bit [7:0] rob, bit drop_first);
    int at = index_of(t, rob);
    lk_op again[$];
    if (at < 0) return;
    model.flush(t, rob);
    for (int i = at; i < live[t].size(); i++) begin
      lk_op op = live[t][i];
      op.discarded = 1;
      if (i == at && drop_first) continue;
      if (script == null) begin
        again.push_back(op.again());
        op.rerun = again[again.size()-1];
      end
    end
    // Dependent loads follow their producer's new copy.
    foreach (again[i]) begin
      for (int j = 0; j < i; j++) begin
        if (again[i].producer == live[t][at+j+(drop_first?1 : 0)]) again[i].producer = again[j];
      end
    end
    while (live[t].size() > at) void'(live[t].pop_back());
    for (int i = again.size() - 1; i >= 0; i--) pending[t].push_front(again[i]);
    next_rob[t] = rob;
    foreach (last_alloc[i]) begin
      if (last_alloc[i] != null && last_alloc[i].discarded) last_alloc[i] = null;
    end
  endfunction
endclass
