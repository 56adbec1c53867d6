class lk_rvwmo_write;
  int thread;  // -1 for an outside write
  longint cycle;
  longint seen_from;  // first read cycle that may return it
  longint seen_by_all;  // first read cycle that must return it
endclass

class lk_rvwmo_value;
  bit [7:0] value;
  bit unknown;  // value at reset not known, matches anything
  lk_rvwmo_write write;  // null for the value at reset
endclass

class lk_rvwmo_byte;
  lk_rvwmo_value history[$];
endclass

class lk_rvwmo_op;
  int thread;
  bit [7:0] rob;
  longint seq;
  int kind;
  int amo_op;
  bit aq;
  bit rl;
  longint alloc_cycle;
  bit committed;
  longint commit_cycle;

  // ADDRESS AND DATA
  bit has_addr;
  bit [63:0] va;
  int bytes;
  bit sign;
  bit [39:0] byte_pa[8];
  longint addr_cycle;
  bit has_data;
  bit [63:0] data;
  longint data_cycle;

  // COMPLETIONS
  bit has_wb;
  int outcome;
  bit [63:0] wb_data;
  int fwd_sq;
  lk_rvwmo_op named[$];  // stores in SQ entry fwd_sq around the writeback
  longint wb_cycle;
  bit stc_done;
  bit except;
  bit ord_done;

  // L1 WRITES
  bit byte_written[8];
  int byte_index[8];  // history entry of the write that carried the byte
  lk_rvwmo_write byte_write[8];
  bit executed;
  bit sc_success;
  bit [63:0] old_value;
  int old_index[8];
  bit [7:0] result[8];  // AMO bytes written
  longint ready_cycle = -1;  // FENCE with its older stores written, or atomic executed

  function bit is_atomic();
    return kind == LK_KIND_LR || kind == LK_KIND_SC || kind == LK_KIND_AMO;
  endfunction

  // STORE, AMO and a successful SC write memory. An SC that has not executed
  // counts as failed.
  function bit writes_memory();
    if (!has_addr || except) return 0;
    if (kind == LK_KIND_STORE || kind == LK_KIND_AMO) return 1;
    return kind == LK_KIND_SC && executed && sc_success;
  endfunction

  function int byte_of(bit [39:0] pa);
    for (int i = 0; i < bytes; i++) if (byte_pa[i] == pa) return i;
    return -1;
  endfunction

  function bit [7:0] byte_value(int i);
    if (kind == LK_KIND_AMO) return result[i];
    return data[8*i+:8];
  endfunction

  function bit all_written();
    for (int i = 0; i < bytes; i++) if (!byte_written[i]) return 0;
    return 1;
  endfunction

  function bit split();
    return int'(va[2:0]) + bytes > 8;
  endfunction

  function string name();
    string kinds[6] = '{"ld", "st", "fence", "lr", "sc", "amo"};
    return $sformatf("t%0d %s rob=0x%02h", thread, kinds[kind], rob);
  endfunction
endclass

class lk_rvwmo_floor;
  int index = -1;
  lk_rvwmo_op store;  // a forwarded value counts as this store's write
  int store_byte;
endclass

class lk_rvwmo_sq_use;
  longint cycle;
  lk_rvwmo_op op;
endclass

class lk_rvwmo_order;
  longint seq;
  longint cycle;
endclass

// The testbench may predict exceptions from its page tables. With no
// prediction the cause and tval of a fault go unchecked.
class lk_rvwmo_fault_hook;
  virtual function bit predict(int t, int kind, bit [63:0] va, int size, output bit fault,
                               output int cause, output bit [63:0] tval);
    fault = 0;
    cause = 0;
    tval  = 0;
    return 0;
  endfunction
endclass

