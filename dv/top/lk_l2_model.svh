// Another core's round on a line, opened by a case. Its GRANTACK waits until the
// same core has been served the second line, which it asks for once the L1 has
// been granted that line. The L1's request for the first line is taken while
// the round is open and answered after it, so the L1's GRANTACK of the second
// line must come in between.
typedef class lk_l2_op;

class lk_l2_busy;
  bit [33:0] line;
  bit [33:0] until_line;
  bit until_write;
  bit [39:0] until_pa;
  bit [63:0] until_data;
  longint opened = -1;  // the other core's grant opened
  longint closed = -1;
  longint taken = -1;  // the L1's request for the line taken in the round
  longint grantack = -1;  // the L1's GRANTACK of the second line taken in the round
  longint answered = -1;  // the L1's request for the line answered
  lk_l2_op request;
  int putms_min;  // PUTMs the case wants taken while the request waits
  int putms;
endclass

class lk_l2_op;
  int kind;  // lk_l2_model::OP_*
  bit [1:0] opcode;
  int id;
  bit [33:0] line;
  longint accepted;
  bit [511:0] data;
  bit inv;
  bit [39:0] pa;
  bit [7:0] mask;
  bit [63:0] wdata;
  int grant_cycles;  // another core's op: cycles from its data to its GRANTACK, 0 for none
  longint served = -1;  // another core's op: cycle in which its snoop was answered
  lk_l2_busy busy;  // the case round this op opens, if any
endclass

// Directory view of one line: what this L1 may hold and what the other cores hold.
class lk_l2_line;
  bit [33:0] line;
  int l1;  // lk_l2_model::L1_*
  int others;  // 0 none, 1 sharers, 2 an owner
  int stage;  // lk_l2_model::STAGE_*
  lk_l2_op cur;
  lk_l2_op queue[$];
  bit overtaken;  // a snoop took dirty data, so a PUTM may still follow
  bit putm_open;
  longint putack_cycle;  // PUTACK delivered, so the writeback buffer is free after it
  longint other_until;  // STAGE_OTHER: earliest cycle of the other core's GRANTACK
  lk_l2_op other_after;  // STAGE_OTHER: and not before this op of that core is served
  lk_l2_op wants[$];  // other cores' ops queued once the L1's next grant of the line opens
endclass

class lk_l2_beat;
  longint due;
  bit [1:0] opcode;
  int id;
  bit [1:0] grant;
  bit beat;
  bit [255:0] data;
endclass

class lk_l2_snoop;
  lk_l2_op op;
  longint  taken;
endclass

// An UPGRADE held until a SNPINV of its line, sent after the UPGRADE arrived, has
// been answered, as when another writer is ordered first. The L1 then no longer
// holds the line, and the UPGRADE is answered with DATA granting M.
class lk_l2_race;
  bit [33:0] line;
  bit write;  // the snoop is an outside write of the doubleword at pa
  bit [39:0] pa;
  bit [63:0] data;
  lk_l2_op upgrade;
  lk_l2_op snoop;
  longint upgrade_taken = -1;
  longint snoop_taken = -1;
  longint snoop_answered = -1;
  longint answer_sent = -1;
  bit open_at_snoop;  // the UPGRADE was open and unanswered when the L1 took the snoop
  bit snoop_data;  // answered with ACKDATA
  int answer = -1;  // opcode that answered the UPGRADE
  bit [1:0] grant;
endclass

