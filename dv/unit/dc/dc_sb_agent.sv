typedef enum int {
  SB_IDLE,
  SB_LOCKREQ,
  SB_LOCKWAIT,
  SB_OWNREQ,
  SB_OWNWAIT,
  SB_BACKOFF,
  SB_WRREADY,
  SB_WRSENT,
  SB_WRWAIT
} dc_sb_state_e;

typedef enum int {
  KIND_STORE,
  KIND_RMW,
  KIND_LR,
  KIND_SC
} dc_sb_kind_e;

class dc_sb_entry;
  int index;
  int serial;
  int thread;
  dc_sb_kind_e kind;
  bit [33:0] line;
  bit [63:0] mask;
  bit [511:0] data;
  int word;  // RMW, LR and SC
  bit [63:0] addend;
  int hold_cycles;
  dc_sb_state_e state;
  longint wake;
  longint lock_taken;
  longint write_taken;
  int write_delay;  // cycles between GRANT and the write
  bit [7:0] rd_banks;
  bit [7:0] wr_banks;
  bit [511:0] wr_data;
  bit sbw_seen;
  bit [63:0] read_value;  // LR and RMW result
endclass

class dc_sb_agent;
  `include "lk_defs.vh"

  virtual dc_if vif;
  dc_mem mem;
  dc_l2 l2;

  // SETTINGS
  int lock_gap_pct = 20;
  int write_delay_max = 4;
  int own_gap_pct = 10;
  bit quiet;

  dc_sb_entry entries[16];
  int serial;
  int lock_reg;
  int own_reg[2];  // pending ownership request of each thread
  int own_rr;
  int own_taken[2];
  int wr_reg;
  int own_out[bit [33:0]];
  int own_thread[bit [33:0]];

  // Locks and holds seen at the port, for the snoop and eviction checks.
  longint locked_from[bit [33:0]];
  bit hold_on[2];
  bit [33:0] hold_line[2];
  longint hold_start[2];
  longint hold_end[2];
  bit yielded_on[2];
  bit [33:0] yielded_line[2];
  longint ended_with_snoop[bit [33:0]];
  bit hold_snoop_q[2];

  int drains;
  int rmws;
  int lrs;
  int scs;  // SCs written inside their thread's hold
  int scs_past_snoop;  // of them, granted while a snoop of the line waited
  int leaving_answers;
  int notown_answers;

  function new(virtual dc_if vif, dc_mem mem, dc_l2 l2);
    this.vif = vif;
    this.mem = mem;
    this.l2 = l2;
    reset();
  endfunction

  function void reset();
    foreach (entries[i]) entries[i] = null;
    lock_reg = -1;
    own_reg = '{-1, -1};
    wr_reg = -1;
    own_out.delete();
    own_thread.delete();
    locked_from.delete();
    ended_with_snoop.delete();
    hold_on = '{0, 0};
    yielded_on = '{0, 0};
    hold_snoop_q = '{0, 0};
  endfunction

  function int live();
    int count = 0;
    foreach (entries[i]) if (entries[i] != null) count++;
    return count;
  endfunction

  function int own_pending();
    int count = 0;
    foreach (own_out[line]) count += own_out[line];
    foreach (entries[i]) if (entries[i] != null && entries[i].state == SB_OWNREQ) count++;
    return count;
  endfunction

  function dc_sb_entry new_entry(int thread, bit [33:0] line);
    foreach (entries[i])
    if (entries[i] == null) begin
      dc_sb_entry entry = new();
      entry.index = i;
      entry.serial = serial++;
      entry.thread = thread;
      entry.line = line;
      entry.state = SB_IDLE;
      entry.wake = dc_log::cycle;
      entry.write_delay = $urandom_range(1, write_delay_max);
      entries[i] = entry;
      return entry;
    end
    return null;
  endfunction

  function dc_sb_entry add_store(int thread, bit [33:0] line, bit [63:0] mask, bit [511:0] data);
    dc_sb_entry entry = new_entry(thread, line);
    if (entry == null) return null;
    entry.kind = KIND_STORE;
    entry.mask = mask;
    entry.data = data;
    for (int w = 0; w < 8; w++) begin
      if (mask[w*8+:8] != 0 && mask[w*8+:8] != 8'hff) entry.rd_banks[w] = 1;
      if (mask[w*8+:8] != 0) entry.wr_banks[w] = 1;
    end
    return entry;
  endfunction

  function dc_sb_entry add_random_store(int thread, bit [33:0] line);
    bit [63:0] mask = 0;
    bit [511:0] data;
    int words = $urandom_range(1, 3);
    for (int i = 0; i < 16; i++) data[i*32+:32] = $urandom();
    if ($urandom_range(0, 9) == 0) mask = '1;
    else
      for (int i = 0; i < words; i++) begin
        int w = $urandom_range(0, 7);
        case ($urandom_range(0, 3))
          0: mask[w*8+:8] = 8'hff;
          1: mask[w*8+:8] = 8'h1 << $urandom_range(0, 7);
          2: mask[w*8+:8] = 8'h3 << (2 * $urandom_range(0, 3));
          default: mask[w*8+:8] = $urandom_range(1, 254);
        endcase
      end
    return add_store(thread, line, mask, data);
  endfunction

  function dc_sb_entry add_rmw(int thread, bit [33:0] line, int word, bit [63:0] addend);
    dc_sb_entry entry = new_entry(thread, line);
    if (entry == null) return null;
    entry.kind = KIND_RMW;
    entry.word = word;
    entry.addend = addend;
    entry.rd_banks[word] = 1;
    entry.wr_banks[word] = 1;
    entry.mask[word*8+:8] = 8'hff;
    return entry;
  endfunction

  function dc_sb_entry add_lr(int thread, bit [33:0] line, int word, int hold_cycles);
    dc_sb_entry entry = new_entry(thread, line);
    if (entry == null) return null;
    entry.kind = KIND_LR;
    entry.word = word;
    entry.hold_cycles = hold_cycles;
    entry.rd_banks[word] = 1;
    return entry;
  endfunction

  function dc_sb_entry add_sc(int thread, bit [33:0] line, int word, bit [63:0] value);
    dc_sb_entry entry = new_entry(thread, line);
    if (entry == null) return null;
    entry.kind = KIND_SC;
    entry.word = word;
    entry.addend = value;
    entry.rd_banks[word] = 1;
    return entry;
  endfunction

  function bit line_busy(dc_sb_entry entry);
    foreach (entries[i]) begin
      dc_sb_entry other = entries[i];
      if (other == null || other == entry || other.line != entry.line) continue;
      if (other.serial < entry.serial) return 1;
      if (other.state inside {SB_LOCKREQ, SB_LOCKWAIT, SB_WRREADY, SB_WRSENT, SB_WRWAIT}) return 1;
    end
    return 0;
  endfunction

  function bit lr_blocked(dc_sb_entry entry);
    if (entry.kind != KIND_LR) return 0;
    for (int t = 0; t < 2; t++) if (yielded_on[t] && yielded_line[t] == entry.line) return 1;
    return 0;
  endfunction

  // Written doublewords of a write request: store bytes over the locked read.
  function bit pending_dword(bit [33:0] line, int word, output bit [63:0] value);
    foreach (entries[i]) begin
      dc_sb_entry entry = entries[i];
      if (entry != null && entry.line == line && entry.state == SB_WRWAIT && entry.wr_banks[word]) begin
        value = entry.wr_data[word*64+:64];
        return 1;
      end
    end
    return 0;
  endfunction

  function bit held(bit [33:0] line);
    for (int t = 0; t < 2; t++) if (hold_on[t] && hold_line[t] == line) return 1;
    return 0;
  endfunction

  function bit locked(bit [33:0] line);
    return locked_from.exists(line);
  endfunction

  // DRIVE
  function void drive();
    if (!vif.rst_n || quiet) begin
      vif.sb_dc_lock_valid = 0;
      vif.sb_dc_wr_valid = 0;
      vif.sb_own_valid = 0;
      vif.sb_dc_hold_valid = 0;
      return;
    end

    foreach (entries[i])
    if (entries[i] != null && entries[i].state == SB_BACKOFF && entries[i].wake <= dc_log::cycle)
      entries[i].state = SB_IDLE;

    if (lock_reg < 0 && $urandom_range(0, 99) >= lock_gap_pct) begin
      dc_sb_entry pick = null;
      foreach (entries[i]) begin
        dc_sb_entry entry = entries[i];
        if (entry == null || entry.state != SB_IDLE || entry.wake > dc_log::cycle) continue;
        if (line_busy(entry) || lr_blocked(entry)) continue;
        if (pick == null || entry.serial < pick.serial) pick = entry;
      end
      if (pick != null) begin
        pick.state = SB_LOCKREQ;
        lock_reg = pick.index;
      end
    end
    vif.sb_dc_lock_valid = lock_reg >= 0;
    if (lock_reg >= 0) begin
      vif.sb_dc_lock_entry = lock_reg;
      vif.sb_dc_lock_thread = entries[lock_reg].thread;
      vif.sb_dc_lock_sc = entries[lock_reg].kind == KIND_SC;
      vif.sb_dc_lock_line = entries[lock_reg].line;
      vif.sb_dc_lock_rd_banks = entries[lock_reg].rd_banks;
    end

    // Each thread keeps one pending request, and one is shown only while its thread's ready is
    // high, the threads in turn.
    for (int t = 0; t < 2; t++)
    if (own_reg[t] < 0 && $urandom_range(0, 99) >= own_gap_pct) begin
      foreach (entries[i]) begin
        dc_sb_entry entry = entries[i];
        bit sent = 0;
        if (entry == null || entry.state != SB_OWNREQ || entry.thread != t || i == own_reg[1-t]) continue;
        foreach (entries[j])
        if (entries[j] != null && entries[j].line == entry.line && entries[j].state == SB_OWNWAIT) sent = 1;
        if (sent) begin
          entry.state = SB_OWNWAIT;
          continue;
        end
        own_reg[t] = i;
        break;
      end
    end
    begin
      bit [1:0] can_show;
      int t;
      for (int k = 0; k < 2; k++) can_show[k] = own_reg[k] >= 0 && vif.dc_sb_own_ready[k];
      t = can_show == 2'b11 ? 1 - own_rr : can_show[1];
      vif.sb_own_valid = can_show != 0;
      if (can_show != 0) begin
        own_rr = t;
        vif.sb_own_thread = t;
        vif.sb_own_line = entries[own_reg[t]].line;
      end
    end

    if (wr_reg < 0) begin
      int outstanding = 0;
      foreach (entries[i]) if (entries[i] != null && entries[i].state == SB_WRWAIT) outstanding++;
      if (outstanding < 2)
        foreach (entries[i])
        if (entries[i] != null && entries[i].state == SB_WRREADY && entries[i].wake <= dc_log::cycle) begin
          entries[i].state = SB_WRSENT;
          wr_reg = i;
          break;
        end
    end
    vif.sb_dc_wr_valid = wr_reg >= 0;
    if (wr_reg >= 0) begin
      dc_sb_entry entry = entries[wr_reg];
      vif.sb_dc_wr_entry = wr_reg;
      vif.sb_dc_wr_thread = entry.thread;
      vif.sb_dc_wr_line = entry.line;
      vif.sb_dc_wr_banks = entry.wr_banks;
      vif.sb_dc_wr_mask = entry.mask;
      vif.sb_dc_wr_data = entry.wr_data;
    end

    for (int t = 0; t < 2; t++)
    if (hold_on[t] && dc_log::cycle >= hold_end[t]) begin
      if (hold_snoop_q[t] && !snoop_waits(hold_line[t]))
        l2.line_error(hold_line[t], $sformatf("hold of thread %0d on line %h ends with dc_sb_hold_snoop high and no snoop waiting for the line, so the line is yielded", t, hold_line[t]));
      end_hold(t);
    end
    vif.sb_dc_hold_valid = {hold_on[1], hold_on[0]};
    vif.sb_dc_hold_line = {hold_line[1], hold_line[0]};
  endfunction

  // SAMPLE
  function void sample();
    if (!vif.rst_n) return;

    for (int t = 0; t < 2; t++) begin
      bit [33:0] line = vif.sb_dc_hold_line[t*34+:34];
      if (vif.dc_sb_hold_snoop[t] && !(vif.sb_dc_hold_valid[t] && snoop_taken(line, 0)))
        l2.line_error(line, $sformatf("dc_sb_hold_snoop[%0d] without a snoop waiting for held line %h (hold %0d)", t,
                                      line, vif.sb_dc_hold_valid[t]));

      // A snoop cannot be answered while the hold lasts, so after a few cycles it must be waiting for it.
      if (!vif.dc_sb_hold_snoop[t] && vif.sb_dc_hold_valid[t] && hold_start[t] + 8 <= dc_log::cycle &&
          snoop_taken(line, 8))
        l2.line_error(line, $sformatf("dc_sb_hold_snoop[%0d] low while a snoop of held line %h waits", t, line));
      hold_snoop_q[t] = vif.dc_sb_hold_snoop[t];
    end

    if (vif.sb_dc_lock_valid && vif.dc_sb_lock_ready) begin
      entries[lock_reg].state = SB_LOCKWAIT;
      entries[lock_reg].lock_taken = dc_log::cycle;
      lock_reg = -1;
    end
    if (vif.sb_own_valid) begin
      int t = vif.sb_own_thread;
      dc_sb_entry entry = entries[own_reg[t]];
      entry.state = SB_OWNWAIT;
      own_out[entry.line] = own_out.exists(entry.line) ? own_out[entry.line] + 1 : 1;
      own_thread[entry.line] = entry.thread;
      own_reg[t] = -1;
      own_taken[t]++;
      l2.note(entry.line, "ownership request taken");
    end
    if (vif.sb_dc_wr_valid && vif.dc_sb_wr_ready) begin
      entries[wr_reg].state = SB_WRWAIT;
      entries[wr_reg].write_taken = dc_log::cycle;
      wr_reg = -1;
    end

    if (vif.dc_sb_lock_rsp_valid) take_lock_answer();

    if (vif.dc_sbw_valid) begin
      bit found = 0;
      foreach (entries[i]) begin
        dc_sb_entry entry = entries[i];
        if (found || entry == null || entry.state != SB_WRWAIT || entry.sbw_seen || entry.wr_banks == 0) continue;
        if (entry.line == vif.dc_sbw_line && entry.thread == vif.dc_sbw_thread &&
            entry.write_taken < dc_log::cycle) begin
          entry.sbw_seen = 1;
          found = 1;
        end
      end
      if (!found)
        dc_log::error($sformatf("dc_sbw for thread %0d line %h without a write under way", vif.dc_sbw_thread,
                                vif.dc_sbw_line));
    end

    if (vif.dc_sb_wr_done_valid) begin
      dc_sb_entry entry = entries[vif.dc_sb_wr_done_entry];
      if (entry == null || entry.state != SB_WRWAIT || entry.write_taken >= dc_log::cycle)
        dc_log::error($sformatf("dc_sb_wr_done for entry %0d, which has no write taken", vif.dc_sb_wr_done_entry));
      else begin
        if (entry.wr_banks != 0 && !entry.sbw_seen)
          dc_log::error($sformatf("write of entry %0d line %h done without dc_sbw", entry.index, entry.line));
        if (l2.line_of(entry.line).l1 != 2)
          dc_log::error($sformatf("write of line %h done while the L2 lists the L1 as no owner", entry.line));
        mem.drain_write(entry.line, entry.mask, entry.wr_data);
        l2.note(entry.line, $sformatf("write done entry %0d banks %b", entry.index, entry.wr_banks));
        locked_from.delete(entry.line);
        drains++;
        entries[entry.index] = null;
      end
    end

    if (vif.dc_sb_own_done_valid) begin
      bit [33:0] line = vif.dc_sb_own_done_line;
      if (!own_out.exists(line) || own_out[line] == 0)
        dc_log::error($sformatf("dc_sb_own_done for line %h without an ownership request", line));
      else begin
        own_out[line]--;
        if (own_out[line] == 0) own_out.delete(line);
        foreach (entries[i])
        if (entries[i] != null && entries[i].line == line && entries[i].state == SB_OWNWAIT)
          entries[i].state = SB_IDLE;
      end
      l2.note(line, "ownership done");
    end
  endfunction

  function bit snoop_taken(bit [33:0] line, int age);
    foreach (l2.snp_wait[i]) if (l2.snp_wait[i].line == line && l2.snp_wait[i].taken + age <= dc_log::cycle) return 1;
    return 0;
  endfunction

  function bit snoop_waits(bit [33:0] line);
    if (l2.snp_cur != null && l2.snp_cur.line == line) return 1;
    foreach (l2.snp_wait[i]) if (l2.snp_wait[i].line == line) return 1;
    return 0;
  endfunction

  function void take_lock_answer();
    dc_sb_entry entry = entries[vif.dc_sb_lock_rsp_entry];
    if (entry == null || entry.state != SB_LOCKWAIT || entry.lock_taken >= dc_log::cycle) begin
      dc_log::error($sformatf("lock answer for entry %0d, which has no lock request taken", vif.dc_sb_lock_rsp_entry));
      return;
    end
    l2.note(entry.line, $sformatf("lock answer %0d entry %0d", vif.dc_sb_lock_rsp_status, entry.index));
    case (vif.dc_sb_lock_rsp_status)
      2'd0: begin
        bit [511:0] line_data = mem.get_ref(entry.line);
        if (l2.line_of(entry.line).l1 != 2)
          dc_log::error($sformatf("lock GRANT for line %h (entry %0d) while the L2 lists the L1 as no owner",
                                  entry.line, entry.index));
        if (ended_with_snoop.exists(entry.line) && entry.lock_taken > ended_with_snoop[entry.line])
          dc_log::error($sformatf("lock GRANT for line %h after its LR hold ended with a snoop waiting", entry.line));
        for (int w = 0; w < 8; w++)
        if (entry.rd_banks[w]) begin
          bit [63:0] seen = vif.dc_sb_lock_rsp_data[w*64+:64];
          if (seen != line_data[w*64+:64])
            dc_log::error($sformatf("lock read of line %h word %0d (entry %0d): expected %h seen %h", entry.line,
                                    w, entry.index, line_data[w*64+:64], seen));
          line_data[w*64+:64] = seen;
        end
        locked_from[entry.line] = dc_log::cycle;
        entry.state = SB_WRREADY;
        entry.wake = dc_log::cycle + entry.write_delay;
        compose_write(entry, line_data);
      end
      2'd1: begin
        entry.state = SB_OWNREQ;
        notown_answers++;
      end
      2'd2: begin
        entry.state = SB_BACKOFF;
        entry.wake = dc_log::cycle + 7;
        leaving_answers++;
      end
      default: dc_log::error($sformatf("lock answer with reserved status %0d", vif.dc_sb_lock_rsp_status));
    endcase
  endfunction

  function void compose_write(dc_sb_entry entry, bit [511:0] line_data);
    case (entry.kind)
      KIND_STORE: begin
        entry.wr_data = line_data;
        for (int i = 0; i < 64; i++) if (entry.mask[i]) entry.wr_data[i*8+:8] = entry.data[i*8+:8];
      end
      KIND_RMW: begin
        entry.read_value = line_data[entry.word*64+:64];
        entry.wr_data = line_data;
        entry.wr_data[entry.word*64+:64] = entry.read_value + entry.addend;
        rmws++;
      end
      KIND_LR: begin
        entry.read_value = line_data[entry.word*64+:64];
        entry.wr_banks = 0;
        entry.mask = 0;
        entry.wake = dc_log::cycle + 1;
        start_hold(entry);
        lrs++;
      end
      // The hold of the SC's thread stands for its reservation. Only an SC inside it writes,
      // and it ends the hold as the store buffer does.
      KIND_SC: begin
        int t = entry.thread;
        entry.wr_data = line_data;
        entry.wake = dc_log::cycle + 1;
        if (hold_on[t] && hold_line[t] == entry.line) begin
          entry.wr_data[entry.word*64+:64] = entry.addend;
          entry.wr_banks[entry.word] = 1;
          entry.mask[entry.word*8+:8] = 8'hff;
          if (snoop_waits(entry.line)) scs_past_snoop++;
          scs++;
          end_hold(t);
        end
      end
      default: ;
    endcase
  endfunction

  // A hold that ends while a snoop waits for its line yields the line to the snoop.
  function void end_hold(int t);
    hold_on[t] = 0;
    if (hold_snoop_q[t]) begin
      yielded_on[t] = 1;
      yielded_line[t] = hold_line[t];
      if (snoop_waits(hold_line[t])) ended_with_snoop[hold_line[t]] = dc_log::cycle;
    end
  endfunction

  // A repeated LR leaves the running hold alone, as the store buffer does.
  function void start_hold(dc_sb_entry entry);
    int t = entry.thread;
    if (held(entry.line)) return;
    if (yielded_on[0] && yielded_line[0] == entry.line || yielded_on[1] && yielded_line[1] == entry.line) return;
    if (hold_on[t] && hold_snoop_q[t]) begin
      yielded_on[t] = 1;
      yielded_line[t] = hold_line[t];
      if (snoop_waits(hold_line[t])) ended_with_snoop[hold_line[t]] = dc_log::cycle;
    end
    hold_on[t] = 1;
    hold_line[t] = entry.line;
    hold_start[t] = dc_log::cycle + 1;
    hold_end[t] = dc_log::cycle + 1 + entry.hold_cycles;
    hold_snoop_q[t] = 0;
  endfunction

  // A line event for a yielded line shows that its snoop was answered.
  function void line_event(bit [33:0] line, bit inv);
    for (int t = 0; t < 2; t++) if (yielded_on[t] && yielded_line[t] == line) yielded_on[t] = 0;
    if (inv)
      for (int t = 0; t < 2; t++)
      if (hold_on[t] && hold_line[t] == line) begin
        hold_on[t] = 0;
      end
  endfunction
endclass