// Faults of an untranslated access, for threads running bare.
class lk_rvwmo_bare_faults extends lk_rvwmo_fault_hook;
  bit bare[2] = '{1, 1};

  virtual function bit predict(int t, int kind, bit [63:0] va, int size, output bit fault,
                               output int cause, output bit [63:0] tval);
    bit load = kind == LK_KIND_LOAD || kind == LK_KIND_LR;
    int bytes = 1 << size;
    bit [63:0] upper = (va & ~64'd7) + 64'd8;
    fault = 0;
    cause = 0;
    tval  = 0;
    if (!bare[t]) return 0;
    if (kind != LK_KIND_LOAD && kind != LK_KIND_STORE && (va % bytes) != 0) begin
      fault = 1;
      cause = load ? LK_CAUSE_LD_MISALIGN : LK_CAUSE_ST_MISALIGN;
      tval  = va;
    end else if (va[63:40] != 0) begin
      fault = 1;
      cause = load ? LK_CAUSE_LD_ACCESS : LK_CAUSE_ST_ACCESS;
      tval  = va;
    end else if (int'(va[2:0]) + bytes > 8 && upper[63:40] != 0) begin
      fault = 1;
      cause = load ? LK_CAUSE_LD_ACCESS : LK_CAUSE_ST_ACCESS;
      tval  = upper;
    end
    return 1;
  endfunction
endclass

class lk_rvwmo;
  // RULES
  // These follow the RISC-V unprivileged specification, chapter "RVWMO Memory
  // Consistency Model" (section Definition of the RVWMO Memory Model, its
  // load value, atomicity and preserved program order rules), narrowed to what
  // the interface specification promises in its sections Memory model,
  // Forwarding, Line events and line searches, and Response timing.
  //
  // Cycles are lk_cycle values read at the clock edge that ends the cycle. A
  // load half reads in stage 3 of the final pass, which is the cycle before the
  // final writeback. The halves of a split load read in the two cycles before
  // it, and either half may go first.
  //
  // 1. Every byte has a history in coherence order. It starts with the value
  //    held in memory at reset, followed by each store buffer write into the L1
  //    in the order of dc_sb_wr_done and each outside write of the L2 model.
  // 2. A store buffer write done in cycle d is returned by every read from d+1.
  //    Its banks are written one at a time from the cycle before dc_sbw, so a
  //    read from dc_sbw+1 to d may return the old or the new value of a byte.
  //    An outside write in cycle w is returned from w, because the L1 holds no
  //    copy of the line by then.
  // 3. Take the youngest store of the load's own thread that is older than the
  //    load and covers the byte (STORE, AMO, or an SC that succeeded). If the
  //    read could not yet see its L1 write, the byte is that store's data
  //    (FWD_SQ or FWD_SB). Only a store whose L1 write was not yet seen by
  //    every read can be forwarded.
  // 4. Otherwise the byte is a history value that the read could see (HIT), and
  //    not older than the write of that own store.
  // 5. Stores of the other thread are seen only through their L1 write, and
  //    younger stores of the thread are never seen by the load.
  // 6. Loads of one thread to one byte never go backward in the history. The
  //    model checks loads at commit, in program order, against the newest
  //    entry returned by an older load. A forwarded value stands for the write
  //    of its store.
  // 7. A load younger than a completed FENCE, or than an LR, SC or AMO with aq,
  //    returns no entry older than the newest one that every read saw in the
  //    cycle that op performed (ready_cycle).
  // 8. Each half takes all its bytes from one source. HIT means both halves
  //    read the L1. FWD_SQ names the SQ entry of an older store of the thread
  //    that supplies a whole half by itself. FWD_SB means that committed stores
  //    supplied one half.
  // 9. LR returns the bytes current when it executes at the L1, and sets the
  //    thread's reservation. AMO returns the bytes just before its own write
  //    and writes op(old, rs2). SC may always fail, and succeeds only while the
  //    thread's reservation is on its line. The model clears a reservation at
  //    an SC of the thread, at a write of the other thread to the line and at
  //    an outside write to it. Snoops and evictions are not seen, so they make
  //    a failure legal but never required.
  // 10. A store buffer write of a thread carries that thread's committed stores
  //    to the line in commit order, up to the one with the entry's ROB id, and
  //    every byte of its mask holds the youngest of them. An LR, SC or AMO
  //    executes only as the oldest committed op of its thread not yet written,
  //    and a FENCE completes only once every older store is written.
  // 11. A violation can discard a load after its final writeback, so a load
  //    is checked at its commit, and a discarded load is never checked.
  // 12. With the bound on, a FENCE or acquire completes within order_bound
  //    cycles of being ready (see ORDERED COMPLETION BOUND).

  static lk_rvwmo inst;

  lk_mem mem;
  lk_rvwmo_fault_hook fault_hook;
  int slack = 0;  // cycles added on both sides of every read window
  int order_bound = 0;  // cycles from ready to ordered completion, 0 for no check
  int max_messages = 40;
  bit messages_as_errors = 1;  // a self-test clears it and counts errors itself

  // RESULTS
  int checked;
  int errors;
  int loads_hit;
  int loads_fwd_sq;
  int loads_fwd_sb;
  int loads_discarded;
  int replays;
  int faults_checked;
  int faults_unchecked;
  int lr_checked;
  int sc_success;
  int sc_failed;
  int amo_checked;
  int fences_checked;
  int order_waits_checked;
  int order_wait_max;
  int l1_writes;
  int outside_writes;
  int unknown_initial;

  // STATE
  lk_rvwmo_byte memory[bit [39:0]];
  bit [39:0] tracked_lines[$];
  lk_rvwmo_op ops[2][$];  // program order, from the oldest live op
  lk_rvwmo_op pending[2][$];  // committed, not yet written or executed, commit order
  longint next_seq[2];
  lk_rvwmo_floor floors[bit [40:0]];  // {thread, PA}
  lk_rvwmo_order orders[2][$];  // completed FENCE and acquire ops
  lk_rvwmo_sq_use sq_uses[int][$];
  bit sq_known;  // alloc_sq is called, so FWD_SQ entries can be checked
  bit resv_valid[2];
  bit [33:0] resv_line[2];
  longint write_start[bit [34:0]];  // {thread, line}: cycle of dc_sbw
  bit keep_write_events;
  bit [34:0] write_events[$];  // {thread, line} of each dc_sbw, for the testbench to take
  bit rob_given;
  int rob_thread;
  bit [7:0] rob_named;
  longint rob_cycle;

  function new(lk_mem mem);
    this.mem = mem;
    inst = this;
  endfunction

  // ORDERED COMPLETION BOUND
  // A FENCE or acquire waits only for the line searches of its thread that are
  // pending when it is ready, which is once its older stores are written for a
  // FENCE and once it has executed for an LR, SC or AMO. The probe queue holds at
  // most LK_PROBE_QUEUE events, because the event source waits while it is full.
  // A search starts at least one cycle after its event and takes three cycles
  // (filter probe, LQ CAM, report), as the store check does from S3 to S5. Served
  // in turn, the last pending search has reported LK_PROBE_QUEUE * 3 + 1 cycles
  // after the op became ready. The completion comes in the next cycle, or one
  // later when the other thread's completion of that cycle goes first.
  localparam int ORDER_SEARCH_CYCLES = 3;

  static function int spec_order_bound();
    return LK_PROBE_QUEUE * ORDER_SEARCH_CYCLES + 3;
  endfunction

  function void check_order_wait(lk_rvwmo_op op);
    longint waited;
    if (order_bound == 0 || !(op.kind == LK_KIND_FENCE || op.aq) || op.ready_cycle < 0) return;
    waited = lk_cycle - op.ready_cycle;
    order_waits_checked++;
    if (waited > order_wait_max) order_wait_max = int'(waited);
    if (waited > order_bound)
      fail($sformatf("%s completed %0d cycles after it was ready in cycle %0d, bound %0d",
                     op.name(), waited, op.ready_cycle, order_bound));
  endfunction

  // Committed FENCEs of the thread become ready once no older store is pending.
  function void fences_ready(int t);
    if (pending[t].size() != 0) return;
    foreach (ops[t][k])
    if (ops[t][k].kind == LK_KIND_FENCE && ops[t][k].committed && !ops[t][k].ord_done &&
        ops[t][k].ready_cycle < 0)
      ops[t][k].ready_cycle = lk_cycle;
  endfunction

  // HELPERS
  function void fail(string msg);
    errors++;
    if (errors > max_messages) return;
    if (messages_as_errors) $error("rvwmo cycle %0d: %s", lk_cycle, msg);
    else $display("rvwmo cycle %0d: %s", lk_cycle, msg);
  endfunction

  static function bit rob_at_or_after(bit [7:0] id, bit [7:0] ref_id);
    bit [7:0] diff = id - ref_id;
    return diff < 8'd128;
  endfunction

  function lk_rvwmo_byte memory_byte(bit [39:0] pa);
    lk_rvwmo_byte  b;
    lk_rvwmo_value v;
    if (memory.exists(pa)) return memory[pa];
    b = new();
    v = new();
    v.value = mem.read_byte(pa);
    b.history.push_back(v);
    memory[pa] = b;
    return b;
  endfunction

  // Entry k may be returned by a read in cycle r.
  function bit may_read(lk_rvwmo_byte b, int k, longint r);
    if (k > 0 && b.history[k].write.seen_from > r) return 0;
    if (k + 1 < b.history.size() && b.history[k+1].write.seen_by_all <= r) return 0;
    return 1;
  endfunction

  // Newest entry that every read in cycle r returns.
  function int seen_by_all_at(lk_rvwmo_byte b, longint r);
    for (int k = b.history.size() - 1; k > 0; k--)
    if (b.history[k].write.seen_by_all <= r) return k;
    return 0;
  endfunction

  function lk_rvwmo_op find_live(int t, bit [7:0] rob);
    for (int i = ops[t].size() - 1; i >= 0; i--)
    if (!ops[t][i].committed && ops[t][i].rob == rob) return ops[t][i];
    return null;
  endfunction

  function lk_rvwmo_op find_ordered(int t, bit [7:0] rob);
    for (int i = 0; i < ops[t].size(); i++)
    if (ops[t][i].committed && !ops[t][i].ord_done && ops[t][i].rob == rob &&
        ops[t][i].kind != LK_KIND_LOAD && ops[t][i].kind != LK_KIND_STORE)
      return ops[t][i];
    return null;
  endfunction

  function void set_bytes(lk_rvwmo_op op, bit [63:0] va, bit [39:0] pa, bit [39:0] pa_next_page,
                          int size);
    op.va = va;
    op.bytes = 1 << size;
    op.has_addr = 1;
    op.addr_cycle = lk_cycle;
    for (int i = 0; i < op.bytes; i++) begin
      int offset = int'(va[11:0]) + i;
      if (offset < 4096) op.byte_pa[i] = pa + i;
      else op.byte_pa[i] = {pa_next_page[39:12], 12'(offset - 4096)};
      op.byte_written[i] = 0;
    end
  endfunction

  // Youngest own op older than seq that writes the byte.
  function lk_rvwmo_op own_store(int t, longint seq, bit [39:0] pa, output int i);
    for (int k = ops[t].size() - 1; k >= 0; k--) begin
      lk_rvwmo_op s = ops[t][k];
      if (s.seq >= seq || !s.writes_memory()) continue;
      i = s.byte_of(pa);
      if (i >= 0) return s;
    end
    i = -1;
    return null;
  endfunction

  function longint fence_cycle(int t, longint seq, output bit found);
    found = 0;
    for (int k = orders[t].size() - 1; k >= 0; k--)
    if (orders[t][k].seq < seq) begin
      found = 1;
      return orders[t][k].cycle;
    end
    return 0;
  endfunction

  // Lowest history entry a load of thread t may still return for the byte,
  // or -2 when only a forward from a pending own store remains.
  function int floor_of(int t, bit [39:0] pa);
    lk_rvwmo_floor f;
    int index;
    if (!floors.exists({t[0], pa})) return -1;
    f = floors[{t[0], pa}];
    index = f.index;
    if (f.store != null) begin
      if (!f.store.byte_written[f.store_byte]) return -2;
      if (f.store.byte_index[f.store_byte] > index) index = f.store.byte_index[f.store_byte];
    end
    return index;
  endfunction

  function void raise_floor(int t, bit [39:0] pa, int index, lk_rvwmo_op store, int store_byte);
    lk_rvwmo_floor f;
    if (!floors.exists({t[0], pa})) begin
      f = new();
      floors[{t[0], pa}] = f;
    end
    f = floors[{t[0], pa}];
    if (store != null) begin
      f.store = store;
      f.store_byte = store_byte;
    end
    if (index > f.index) f.index = index;
  endfunction

  // LOAD HALVES
  // A half read in cycle r from the L1: every byte must be an entry that the read
  // could return, at or above the floors, with any older own store already seen.
  function bit half_from_l1(lk_rvwmo_op l, int first, int last, longint r, ref int chosen[8],
                            input bit explain, ref string why);
    bit ok = 1;
    bit found;
    longint ordered = fence_cycle(l.thread, l.seq, found);
    for (int i = first; i <= last; i++) begin
      bit [39:0] pa = l.byte_pa[i];
      bit [7:0] value = l.wb_data[8*i+:8];
      lk_rvwmo_byte b = memory_byte(pa);
      int low = floor_of(l.thread, pa);
      int si;
      lk_rvwmo_op s = own_store(l.thread, l.seq, pa, si);
      bit hit = 0;
      if (found && seen_by_all_at(b, ordered) > low) low = seen_by_all_at(b, ordered);
      if (s != null) begin
        if (!s.byte_written[si] || s.byte_write[si].seen_from > r) begin
          if (explain)
            why = {
              why,
              $sformatf(
                  " byte %0d (pa 0x%010h) read 0x%02h from the L1 but the older %s holding 0x%02h was not yet written;",
                  i,
                  pa,
                  value,
                  s.name(),
                  s.byte_value(
                      si
                  )
              )
            };
          ok = 0;
          continue;
        end
        if (s.byte_index[si] > low) low = s.byte_index[si];
      end
      if (low == -2) begin
        if (explain)
          why = {
            why,
            $sformatf(
                " byte %0d (pa 0x%010h) read the L1 after an older load forwarded a store not yet written;",
                i,
                pa
            )
          };
        ok = 0;
        continue;
      end
      for (int k = (low < 0 ? 0 : low); k < b.history.size(); k++) begin
        if (!may_read(b, k, r)) continue;
        if (b.history[k].value == value || b.history[k].unknown) begin
          chosen[i] = k;
          hit = 1;
          break;
        end
      end
      if (!hit) begin
        ok = 0;
        if (explain) begin
          string legal = "";
          for (int k = (low < 0 ? 0 : low); k < b.history.size(); k++)
          if (may_read(b, k, r)) legal = {legal, $sformatf(" 0x%02h", b.history[k].value)};
          why = {
            why,
            $sformatf(
                " byte %0d (pa 0x%010h) read 0x%02h in cycle %0d, legal from the L1:%s (floor entry %0d of %0d);",
                i,
                pa,
                value,
                r,
                legal,
                low,
                b.history.size()
            )
          };
        end
      end
    end
    return ok;
  endfunction

  // A half read in cycle r by forwarding: every byte from the youngest older
  // own store, which has its data and whose L1 write not every read saw yet.
  function bit half_forwarded(lk_rvwmo_op l, int first, int last, longint r,
                              ref lk_rvwmo_op source[8], ref int source_byte[8], input bit explain,
                              ref string why);
    bit ok = 1;
    bit found;
    longint ordered = fence_cycle(l.thread, l.seq, found);
    for (int i = first; i <= last; i++) begin
      bit [39:0] pa = l.byte_pa[i];
      bit [7:0] value = l.wb_data[8*i+:8];
      int si;
      lk_rvwmo_op s = own_store(l.thread, l.seq, pa, si);
      int low = floor_of(l.thread, pa);
      source[i] = s;
      source_byte[i] = si;
      if (s == null) begin
        if (explain) why = {why, $sformatf(" byte %0d has no older own store;", i)};
        ok = 0;
        continue;
      end
      if (s.is_atomic() || !s.has_data || s.data_cycle >= r) begin
        if (explain)
          why = {
            why, $sformatf(" byte %0d cannot forward from %s (atomic or no data);", i, s.name())
          };
        ok = 0;
        continue;
      end
      if (s.byte_written[si] && s.byte_write[si].seen_by_all <= r) begin
        if (explain)
          why = {
            why,
            $sformatf(
                " byte %0d forwarded from %s after its L1 write was seen by every read;",
                i,
                s.name()
            )
          };
        ok = 0;
        continue;
      end
      if (s.byte_value(si) != value) begin
        if (explain)
          why = {
            why,
            $sformatf(
                " byte %0d (pa 0x%010h) is 0x%02h, the older %s holds 0x%02h;",
                i,
                pa,
                value,
                s.name(),
                s.byte_value(
                    si
                )
            )
          };
        ok = 0;
        continue;
      end
      if (s.byte_written[si]) begin
        lk_rvwmo_byte b = memory_byte(pa);
        if (found && seen_by_all_at(b, ordered) > low) low = seen_by_all_at(b, ordered);
        if (s.byte_index[si] < low) begin
          if (explain)
            why = {
              why,
              $sformatf(
                  " byte %0d forwarded %s, older in the history than entry %0d already ordered;",
                  i,
                  s.name(),
                  low
              )
            };
          ok = 0;
        end
      end
    end
    return ok;
  endfunction

  // Stores that held SQ entry sq while a half of the load could read it,
  // taken at the writeback because the entry may pass through several stores
  // before the load commits.
  function void name_stores(lk_rvwmo_op l);
    if (!sq_uses.exists(l.fwd_sq)) return;
    for (int k = 0; k < sq_uses[l.fwd_sq].size(); k++) begin
      longint ended = k + 1 < sq_uses[l.fwd_sq].size() ? sq_uses[l.fwd_sq][k+1].cycle : l.wb_cycle;
      if (sq_uses[l.fwd_sq][k].cycle < l.wb_cycle - 1 && ended >= l.wb_cycle - 6)
        l.named.push_back(sq_uses[l.fwd_sq][k].op);
    end
  endfunction

  function bit named_store(lk_rvwmo_op l, lk_rvwmo_op s);
    if (!sq_known) return 1;
    foreach (l.named[k]) if (l.named[k] == s) return 1;
    return 0;
  endfunction

  function void check_load(lk_rvwmo_op l);
    int first[2];
    int last[2];
    int halves;
    longint reads[$];
    bit l1_ok[2];
    bit fwd_ok[2];
    bit fwd_committed[2];
    bit fwd_named[2];
    int l1_chosen[2][8];
    lk_rvwmo_op fwd_source[2][8];
    int fwd_byte[2][8];
    bit use_l1[2] = '{1, 1};
    string why = "";
    bit pass;
    bit [63:0] ext;

    if (!l.has_wb) begin
      fail($sformatf("%s committed without a final writeback", l.name()));
      return;
    end
    if (l.outcome == LK_OUT_EXCEPT) begin
      fail($sformatf("%s committed after its exception", l.name()));
      return;
    end
    if (!l.has_addr) begin
      fail($sformatf("%s committed without an issue", l.name()));
      return;
    end
    checked++;

    // Extension above the loaded bytes
    ext = l.wb_data;
    if (l.bytes < 8) begin
      bit top = l.wb_data[8*l.bytes-1];
      for (int i = 8 * l.bytes; i < 64; i++) ext[i] = l.sign ? top : 1'b0;
    end
    if (ext != l.wb_data)
      fail($sformatf(
           "%s va 0x%016h returned 0x%016h, wrongly extended (expected 0x%016h)",
           l.name(),
           l.va,
           l.wb_data,
           ext
           ));

    // Halves and read cycles
    if (l.split()) begin
      halves   = 2;
      first[0] = 0;
      last[0]  = 7 - int'(l.va[2:0]);
      first[1] = last[0] + 1;
      last[1]  = l.bytes - 1;
      for (longint r = l.wb_cycle - 2 - slack; r <= l.wb_cycle - 1 + slack; r++) reads.push_back(r);
    end else begin
      halves   = 1;
      first[0] = 0;
      last[0]  = l.bytes - 1;
      for (longint r = l.wb_cycle - 1 - slack; r <= l.wb_cycle - 1 + slack; r++) reads.push_back(r);
    end

    for (int h = 0; h < halves; h++) begin
      l1_ok[h] = 0;
      fwd_ok[h] = 0;
      fwd_committed[h] = 0;
      fwd_named[h] = 0;
      foreach (reads[k]) begin
        int chosen[8];
        lk_rvwmo_op source[8];
        int source_byte[8];
        string unused = "";
        if (!l1_ok[h] && half_from_l1(l, first[h], last[h], reads[k], chosen, 0, unused)) begin
          l1_ok[h] = 1;
          l1_chosen[h] = chosen;
        end
        if (half_forwarded(l, first[h], last[h], reads[k], source, source_byte, 0, unused)) begin
          bit committed = 1;
          bit single = l.outcome == LK_OUT_FWD_SQ;
          for (int i = first[h]; i <= last[h]; i++) begin
            if (!source[i].committed || source[i].commit_cycle >= reads[k]) committed = 0;
            if (source[i] != source[first[h]]) single = 0;
          end
          if (single && !named_store(l, source[first[h]])) single = 0;
          if (!fwd_ok[h] || (committed && !fwd_committed[h]) || (single && !fwd_named[h])) begin
            fwd_ok[h] = 1;
            fwd_source[h] = source;
            fwd_byte[h] = source_byte;
            fwd_committed[h] = fwd_committed[h] | committed;
            fwd_named[h] = fwd_named[h] | single;
          end
        end
      end
    end

    // Sources against the outcome
    pass = 0;
    case (l.outcome)
      LK_OUT_HIT: begin
        loads_hit++;
        pass = 1;
        for (int h = 0; h < halves; h++) begin
          pass &= l1_ok[h];
          use_l1[h] = 1;
        end
      end
      LK_OUT_FWD_SQ: begin
        loads_fwd_sq++;
        for (int h = 0; h < halves; h++) begin
          int o = halves - 1 - h;
          if (fwd_named[h] && (halves == 1 || l1_ok[o] || fwd_ok[o])) begin
            pass = 1;
            use_l1[h] = 0;
            if (halves == 2) use_l1[o] = !fwd_ok[o];
          end
        end
      end
      LK_OUT_FWD_SB: begin
        loads_fwd_sb++;
        for (int h = 0; h < halves; h++) begin
          int o = halves - 1 - h;
          if (fwd_ok[h] && fwd_committed[h] && (halves == 1 || l1_ok[o] || fwd_ok[o])) begin
            pass = 1;
            use_l1[h] = 0;
            if (halves == 2) use_l1[o] = !fwd_ok[o];
          end
        end
      end
      default: fail($sformatf("%s final writeback has outcome %0d", l.name(), l.outcome));
    endcase

    if (!pass) begin
      string outcomes[5] = '{"hit", "fwd=sq", "fwd=sb", "replay", "except"};
      why = "";
      for (int h = 0; h < halves; h++)
      foreach (reads[k]) begin
        int chosen[8];
        lk_rvwmo_op source[8];
        int source_byte[8];
        why = {why, $sformatf(" [half %0d, read %0d, L1]", h, reads[k])};
        void'(half_from_l1(l, first[h], last[h], reads[k], chosen, 1, why));
        if (l.outcome != LK_OUT_HIT) begin
          why = {why, $sformatf(" [half %0d, read %0d, forward]", h, reads[k])};
          void'(half_forwarded(l, first[h], last[h], reads[k], source, source_byte, 1, why));
        end
      end
      if (l.outcome == LK_OUT_FWD_SQ && sq_known) begin
        why = {why, $sformatf(" [SQ entry %0d held", l.fwd_sq)};
        foreach (l.named[k]) why = {why, " ", l.named[k].name()};
        why = {why, "]"};
      end
      fail($sformatf(
           "%s va 0x%016h pa 0x%010h size %0d: final writeback in cycle %0d %s%s data 0x%016h is not legal:%s",
           l.name(),
           l.va,
           l.byte_pa[0],
           l.bytes,
           l.wb_cycle,
           outcomes[l.outcome],
           l.outcome == LK_OUT_FWD_SQ ? $sformatf(
               "%0d", l.fwd_sq
           ) : "",
           l.wb_data,
           why
           ));
      return;
    end

    // Coherence floors
    for (int h = 0; h < halves; h++)
    for (int i = first[h]; i <= last[h]; i++) begin
      if (use_l1[h]) raise_floor(l.thread, l.byte_pa[i], l1_chosen[h][i], null, 0);
      else raise_floor(l.thread, l.byte_pa[i], -1, fwd_source[h][i], fwd_byte[h][i]);
    end
  endfunction

  // RETIRING OPS
  // An op leaves the front of its thread's list once nothing can depend on it.
  function void retire(int t);
    while (ops[t].size() > 0) begin
      lk_rvwmo_op f = ops[t][0];
      longint horizon = lk_cycle;
      if (!f.committed) break;
      if (f.kind != LK_KIND_LOAD && f.kind != LK_KIND_STORE && !f.ord_done) break;
      if (f.writes_memory()) begin
        if (!f.all_written()) break;
        for (int k = 0; k < ops[t].size(); k++)
        if (!ops[t][k].committed) begin
          horizon = ops[t][k].alloc_cycle;
          break;
        end
        for (int i = 0; i < f.bytes; i++) if (f.byte_write[i].seen_by_all > horizon) return;
      end
      void'(ops[t].pop_front());
    end
  endfunction

  // CONTRACT
  function void reset();
    lk_rvwmo_op empty[$];
    for (int t = 0; t < 2; t++) begin
      ops[t] = empty;
      pending[t].delete();
      orders[t].delete();
      resv_valid[t] = 0;
    end
    floors.delete();
    sq_uses.delete();
    write_start.delete();
    memory.delete();
    rob_given = 0;
    foreach (tracked_lines[k]) track_line(tracked_lines[k]);
  endfunction

  function void alloc(int t, bit [7:0] rob, int kind, int amo_op, bit aq, bit rl);
    lk_rvwmo_op op = new();
    op.thread = t;
    op.rob = rob;
    op.seq = next_seq[t]++;
    op.kind = kind;
    op.amo_op = amo_op;
    op.aq = aq;
    op.rl = rl;
    op.alloc_cycle = lk_cycle;
    if (find_live(t, rob) != null) fail($sformatf("t%0d rob=0x%02h allocated while live", t, rob));
    ops[t].push_back(op);
  endfunction

  // The SQ entry given to a store-kind op, from alloc_sq.
  function void alloc_sq(int t, bit [7:0] rob, int sq);
    lk_rvwmo_sq_use u = new();
    u.cycle = lk_cycle;
    u.op = find_live(t, rob);
    if (u.op == null) begin
      fail($sformatf("alloc_sq for unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    sq_known = 1;
    sq_uses[sq].push_back(u);
    if (sq_uses[sq].size() > 4) void'(sq_uses[sq].pop_front());
  endfunction

  function void load_addr(int t, bit [7:0] rob, bit [63:0] va, bit [39:0] pa,
                          bit [39:0] pa_next_page, int size, bit sign);
    lk_rvwmo_op op = find_live(t, rob);
    if (op == null || op.kind != LK_KIND_LOAD) begin
      fail($sformatf("load issue for unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    set_bytes(op, va, pa, pa_next_page, size);
    op.sign = sign;

    // Take the bytes' memory value now, ahead of any later outside write that
    // the testbench may report only after this load is checked.
    for (int i = 0; i < op.bytes; i++) void'(memory_byte(op.byte_pa[i]));
  endfunction

  function void store_addr(int t, bit [7:0] rob, bit [63:0] va, bit [39:0] pa,
                           bit [39:0] pa_next_page, int size);
    lk_rvwmo_op op = find_live(t, rob);
    if (op == null || op.kind == LK_KIND_LOAD || op.kind == LK_KIND_FENCE) begin
      fail($sformatf("store address for unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    set_bytes(op, va, pa, pa_next_page, size);
  endfunction

  function void store_data(int t, bit [7:0] rob, bit [63:0] data);
    lk_rvwmo_op op = find_live(t, rob);
    if (op == null) begin
      fail($sformatf("store data for unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    op.has_data = 1;
    op.data = data;
    op.data_cycle = lk_cycle;
  endfunction

  function void check_fault(lk_rvwmo_op op, bit except, int cause, bit [63:0] tval);
    bit fault;
    int want_cause;
    bit [63:0] want_tval;
    if (fault_hook == null || !op.has_addr || !fault_hook.predict(
            op.thread, op.kind, op.va, $clog2(op.bytes), fault, want_cause, want_tval
        )) begin
      if (except) faults_unchecked++;
      return;
    end
    if (except) faults_checked++;
    if (fault != except)
      fail($sformatf("%s va 0x%016h: exception %0d, expected %0d", op.name(), op.va, except, fault
           ));
    else if (fault && (cause != want_cause || tval != want_tval))
      fail($sformatf(
           "%s va 0x%016h: cause %0d tval 0x%016h, expected cause %0d tval 0x%016h",
           op.name(),
           op.va,
           cause,
           tval,
           want_cause,
           want_tval
           ));
  endfunction

  function void load_wb(int t, bit [7:0] rob, int outcome, bit [63:0] data, int fwd_sq, int cause,
                        bit [63:0] tval);
    lk_rvwmo_op op = find_live(t, rob);
    if (outcome == LK_OUT_REPLAY) begin
      replays++;
      return;
    end
    if (op == null || op.kind != LK_KIND_LOAD) begin
      fail($sformatf("final writeback for unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    if (op.has_wb) fail($sformatf("%s has a second final writeback", op.name()));
    op.has_wb   = 1;
    op.outcome  = outcome;
    op.wb_data  = data;
    op.fwd_sq   = fwd_sq;
    op.wb_cycle = lk_cycle;
    if (outcome == LK_OUT_FWD_SQ) name_stores(op);
    check_fault(op, outcome == LK_OUT_EXCEPT, cause, tval);
  endfunction

  function void store_complete(int t, bit [7:0] rob, bit except, int cause, bit [63:0] tval);
    lk_rvwmo_op op = find_live(t, rob);
    if (op == null) begin
      fail($sformatf("store complete for unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    op.stc_done = 1;
    op.except   = except;
    check_fault(op, except, cause, tval);
  endfunction

  function void commit(int t, bit [7:0] rob);
    lk_rvwmo_op op = find_live(t, rob);
    if (op == null) begin
      fail($sformatf("commit of unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    op.committed = 1;
    op.commit_cycle = lk_cycle;
    case (op.kind)
      LK_KIND_LOAD:  check_load(op);
      LK_KIND_FENCE: fences_ready(t);
      default: begin
        if (op.except || !op.has_addr)
          fail($sformatf("%s committed without its address or after an exception", op.name()));
        else pending[t].push_back(op);
      end
    endcase
    retire(t);
  endfunction

  function void flush(int t, bit [7:0] rob);
    lk_rvwmo_op kept[$];
    for (int i = 0; i < ops[t].size(); i++) begin
      if (!ops[t][i].committed && rob_at_or_after(ops[t][i].rob, rob)) begin
        if (ops[t][i].kind == LK_KIND_LOAD) loads_discarded++;
      end else kept.push_back(ops[t][i]);
    end
    ops[t] = kept;
  endfunction

  // Cycle of dc_sbw, the first bank of a store buffer write into the L1.
  function void l1_write_start(int t, bit [39:0] line_pa);
    write_start[{t[0], line_pa[39:6]}] = lk_cycle;
    if (keep_write_events) write_events.push_back({t[0], line_pa[39:6]});
  endfunction

  // ROB id of the store buffer entry whose write l1_write reports next.
  function void l1_write_rob(int t, bit [7:0] rob);
    rob_given  = 1;
    rob_thread = t;
    rob_named  = rob;
    rob_cycle  = lk_cycle;
  endfunction

  // A store buffer write done in cycle d is seen by every read from d+1, an
  // outside write from its own cycle.
  function lk_rvwmo_write append(int t, bit [39:0] pa, bit [7:0] value, longint cycle,
                                 longint seen_from, ref int index);
    lk_rvwmo_byte  b = memory_byte(pa);
    lk_rvwmo_value v = new();
    lk_rvwmo_write last = b.history[b.history.size()-1].write;
    if (last != null && last.cycle == cycle && (last.thread < 0) != (t < 0))
      fail($sformatf("pa 0x%010h written from the L1 and from outside in cycle %0d", pa, cycle));
    v.value = value;
    v.write = new();
    v.write.thread = t;
    v.write.cycle = cycle;
    v.write.seen_from = seen_from;
    v.write.seen_by_all = t < 0 ? cycle : cycle + 1;
    b.history.push_back(v);
    index = b.history.size() - 1;
    return v.write;
  endfunction

  function bit [63:0] amo_result(int op, bit word, bit [63:0] old, bit [63:0] rs2);
    bit [63:0] a = word ? {{32{old[31]}}, old[31:0]} : old;
    bit [63:0] b = word ? {{32{rs2[31]}}, rs2[31:0]} : rs2;
    bit [63:0] ua = word ? {32'd0, old[31:0]} : old;
    bit [63:0] ub = word ? {32'd0, rs2[31:0]} : rs2;
    case (op)
      LK_AMO_SWAP: return rs2;
      LK_AMO_ADD:  return old + rs2;
      LK_AMO_XOR:  return old ^ rs2;
      LK_AMO_AND:  return old & rs2;
      LK_AMO_OR:   return old | rs2;
      LK_AMO_MIN:  return $signed(a) < $signed(b) ? old : rs2;
      LK_AMO_MAX:  return $signed(a) > $signed(b) ? old : rs2;
      LK_AMO_MINU: return ua < ub ? old : rs2;
      LK_AMO_MAXU: return ua > ub ? old : rs2;
      default:     return rs2;
    endcase
  endfunction

  function void execute_atomic(lk_rvwmo_op a, bit [33:0] line, bit [63:0] byte_mask,
                               bit [511:0] data, longint seen_from);
    int t = a.thread;
    bit [63:0] old = 0;
    bit [63:0] rs2 = a.data;
    bit [63:0] result;
    int index;
    if (pending[t].size() == 0 || pending[t][0] != a)
      fail($sformatf("%s executed while an older store of its thread was not yet written", a.name()
           ));
    for (int i = 0; i < a.bytes; i++) begin
      lk_rvwmo_byte b = memory_byte(a.byte_pa[i]);
      if (a.byte_pa[i][39:6] != line)
        fail($sformatf("%s executed on line 0x%09h, not its own", a.name(), line));
      a.old_index[i] = b.history.size() - 1;
      old[8*i+:8] = b.history[b.history.size()-1].value;
    end
    a.old_value   = old;
    a.executed    = 1;
    a.ready_cycle = lk_cycle;
    case (a.kind)
      LK_KIND_LR: begin
        if (byte_mask != 0) fail($sformatf("%s wrote the L1", a.name()));
        resv_valid[t] = 1;
        resv_line[t]  = line;
      end
      LK_KIND_SC: begin
        a.sc_success = byte_mask != 0;
        if (a.sc_success && !(resv_valid[t] && resv_line[t] == line))
          fail($sformatf("%s wrote without a reservation on its line", a.name()));
        resv_valid[t] = 0;
      end
      default: begin
        result = amo_result(a.amo_op, a.bytes == 4, old, rs2);
        for (int i = 0; i < a.bytes; i++) a.result[i] = result[8*i+:8];
        if (byte_mask == 0) fail($sformatf("%s did not write the L1", a.name()));
      end
    endcase
    if (byte_mask != 0) begin
      for (int i = 0; i < a.bytes; i++) begin
        int offset = a.byte_pa[i][5:0];
        bit [7:0] want = a.kind == LK_KIND_AMO ? a.result[i] : rs2[8*i+:8];
        if (!byte_mask[offset] || data[8*offset+:8] != want)
          fail($sformatf(
               "%s wrote 0x%02h (mask %0d) at pa 0x%010h, expected 0x%02h from old 0x%016h",
               a.name(),
               data[8*offset+:8],
               byte_mask[offset],
               a.byte_pa[i],
               want,
               old
               ));
      end
    end
    for (int offset = 0; offset < 64; offset++) begin
      int i = a.byte_of({line, 6'(offset)});
      if (!byte_mask[offset]) continue;
      if (i < 0) begin
        lk_rvwmo_byte b = memory_byte({line, 6'(offset)});
        if (b.history[b.history.size()-1].value != data[8*offset+:8])
          fail($sformatf(
               "%s changed byte %0d of line 0x%09h outside its access", a.name(), offset, line));
        continue;
      end
      a.byte_write[i] = append(t, a.byte_pa[i], data[8*offset+:8], lk_cycle, seen_from, index);
      a.byte_index[i] = index;
    end
    for (int i = 0; i < a.bytes; i++) begin
      if (a.writes_memory() && a.byte_write[i] == null) begin
        a.byte_write[i] = append(t, a.byte_pa[i], a.byte_value(i), lk_cycle, seen_from, index);
        a.byte_index[i] = index;
      end
      a.byte_written[i] = 1;
    end
    if (pending[t].size() != 0 && pending[t][0] == a) void'(pending[t].pop_front());
    else begin
      lk_rvwmo_op left[$];
      for (int k = 0; k < pending[t].size(); k++)
      if (pending[t][k] != a) left.push_back(pending[t][k]);
      pending[t] = left;
    end
    fences_ready(t);
  endfunction

  // A write carries the thread's pending stores to its line in commit order,
  // or executes the atomic at the head of the thread's pending ops.
  function void l1_write(int t, bit [39:0] line_pa, bit [63:0] byte_mask, bit [511:0] data);
    bit [33:0] line = line_pa[39:6];
    longint seen_from = lk_cycle + 1;
    lk_rvwmo_op run[$];
    int take = -1;
    bit [63:0] covered;
    bit [7:0] want[64];
    lk_rvwmo_op carrier[64];
    bit fits;
    bit [63:0] prefix_covered;
    bit [7:0] prefix_want[64];
    lk_rvwmo_op prefix_carrier[64];
    bit prefix_fits;
    int index;

    if (rob_given && (rob_thread != t || rob_cycle != lk_cycle)) rob_given = 0;
    if (write_start.exists({t[0], line})) begin
      if (write_start[{t[0], line}] <= lk_cycle) seen_from = write_start[{t[0], line}] + 1;
      write_start.delete({t[0], line});
    end
    if (byte_mask != 0) l1_writes++;

    // Other thread's reservation
    if (byte_mask != 0 && resv_valid[1-t] && resv_line[1-t] == line) resv_valid[1-t] = 0;

    for (int k = 0; k < pending[t].size(); k++) begin
      lk_rvwmo_op s = pending[t][k];
      bit on_line = 0;
      for (int i = 0; i < s.bytes; i++)
      if (s.byte_pa[i][39:6] == line && !s.byte_written[i]) on_line = 1;
      if (s.is_atomic()) begin
        if (run.size() == 0 && on_line) begin
          if (rob_given && rob_named != s.rob)
            fail($sformatf("t%0d write names rob=0x%02h, the atomic is %s", t, rob_named, s.name()
                 ));
          rob_given = 0;
          execute_atomic(s, line, byte_mask, data, seen_from);
          retire(t);
          return;
        end
        break;
      end
      if (on_line) run.push_back(s);
    end

    if (byte_mask == 0) begin
      fail($sformatf("t%0d wrote nothing into line 0x%09h and no atomic was pending", t, line));
      rob_given = 0;
      return;
    end

    // How many of the run the write carries: up to the named ROB id, else the
    // longest prefix that fits the mask. The core reuses the ROB id of a committed
    // op, so a store buffer entry that waits long for its line can share its id
    // with a younger committed store of the run. A named id found more than once
    // takes the longest prefix whose bytes and data the write matches, and the
    // longest prefix with that id when none does.
    fits = 0;
    for (int n = run.size(); n >= 1 && !fits; n--) begin
      if (rob_given && run[n-1].rob != rob_named) continue;
      prefix_covered = 0;
      for (int k = 0; k < n; k++)
      for (int i = 0; i < run[k].bytes; i++)
      if (run[k].byte_pa[i][39:6] == line) begin
        int offset = run[k].byte_pa[i][5:0];
        prefix_covered[offset] = 1;
        prefix_want[offset] = run[k].byte_value(i);
        prefix_carrier[offset] = run[k];
      end
      prefix_fits = prefix_covered == byte_mask;
      for (int offset = 0; offset < 64 && rob_given && prefix_fits; offset++)
      if (byte_mask[offset] && data[8*offset+:8] != prefix_want[offset]) prefix_fits = 0;
      if (!rob_given && !prefix_fits) continue;
      if (take < 0 || prefix_fits) begin
        take = n;
        fits = prefix_fits;
        covered = prefix_covered;
        want = prefix_want;
        carrier = prefix_carrier;
      end
    end
    rob_given = 0;
    if (take < 0) begin
      fail($sformatf(
           "t%0d wrote line 0x%09h mask 0x%016h, which no run of its committed stores covers",
           t,
           line,
           byte_mask
           ));
      take = 0;
      covered = 0;
    end else if (covered != byte_mask) begin
      fail($sformatf(
           "t%0d wrote line 0x%09h mask 0x%016h, its stores up to %s covered 0x%016h",
           t,
           line,
           byte_mask,
           run[take-1].name(),
           covered
           ));
    end

    for (int offset = 0; offset < 64; offset++) begin
      bit [39:0] pa = {line, 6'(offset)};
      lk_rvwmo_write w;
      if (!byte_mask[offset]) continue;
      if (covered[offset] && data[8*offset+:8] != want[offset])
        fail($sformatf(
             "t%0d wrote 0x%02h at pa 0x%010h, expected 0x%02h from %s",
             t,
             data[8*offset+:8],
             pa,
             want[offset],
             carrier[offset].name()
             ));
      w = append(t, pa, data[8*offset+:8], lk_cycle, seen_from, index);
      for (int k = 0; k < take; k++)
      for (int i = 0; i < run[k].bytes; i++)
      if (run[k].byte_pa[i] == pa) begin
        run[k].byte_written[i] = 1;
        run[k].byte_write[i]   = w;
        run[k].byte_index[i]   = index;
      end
    end
    for (int k = 0; k < take; k++)
    for (int i = 0; i < run[k].bytes; i++)
    if (run[k].byte_pa[i][39:6] == line && !run[k].byte_written[i]) begin
      fail($sformatf("t%0d write of line 0x%09h left out byte %0d of %s", t, line, i, run[k].name()
           ));
      run[k].byte_written[i] = 1;
      run[k].byte_write[i] =
          append(t, run[k].byte_pa[i], run[k].byte_value(i), lk_cycle, seen_from, index);
      run[k].byte_index[i] = index;
    end
    begin
      lk_rvwmo_op left[$];
      for (int k = 0; k < pending[t].size(); k++)
      if (!pending[t][k].all_written()) left.push_back(pending[t][k]);
      pending[t] = left;
    end
    fences_ready(t);
    retire(t);
  endfunction

  function void outside_write(lk_outside_write w);
    int index;
    outside_writes++;
    for (int i = 0; i < 8; i++) begin
      bit [39:0] pa = w.pa + i;
      if (!w.mask[i]) continue;
      if (!memory.exists(pa)) begin
        lk_rvwmo_byte b = memory_byte(pa);
        if (b.history[0].value == w.data[8*i+:8]) begin
          b.history[0].unknown = 1;
          unknown_initial++;
        end
      end
      void'(append(-1, pa, w.data[8*i+:8], w.cycle, w.cycle, index));
    end
    for (int t = 0; t < 2; t++) if (resv_valid[t] && resv_line[t] == w.pa[39:6]) resv_valid[t] = 0;
  endfunction

  // Keeps the line's bytes from reset on, so that an outside write finds its
  // old value. Call it for every line that outside writes may reach.
  function void track_line(bit [39:0] line_pa);
    bit known = 0;
    foreach (tracked_lines[k]) if (tracked_lines[k] == {line_pa[39:6], 6'd0}) known = 1;
    if (!known) tracked_lines.push_back({line_pa[39:6], 6'd0});
    for (int i = 0; i < 64; i++) void'(memory_byte({line_pa[39:6], 6'(i)}));
  endfunction

  function void record_order(lk_rvwmo_op op);
    lk_rvwmo_order o = new();
    o.seq   = op.seq;
    o.cycle = op.ready_cycle >= 0 ? op.ready_cycle : lk_cycle;
    orders[op.thread].push_back(o);
    if (orders[op.thread].size() > 8) void'(orders[op.thread].pop_front());
  endfunction

  function void ord(int t, bit [7:0] rob, bit [63:0] data);
    lk_rvwmo_op op = find_ordered(t, rob);
    bit [63:0] want;
    if (op == null) begin
      fail($sformatf("ordered completion of unknown t%0d rob=0x%02h", t, rob));
      return;
    end
    op.ord_done = 1;
    check_order_wait(op);
    case (op.kind)
      LK_KIND_FENCE: begin
        fences_checked++;
        if (data != 0) fail($sformatf("%s completed with data 0x%016h", op.name(), data));
        if (pending[t].size() != 0)
          fail(
              $sformatf(
              "%s completed while the older %s was not yet written", op.name(), pending[t][0].name()
              ));
        record_order(op);
      end
      LK_KIND_SC: begin
        if (!op.executed) fail($sformatf("%s completed before it executed", op.name()));
        if (op.sc_success) sc_success++;
        else sc_failed++;
        want = op.sc_success ? 0 : 1;
        if (data != want)
          fail($sformatf("%s returned %0d, its write says %0d", op.name(), data, want));
        if (op.aq) record_order(op);
      end
      default: begin
        if (!op.executed) begin
          fail($sformatf("%s completed before it executed", op.name()));
          retire(t);
          return;
        end
        if (op.kind == LK_KIND_LR) lr_checked++;
        else amo_checked++;
        want = op.bytes == 4 ? {{32{op.old_value[31]}}, op.old_value[31:0]} : op.old_value;
        if (data != want)
          fail($sformatf(
               "%s va 0x%016h returned 0x%016h, memory held 0x%016h when it executed",
               op.name(),
               op.va,
               data,
               want
               ));
        for (int i = 0; i < op.bytes; i++) begin
          int low = floor_of(t, op.byte_pa[i]);
          if (low >= 0 && op.old_index[i] < low)
            fail($sformatf(
                 "%s read pa 0x%010h older than an earlier load of its thread",
                 op.name(),
                 op.byte_pa[i]
                 ));
          raise_floor(t, op.byte_pa[i], op.old_index[i], null, 0);
        end
        if (op.aq) record_order(op);
      end
    endcase
    retire(t);
  endfunction

  function void report();
    $display(
        "rvwmo: %0d loads checked (%0d hit, %0d fwd=sq, %0d fwd=sb), %0d discarded, %0d replays",
        checked, loads_hit, loads_fwd_sq, loads_fwd_sb, loads_discarded, replays);
    $display("rvwmo: %0d LR, %0d SC succeeded, %0d SC failed, %0d AMO, %0d fences", lr_checked,
             sc_success, sc_failed, amo_checked, fences_checked);
    if (order_bound != 0)
      $display("rvwmo: %0d fence and acquire completions within %0d cycles of ready, longest %0d",
               order_waits_checked, order_bound, order_wait_max);
    $display("rvwmo: %0d L1 writes, %0d outside writes, %0d faults checked, %0d unchecked",
             l1_writes, outside_writes, faults_checked, faults_unchecked);
    if (!sq_known && loads_fwd_sq != 0)
      $display("rvwmo: SQ entries of FWD_SQ not checked, alloc_sq was never called");
    if (unknown_initial != 0)
      $display(
          "rvwmo: %0d bytes met an outside write before their value was known", unknown_initial
      );
    $display("rvwmo: %0d errors", errors);
    if (errors > 0) $error("rvwmo: %0d errors", errors);
  endfunction
endclass