class lk_l2_model;
  localparam int OP_REQ = 0;
  localparam int OP_SNOOP = 1;
  localparam int OP_WRITE = 2;
  localparam int L1_I = 0;
  localparam int L1_S = 1;
  localparam int L1_OWN = 2;  // E or M, the L1 may write without telling
  localparam int STAGE_IDLE = 0;
  localparam int STAGE_SNOOP = 1;
  localparam int STAGE_GRANT = 2;  // DATA or UPGRADEACK on its way, then GRANTACK
  localparam int STAGE_OTHER = 3;  // another core granted, its GRANTACK still due
  localparam int ID_FREE = 0;
  localparam int ID_OPEN = 1;
  localparam int ID_GRANTED = 2;
  localparam int IDS = 14;
  localparam int STALL_MAX = 32;

  virtual lk_l2_if vif;
  lk_mem mem;

  // SETTINGS
  int latency = 20;
  int req_stall_pct = 0;
  int snp_rsp_stall_pct = 0;
  int snoop_per_mille = 0;
  int write_per_mille = 0;
  int extra_delay_max = 0;  // random cycles added to each answer
  int beat_gap_pct = 0;  // chance of an idle cycle between the DATA beats
  int busy_pct = 0;  // chance that another core's snoop or write opens a round
  longint grant_watchdog = 5000;  // cycles a grant may wait for its GRANTACK
  bit [39:0] shared_lines[$];
  lk_outside_write writes[$];
  lk_l2_race races[bit [33:0]];  // by line, for the first UPGRADE of each
  lk_l2_busy busies[$];

  // STATE
  longint now;
  int high_edges;
  lk_l2_line lines[bit [33:0]];
  bit waiting[bit [33:0]];  // lines with queued ops
  int id_state[IDS];
  lk_l2_op id_op[IDS];
  longint granted_at[IDS];
  bit stuck;  // a GRANTACK is overdue, so the run ends
  lk_l2_beat rsp_q[$];
  lk_l2_op snp_out[$];
  lk_l2_snoop snp_wait[$];
  bit putm_half;
  lk_l2_op putm_pending;
  bit ackdata_half;
  bit [255:0] ackdata_beat0;
  bit others_open[bit [33:0]];  // lines in STAGE_OTHER
  bit l1_grants[bit [33:0]];  // lines in STAGE_GRANT
  bit shared[bit [33:0]];

  // REQUEST CHANNEL STALLS
  int stall_run;  // cycles in a row with l2_req_ready driven low
  int ready_low;  // cycles in a row with l2_req_ready seen low
  bit ready_failed;

  // DRIVEN IN THE CURRENT CYCLE
  bit req_ready_q;
  bit snp_rsp_ready_q;
  lk_l2_beat rsp_cur;
  bit snp_valid_q;

  // COUNTS
  int count[string];
  int errors;

  function new(virtual lk_l2_if vif, lk_mem mem);
    this.vif = vif;
    this.mem = mem;
    reset_state();
  endfunction

  function void fail(string msg);
    errors++;
    $error("cycle %0d: L2 model: %s", lk_cycle, msg);
  endfunction

  function void bump(string name);
    if (count.exists(name)) count[name]++;
    else count[name] = 1;
  endfunction

  function lk_l2_line line_of(bit [33:0] line);
    if (!lines.exists(line)) begin
      lines[line] = new();
      lines[line].line = line;
      lines[line].putack_cycle = -1;
    end
    return lines[line];
  endfunction

  // RESET
  // Every transaction with the L1 is dropped and the L1 holds nothing. Memory and
  // the other cores' copies stay.
  function void reset_state();
    foreach (lines[key]) begin
      lines[key].queue.delete();
      lines[key].cur = null;
      lines[key].stage = STAGE_IDLE;
      lines[key].l1 = L1_I;
      lines[key].overtaken = 0;
      lines[key].putm_open = 0;
      lines[key].putack_cycle = -1;
      lines[key].other_after = null;
      lines[key].wants.delete();
    end
    others_open.delete();
    l1_grants.delete();
    stall_run = 0;
    ready_low = 0;
    for (int id = 0; id < IDS; id++) begin
      id_state[id] = ID_FREE;
      id_op[id] = null;
    end
    waiting.delete();
    rsp_q.delete();
    snp_out.delete();
    snp_wait.delete();
    putm_half = 0;
    putm_pending = null;
    ackdata_half = 0;
    req_ready_q = 0;
    snp_rsp_ready_q = 0;
    rsp_cur = null;
    snp_valid_q = 0;
    high_edges = 0;
  endfunction

  function void drive_idle();
    vif.l2_req_ready <= 1'b0;
    vif.l2_rsp_valid <= 1'b0;
    vif.l2_rsp_opcode <= '0;
    vif.l2_rsp_id <= '0;
    vif.l2_rsp_grant <= '0;
    vif.l2_rsp_beat <= '0;
    vif.l2_rsp_data <= '0;
    vif.snp_valid <= 1'b0;
    vif.snp_opcode <= '0;
    vif.snp_line <= '0;
    vif.snp_rsp_ready <= 1'b0;
  endfunction

  // OTHER CORES
  // No draw is made with the knob off, so that seeds keep their stimulus.
  function bit opens_round();
    if (busy_pct == 0) return 0;
    return busy_pct >= 100 || $urandom_range(0, 99) < busy_pct;
  endfunction

  function void directed_snoop(bit [39:0] line_pa, bit inv);
    lk_l2_op op = new();
    op.kind = OP_SNOOP;
    op.line = line_pa[39:6];
    op.inv = inv;
    op.accepted = now;
    if (opens_round()) op.grant_cycles = $urandom_range(4, latency);
    enqueue(op);
  endfunction

  // The write waits for the L1's copy to be invalidated, then changes memory.
  function void directed_write(bit [39:0] pa, bit [7:0] mask, bit [63:0] data);
    lk_l2_op op = new();
    op.kind = OP_WRITE;
    op.line = pa[39:6];
    op.inv = 1;
    op.pa = {pa[39:3], 3'b000};
    op.mask = mask;
    op.wdata = data;
    op.accepted = now;
    if (opens_round()) op.grant_cycles = $urandom_range(4, latency);
    enqueue(op);
  endfunction

  // A case round: another core writes data at pa (or only takes the line), and its
  // GRANTACK waits for its own request of the line at until_pa.
  function void busy_round(bit [39:0] pa, bit write, bit [63:0] data, bit [39:0] until_pa,
                           bit until_write, bit [63:0] until_data, int cycles, int putms);
    lk_l2_busy busy = new();
    lk_l2_op op = new();
    busy.line = pa[39:6];
    busy.until_line = until_pa[39:6];
    busy.until_write = until_write;
    busy.until_pa = {until_pa[39:3], 3'b000};
    busy.until_data = until_data;
    busy.putms_min = putms;
    busies.push_back(busy);
    op.kind = write ? OP_WRITE : OP_SNOOP;
    op.line = pa[39:6];
    op.inv = 1;
    op.pa = {pa[39:3], 3'b000};
    op.mask = 8'hff;
    op.wdata = data;
    op.accepted = now;
    op.grant_cycles = cycles;
    op.busy = busy;
    enqueue(op);
  endfunction

  function lk_l2_op other_op(bit [33:0] line, bit inv, bit write, bit [39:0] pa, bit [63:0] data);
    lk_l2_op op = new();
    op.kind = write ? OP_WRITE : OP_SNOOP;
    op.line = line;
    op.inv = inv || write;
    op.pa = pa;
    op.mask = 8'hff;
    op.wdata = data;
    op.accepted = now;
    if (opens_round()) op.grant_cycles = $urandom_range(4, latency);
    return op;
  endfunction

  // OTHER CORES' GRANTS
  // The other core's GRANTACK is due some cycles after its data. In a case round,
  // and in half of the random ones, the core also asks for a line that this L1
  // has just been granted, and its GRANTACK waits until that request is served,
  // as a fill does while its set is pinned by the core's own open UPGRADE.
  function void open_other_grant(lk_l2_line entry, lk_l2_op op);
    entry.stage = STAGE_OTHER;
    entry.other_until = now + op.grant_cycles;
    entry.other_after = null;
    others_open[entry.line] = 1;
    if (op.busy != null) begin
      lk_l2_busy busy = op.busy;
      lk_l2_op after = other_op(busy.until_line, 1, busy.until_write, busy.until_pa,
                                busy.until_data);
      lk_l2_line target = line_of(busy.until_line);
      after.grant_cycles = 0;
      busy.opened = now;
      entry.other_after = after;
      if (target.stage == STAGE_GRANT) enqueue(after);
      else target.wants.push_back(after);
      bump("BUSY_ROUND");
    end else if ($urandom_range(0, 1) == 1) begin
      bit [33:0] candidates[$];
      foreach (l1_grants[key]) if (lines[key].queue.size() == 0) candidates.push_back(key);
      if (candidates.size() != 0) begin
        bit [33:0] line = candidates[$urandom_range(0, candidates.size() - 1)];
        bit write = shared.exists(line) && $urandom_range(0, 1) == 1;
        bit [39:0] pa = {line, 3'($urandom_range(0, 7)), 3'b000};
        entry.other_after = other_op(line, $urandom_range(0, 1), write, pa, {$urandom, $urandom});
        enqueue(entry.other_after);
        bump("OTHER_CHAINED");
      end
    end
  endfunction

  function void close_other_grants();
    bit [33:0] keys[$];
    foreach (others_open[key]) keys.push_back(key);
    foreach (keys[i]) begin
      lk_l2_line entry = lines[keys[i]];
      if (now < entry.other_until) continue;
      if (entry.other_after != null && entry.other_after.served < 0) continue;
      if (entry.cur != null && entry.cur.busy != null) entry.cur.busy.closed = now;
      entry.stage = STAGE_IDLE;
      entry.cur = null;
      entry.other_after = null;
      others_open.delete(keys[i]);
    end
  endfunction

  function bit other_busy(bit [33:0] line);
    lk_l2_line entry;
    if (!lines.exists(line)) return 0;
    entry = lines[line];
    return entry.stage != STAGE_IDLE && entry.cur != null && entry.cur.kind != OP_REQ;
  endfunction

  // A plain snoop in flight is not a round.
  function bit in_round(bit [33:0] line);
    return other_busy(line) && (lines[line].cur.grant_cycles != 0 || lines[line].cur.busy != null);
  endfunction

  function void random_events();
    bit [39:0] pa;
    if (shared_lines.size() == 0 || high_edges < 3) return;
    if ($urandom_range(0, 999) < snoop_per_mille) begin
      pa = shared_lines[$urandom_range(0, shared_lines.size()-1)];
      if (line_of(pa[39:6]).queue.size() < 2) directed_snoop(pa, $urandom_range(0, 1));
    end
    if ($urandom_range(0, 999) < write_per_mille) begin
      pa = shared_lines[$urandom_range(0, shared_lines.size()-1)];
      pa[5:3] = $urandom_range(0, 7);
      if (line_of(pa[39:6]).queue.size() < 2)
        directed_write(pa, $urandom_range(1, 255), {$urandom, $urandom});
    end
  endfunction

  // UPGRADE RACES
  function void race_upgrade(bit [39:0] pa, bit write, bit [63:0] data);
    lk_l2_race race = new();
    race.line = pa[39:6];
    race.write = write;
    race.pa = {pa[39:3], 3'b000};
    race.data = data;
    races[race.line] = race;
  endfunction

  // The first UPGRADE of a race line goes back to the head of its line's queue,
  // behind a SNPINV that the L2 orders ahead of it.
  function bit hold_upgrade(lk_l2_line entry, lk_l2_op op);
    lk_l2_race race;
    lk_l2_op   snoop = new();
    if (!races.exists(op.line) || races[op.line].upgrade != null) return 0;
    race = races[op.line];
    race.upgrade = op;
    race.upgrade_taken = op.accepted;
    snoop.kind = race.write ? OP_WRITE : OP_SNOOP;
    snoop.line = op.line;
    snoop.inv = 1;
    snoop.pa = race.pa;
    snoop.mask = 8'hff;
    snoop.wdata = race.data;
    snoop.accepted = now;
    race.snoop = snoop;
    entry.queue.push_front(op);
    waiting[op.line] = 1;
    entry.cur = snoop;
    entry.stage = STAGE_SNOOP;
    snp_out.push_back(snoop);
    bump("UPGRADE_HELD");
    return 1;
  endfunction

  function lk_l2_race race_of_snoop(lk_l2_op op);
    if (races.exists(op.line) && races[op.line].snoop == op) return races[op.line];
    return null;
  endfunction

  function lk_l2_race race_of_upgrade(lk_l2_op op);
    if (races.exists(op.line) && races[op.line].upgrade == op) return races[op.line];
    return null;
  endfunction

  // Each race line must have met its race: the L1 took the SNPINV while its
  // UPGRADE was open, answered it with ACK, and only then got DATA granting M.
  function void check_races();
    foreach (races[line]) begin
      lk_l2_race race = races[line];
      string seen = $sformatf(
          "UPGRADE taken %0d, SNPINV taken %0d and answered %0d, answer opcode %0d grant %0d in %0d",
          race.upgrade_taken,
          race.snoop_taken,
          race.snoop_answered,
          race.answer,
          race.grant,
          race.answer_sent
      );
      if (race.upgrade == null) fail($sformatf("race line %h: the L1 sent no UPGRADE", line));
      else if (!race.open_at_snoop || race.snoop_taken <= race.upgrade_taken)
        fail($sformatf("race line %h: the SNPINV did not meet the open UPGRADE (%s)", line, seen));
      else if (race.snoop_answered < race.snoop_taken || race.snoop_data)
        fail($sformatf(
             "race line %h: the SNPINV of the S copy was not answered with ACK (%s)", line, seen));
      else if (race.answer != LK_L2_DATA || race.grant != LK_MESI_M ||
               race.answer_sent < race.snoop_answered)
        fail($sformatf(
             "race line %h: the UPGRADE was not answered with DATA granting M after the snoop (%s)",
             line,
             seen
             ));
      else begin
        bump("UPGRADE_RACE_MET");
        $display("L2 model: race line %h met, %s", line, seen);
      end
    end
  endfunction

  // REQUEST CHANNEL
  function bit line_has_open(bit [33:0] line, bit putm);
    for (int id = 0; id < IDS; id++) begin
      if (id_state[id] != ID_FREE && id_op[id].line == line && (id >= LK_MSHRS) == putm) return 1;
    end
    return 0;
  endfunction

  function void take_request(bit [1:0] opcode, int id, bit [33:0] line, bit beat, bit [255:0] data);
    lk_l2_op   op;
    lk_l2_line entry;
    if (putm_half) begin
      putm_half = 0;
      if (opcode == LK_L2_PUTM && beat == 1'b1 && id == putm_pending.id && line == putm_pending.line) begin
        entry = line_of(line);
        putm_pending.data[511:256] = data;
        enqueue(putm_pending);
        entry.putm_open = 1;
        answer_stale_putm(entry);
        return;
      end
      fail($sformatf(
           "PUTM id %0d line %h beat 0 is not followed by its beat 1",
           putm_pending.id,
           putm_pending.line
           ));
    end
    bump(
        opcode == LK_L2_GETS ? "GETS" : opcode == LK_L2_GETM ? "GETM" :
         opcode == LK_L2_UPGRADE ? "UPGRADE" : "PUTM");
    if (beat != 1'b0) begin
      fail($sformatf("request opcode %0d id %0d line %h starts with beat 1", opcode, id, line));
      return;
    end
    if (opcode == LK_L2_PUTM ? (id < LK_MSHRS || id >= IDS) : id >= LK_MSHRS) begin
      fail($sformatf("request opcode %0d uses id %0d", opcode, id));
      return;
    end
    if (id_state[id] != ID_FREE) begin
      fail($sformatf("request opcode %0d line %h uses id %0d, which is still open", opcode, line, id
           ));
      return;
    end
    if (line_has_open(line, opcode == LK_L2_PUTM)) begin
      fail($sformatf("request opcode %0d id %0d: line %h already has one open", opcode, id, line));
    end
    op = new();
    op.kind = OP_REQ;
    op.opcode = opcode;
    op.id = id;
    op.line = line;
    op.accepted = now;
    id_state[id] = ID_OPEN;
    id_op[id] = op;
    if (in_round(line)) behind_round(lines[line].cur, op);
    if (opcode == LK_L2_PUTM)
      foreach (busies[i]) if (busies[i].taken >= 0 && busies[i].answered < 0) busies[i].putms++;
    if (opcode == LK_L2_PUTM) begin
      op.data[255:0] = data;
      putm_half = 1;
      putm_pending = op;
    end else begin
      enqueue(op);
    end
  endfunction

  // RESPONSE CHANNEL
  function longint due_of(lk_l2_op op);
    longint due = op.accepted + latency + $urandom_range(0, extra_delay_max);
    return due > now + 1 ? due : now + 1;
  endfunction

  function void push_rsp(longint due, bit [1:0] opcode, int id, bit [1:0] grant, bit beat,
                         bit [255:0] data);
    lk_l2_beat item = new();
    item.due = due;
    item.opcode = opcode;
    item.id = id;
    item.grant = grant;
    item.beat = beat;
    item.data = data;
    rsp_q.push_back(item);
  endfunction

  function void send_data(lk_l2_op op, bit [1:0] grant);
    bit [511:0] value = mem.read_line(op.line);
    longint due = due_of(op);
    push_rsp(due, LK_L2_DATA, op.id, grant, 1'b0, value[255:0]);
    push_rsp(due + 1 + (($urandom_range(0, 99) < beat_gap_pct) ? 1 : 0), LK_L2_DATA, op.id, grant,
             1'b1, value[511:256]);
    bump(grant == LK_MESI_S ? "DATA_S" : grant == LK_MESI_E ? "DATA_E" : "DATA_M");
  endfunction

  // Start the op at the head of a line that is idle.
  function void start_op(lk_l2_line entry, lk_l2_op op);
    foreach (busies[i]) if (busies[i].request == op) busies[i].answered = now;
    grant_op(entry, op);
    if (entry.stage != STAGE_GRANT) return;
    l1_grants[entry.line] = 1;
    while (entry.wants.size() != 0) enqueue(entry.wants.pop_front());
  endfunction

  function void grant_op(lk_l2_line entry, lk_l2_op op);
    entry.cur = op;
    if (op.kind != OP_REQ) begin
      entry.stage = STAGE_SNOOP;
      snp_out.push_back(op);
      return;
    end
    case (op.opcode)
      LK_L2_GETS: begin
        entry.stage = STAGE_GRANT;
        entry.overtaken = 0;
        if (entry.others != 0) begin
          entry.others = 1;
          entry.l1 = L1_S;
          send_data(op, LK_MESI_S);
        end else begin
          entry.l1 = L1_OWN;
          send_data(op, LK_MESI_E);
        end
      end
      LK_L2_GETM: begin
        entry.stage = STAGE_GRANT;
        entry.overtaken = 0;
        entry.others = 0;
        entry.l1 = L1_OWN;
        send_data(op, LK_MESI_M);
      end
      LK_L2_UPGRADE: begin
        lk_l2_race race = race_of_upgrade(op);
        if (race == null && hold_upgrade(entry, op)) return;
        entry.stage = STAGE_GRANT;
        entry.overtaken = 0;
        entry.others = 0;
        if (race != null) begin
          race.answer = entry.l1 == L1_S ? LK_L2_UPGRADEACK : LK_L2_DATA;
          race.grant = LK_MESI_M;
          race.answer_sent = now;
        end
        if (entry.l1 == L1_S) begin
          push_rsp(due_of(op), LK_L2_UPGRADEACK, op.id, LK_MESI_M, 1'b0, '0);
          bump("UPGRADEACK");
        end else begin
          if (entry.l1 == L1_OWN)
            fail($sformatf("UPGRADE id %0d for line %h, which the L1 owns", op.id, op.line));
          send_data(op, LK_MESI_M);
        end
        entry.l1 = L1_OWN;
      end
      default: begin
        // PUTM: memory takes the data only from the owner. A PUTM that a snoop
        // overtook is answered and its data dropped.
        if (entry.l1 == L1_OWN) begin
          mem.write_line(op.line, '1, op.data);
          entry.l1 = L1_I;
        end else if (entry.overtaken) begin
          bump("PUTM_DROPPED");
        end else begin
          fail($sformatf("PUTM id %0d for line %h, which the L1 does not own", op.id, op.line));
        end
        entry.overtaken = 0;
        push_rsp(due_of(op), LK_L2_PUTACK, op.id, LK_MESI_I, 1'b0, '0);
        bump("PUTACK");
        entry.cur = null;
      end
    endcase
  endfunction

  function void enqueue(lk_l2_op op);
    line_of(op.line).queue.push_back(op);
    waiting[op.line] = 1;
  endfunction

  function void serve();
    bit [33:0] keys[$];
    close_other_grants();
    foreach (waiting[key]) keys.push_back(key);
    foreach (keys[i]) begin
      lk_l2_line entry = lines[keys[i]];
      if (entry.stage == STAGE_IDLE && entry.cur == null) start_op(entry, entry.queue.pop_front());
      if (entry.queue.size() == 0) waiting.delete(keys[i]);
    end
  endfunction

  // The beat driven in the cycle that just ended has been delivered.
  function void delivered(lk_l2_beat item);
    lk_l2_op   op = id_op[item.id];
    lk_l2_line entry;
    if (op == null) return;
    if (item.opcode == LK_L2_PUTACK) begin
      entry = line_of(op.line);
      entry.putm_open = 0;
      entry.putack_cycle = now;
      id_state[item.id] = ID_FREE;
      id_op[item.id] = null;
    end else if (item.opcode == LK_L2_UPGRADEACK || item.beat == 1'b1) begin
      id_state[item.id] = ID_GRANTED;
      granted_at[item.id] = now;
    end
  endfunction

  // SNOOP RESPONSES AND GRANTACK
  function void grantack(int id);
    lk_l2_line entry;
    bump("GRANTACK");
    if (id >= LK_MSHRS || id_state[id] != ID_GRANTED) begin
      fail($sformatf("GRANTACK id %0d without a grant", id));
      return;
    end
    entry = line_of(id_op[id].line);
    foreach (busies[i]) begin
      lk_l2_busy busy = busies[i];
      if (busy.until_line == entry.line && busy.opened >= 0 && busy.closed < 0 && busy.grantack < 0)
        busy.grantack = now;
    end
    entry.stage = STAGE_IDLE;
    entry.cur = null;
    l1_grants.delete(entry.line);
    id_state[id] = ID_FREE;
    id_op[id] = null;
  endfunction

  function void snoop_done(bit with_data, bit [511:0] data);
    lk_l2_snoop head = snp_wait.pop_front();
    lk_l2_op op = head.op;
    lk_l2_line entry = line_of(op.line);
    lk_l2_race race = race_of_snoop(op);
    lk_outside_write write;
    if (race != null) begin
      race.snoop_answered = now;
      race.snoop_data = with_data;
    end
    if (with_data) begin
      if (entry.l1 == L1_OWN) begin
        mem.write_line(op.line, '1, data);
        entry.overtaken = 1;
      end else if (!entry.overtaken && !entry.putm_open && entry.putack_cycle < head.taken) begin
        fail($sformatf("ACKDATA for line %h, which the L1 neither owns nor is writing back", op.line
             ));
      end
    end
    if (op.inv) begin
      entry.l1 = L1_I;
      entry.others = 2;
    end else begin
      if (entry.l1 == L1_OWN) entry.l1 = L1_S;
      if (entry.others == 0) entry.others = 1;
    end
    if (op.kind == OP_WRITE) begin
      mem.write_dword(op.pa, op.mask, op.wdata);
      write = new();
      write.cycle = lk_cycle;
      write.pa = op.pa;
      write.mask = op.mask;
      write.data = op.wdata;
      writes.push_back(write);
      bump("OUTSIDE_WRITE");
    end
    op.served = now;
    answer_stale_putm(entry);
    if (op.grant_cycles != 0 || op.busy != null) begin
      open_other_grant(entry, op);
      return;
    end
    entry.stage = STAGE_IDLE;
    entry.cur   = null;
  endfunction

  function void take_snoop_rsp(bit [1:0] opcode, int id, bit beat, bit [255:0] data);
    if (ackdata_half) begin
      ackdata_half = 0;
      if (opcode == LK_SNPRSP_ACKDATA && beat == 1'b1) begin
        snoop_done(1, {data, ackdata_beat0});
        return;
      end
      fail("ACKDATA beat 0 is not followed by its beat 1");
      void'(snp_wait.pop_front());
    end
    if (opcode == LK_SNPRSP_GRANTACK) begin
      grantack(id);
      return;
    end
    bump(opcode == LK_SNPRSP_ACK ? "ACK" : "ACKDATA");
    if (snp_wait.size() == 0) begin
      fail($sformatf("snoop response opcode %0d with no snoop waiting for it", opcode));
      return;
    end
    if (opcode == LK_SNPRSP_ACK && beat == 1'b0) begin
      snoop_done(0, '0);
    end else if (opcode == LK_SNPRSP_ACKDATA && beat == 1'b0) begin
      ackdata_half  = 1;
      ackdata_beat0 = data;
    end else begin
      fail($sformatf("snoop response opcode %0d beat %0d out of order", opcode, beat));
    end
  endfunction

  // A missing GRANTACK can stop a line and the other cores' rounds behind it
  // while the core still completes other ops, so the core's watchdog does not
  // see it.
  function void check_grants();
    if (stuck) return;
    for (int id = 0; id < LK_MSHRS; id++) begin
      if (id_state[id] != ID_GRANTED || now - granted_at[id] <= grant_watchdog) continue;
      fail($sformatf("id %0d line %h: no GRANTACK %0d cycles after its grant", id, id_op[id].line,
                     now - granted_at[id]));
      show_open();
      stuck = 1;
      return;
    end
  endfunction

  // A PUTM that a snoop overtook is answered at once, also while its line is busy,
  // because the fill that waits for its writeback buffer may be what the round waits for.
  function void answer_stale_putm(lk_l2_line entry);
    if (entry.l1 == L1_OWN || !entry.overtaken) return;
    foreach (entry.queue[i]) begin
      lk_l2_op op = entry.queue[i];
      if (op.kind != OP_REQ || op.opcode != LK_L2_PUTM) continue;
      entry.queue.delete(i);
      if (entry.queue.size() == 0) waiting.delete(entry.line);
      entry.overtaken = 0;
      push_rsp(due_of(op), LK_L2_PUTACK, op.id, LK_MESI_I, 1'b0, '0);
      bump("PUTM_DROPPED");
      bump("PUTACK");
      return;
    end
  endfunction

  // REQUESTS BEHIND A ROUND
  // The request is taken at once and waits in its line's queue until the other
  // core's round has ended.
  function void behind_round(lk_l2_op round, lk_l2_op op);
    bump(op.opcode == LK_L2_PUTM ? "PUTM_BEHIND_ROUND" : "REQ_BEHIND_ROUND");
    if (round.busy != null && round.busy.request == null && op.opcode != LK_L2_PUTM) begin
      round.busy.request = op;
      round.busy.taken = now;
    end
  endfunction

  // The L2 must take every request within a bounded time, so the model's own
  // random stalls are cut at STALL_MAX cycles and checked on the interface.
  function void check_ready();
    if (vif.l2_req_ready === 1'b1) begin
      ready_low = 0;
      return;
    end
    ready_low++;
    if (ready_low <= STALL_MAX || ready_failed) return;
    ready_failed = 1;
    fail($sformatf("l2_req_ready low for more than %0d cycles in a row", STALL_MAX));
  endfunction

  // ONE CYCLE
  function void sample ();
    if (rsp_cur != null) delivered(rsp_cur);
    if (snp_valid_q && vif.snp_ready) begin
      lk_l2_snoop taken = new();
      taken.op = snp_out.pop_front();
      taken.taken = now;
      snp_wait.push_back(taken);
      if (race_of_snoop(taken.op) != null) begin
        lk_l2_race race = race_of_snoop(taken.op);
        race.snoop_taken = now;
        race.open_at_snoop = id_state[race.upgrade.id] == ID_OPEN && id_op[race.upgrade.id] == race.upgrade;
      end
      bump(taken.op.inv ? "SNPINV" : "SNPSHARED");
    end
    if (vif.snp_rsp_valid && snp_rsp_ready_q) begin
      take_snoop_rsp(vif.snp_rsp_opcode, vif.snp_rsp_id, vif.snp_rsp_beat, vif.snp_rsp_data);
    end
    if (vif.l2_req_valid && req_ready_q) begin
      take_request(vif.l2_req_opcode, vif.l2_req_id, vif.l2_req_line, vif.l2_req_beat,
                   vif.l2_req_data);
    end
  endfunction

  function void drive();
    rsp_cur = null;
    foreach (rsp_q[i]) begin
      if (rsp_q[i].due <= now + 1) begin
        rsp_cur = rsp_q[i];
        rsp_q.delete(i);
        break;
      end
    end
    vif.l2_rsp_valid <= rsp_cur != null;
    if (rsp_cur != null) begin
      vif.l2_rsp_opcode <= rsp_cur.opcode;
      vif.l2_rsp_id <= rsp_cur.id;
      vif.l2_rsp_grant <= rsp_cur.grant;
      vif.l2_rsp_beat <= rsp_cur.beat;
      vif.l2_rsp_data <= rsp_cur.data;
    end

    // A snoop stays on the channel unchanged until it is taken.
    snp_valid_q = snp_out.size() != 0;
    vif.snp_valid <= snp_valid_q;
    if (snp_valid_q) begin
      vif.snp_opcode <= snp_out[0].inv ? LK_SNP_INV : LK_SNP_SHARED;
      vif.snp_line   <= snp_out[0].line;
    end

    req_ready_q = $urandom_range(0, 99) >= req_stall_pct;
    if (req_ready_q || stall_run >= STALL_MAX) begin
      if (!req_ready_q) bump("STALL_CUT");
      req_ready_q = 1;
      stall_run = 0;
    end else begin
      stall_run++;
    end
    snp_rsp_ready_q = $urandom_range(0, 99) >= snp_rsp_stall_pct;
    vif.l2_req_ready  <= req_ready_q;
    vif.snp_rsp_ready <= snp_rsp_ready_q;
  endfunction

  task run();
    drive_idle();
    fork
      forever begin
        @(negedge vif.rst_n);
        drive_idle();
      end
    join_none
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        reset_state();
        drive_idle();
      end else begin
        if (high_edges < 3) high_edges++;
        sample ();
        if (high_edges >= 3) check_ready();
        check_grants();
        serve();
        random_events();
        drive();
      end
    end
  endtask

  // True when nothing is open or queued, for the end of a test.
  function bit idle();
    for (int id = 0; id < IDS; id++) if (id_state[id] != ID_FREE) return 0;
    return waiting.size() == 0 && rsp_q.size() == 0 && snp_out.size() == 0 && snp_wait.size() == 0;
  endfunction

  // Each case round must have taken the L1's request for its line, then the L1's
  // GRANTACK of the second line, and answered the request after the round closed.
  function void check_busy();
    foreach (busies[i]) begin
      lk_l2_busy busy = busies[i];
      string seen = $sformatf(
          "opened %0d, request taken %0d, GRANTACK of line %h taken %0d, round closed %0d, request answered %0d, %0d PUTMs taken meanwhile",
          busy.opened,
          busy.taken,
          busy.until_line,
          busy.grantack,
          busy.closed,
          busy.answered,
          busy.putms
      );
      if (busy.opened < 0 || busy.taken < 0)
        fail($sformatf("busy line %h: no request of the L1 was taken in the round (%s)", busy.line,
                       seen));
      else if (busy.grantack < 0 || busy.grantack <= busy.taken)
        fail($sformatf("busy line %h: no GRANTACK of line %h came after the request was taken (%s)",
                       busy.line, busy.until_line, seen));
      else if (busy.closed < 0 || busy.answered < busy.closed || busy.answered <= busy.grantack)
        fail($sformatf("busy line %h: the request was not answered after the round closed (%s)",
                       busy.line, seen));
      else if (busy.putms < busy.putms_min)
        fail($sformatf("busy line %h: fewer than %0d PUTMs were taken while the request waited (%s)",
                       busy.line, busy.putms_min, seen));
      else $display("L2 model: busy line %h met, %s", busy.line, seen);
    end
  endfunction

  // Rounds still open, for a run that stopped on the watchdog.
  function void show_open();
    foreach (lines[key]) begin
      lk_l2_line entry = lines[key];
      if (entry.stage == STAGE_IDLE && entry.queue.size() == 0) continue;
      $display("L2 model: line %h stage %0d, %0s, %0d queued%s", key, entry.stage,
               entry.cur == null ? "no op" : entry.cur.kind == OP_REQ ?
               $sformatf("L1 opcode %0d id %0d", entry.cur.opcode, entry.cur.id) :
               $sformatf("other core, served %0d", entry.cur.served), entry.queue.size(),
               entry.other_after == null ? "" : $sformatf(", waits for line %h", entry.other_after.line));
    end
  endfunction

  function void report();
    string line = "L2 model:";
    check_races();
    check_busy();
    if (!idle()) show_open();
    foreach (count[name]) line = {line, $sformatf(" %s %0d", name, count[name])};
    $display("%s", line);
    if (errors != 0) $error("L2 model: %0d protocol errors", errors);
  endfunction
endclass
