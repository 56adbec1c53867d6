typedef enum int {
  OP_GETS,
  OP_GETM,
  OP_UPGRADE,
  OP_OUT_READ,
  OP_OUT_WRITE,
  OP_OUT_SNOOP,
  OP_OUT_HOLD,
  OP_FLUSH
} dc_op_kind_e;

class dc_l2_op;
  dc_op_kind_e kind;
  int id;
  longint ready;
  bit inv;
  int hold;
endclass

class dc_l2_line;
  bit [33:0] line;
  int l1;  // 0 invalid, 1 shared, 2 exclusive or modified
  int others;  // 0 none, 1 sharers, 2 owner
  bit busy;
  int stage;  // 0 idle, 1 snoop round, 2 granted until GRANTACK, 3 held for another core
  dc_l2_op cur;
  int grant_id;
  longint hold_until;
  longint delay_until;  // directed tests hold back service of the line
  bit evicted;  // evicted by the L1 since its last DATA
  bit gone;  // a line event with inv since its last DATA
  int data_grants;
  longint putm_event_due;  // a PUTM came before the eviction event
  dc_l2_op queue[$];
endclass

class dc_beat;
  longint ready;
  bit [1:0] opcode;
  int id;
  bit [1:0] grant;
  bit beat;
  bit [255:0] data;
endclass

class dc_snoop;
  bit [33:0] line;
  bit inv;
  longint taken;
  longint answered;
  bit from_op;
endclass

class dc_l2;
  `include "lk_defs.vh"

  virtual dc_if vif;
  dc_mem mem;

  // SETTINGS
  int latency = 20;
  int jitter = 8;
  int req_ready_pct = 85;
  int snp_rsp_ready_pct = 85;
  int rsp_gap_pct = 10;
  int grant_s_pct = 15;
  int hold_busy_pct = 50;  // requests to a line held for another core, held at the channel, per cycle
  int outside_permille = 0;
  longint req_stall_until;
  longint snp_rsp_stall_until;
  longint rsp_stall_until;
  longint snp_stall_until;
  bit [33:0] pool[$];

  // TRANSACTION STATE
  dc_l2_line lines[bit [33:0]];
  int id_state[14];  // 0 free, 1 queued, 2 granted, 3 PUTM taken
  bit [33:0] id_line[14];
  bit [1:0] id_opcode[14];
  int id_thread[14];
  int id_beats_sent[14];
  bit id_data[14];
  bit [1:0] id_grant[14];
  longint id_fill_done[14];
  longint id_last_beat[14];
  longint id_free_cycle[14];
  dc_beat rsp_q[$];
  dc_snoop snp_q[$];
  dc_snoop snp_cur;
  dc_snoop snp_wait[$];
  dc_snoop snp_done[$];

  // CHANNEL STATE
  int putm_open;
  bit [255:0] putm_beat0;
  bit ackdata_open;
  bit [255:0] ackdata_beat0;
  bit req_waiting;
  bit [1:0] req_opcode_q;
  bit [3:0] req_id_q;
  bit [33:0] req_line_q;
  bit req_beat_q;
  bit [255:0] req_data_q;
  bit snp_rsp_waiting;
  bit [262:0] snp_rsp_q;
  int free_expected;  // thread whose dc_mshr_free must pulse, -1 unknown, -2 none
  int outside_writes;
  int grants;
  int putms;
  int snoops_answered;
  int ackdatas;

  string history[bit [33:0]][$];

  // Recent port events of a line, printed with an error on it.
  function void note(bit [33:0] line, string what);
    history[line].push_back($sformatf("%0d %s", dc_log::cycle, what));
    if (history[line].size() > 24) void'(history[line].pop_front());
  endfunction

  function void line_error(bit [33:0] line, string msg);
    string events[$] = history[line];
    dc_log::error(msg);
    foreach (events[i]) $display("    line %h: %s", line, events[i]);
  endfunction

  function new(virtual dc_if vif, dc_mem mem);
    this.vif = vif;
    this.mem = mem;
    reset();
  endfunction

  function dc_l2_line line_of(bit [33:0] line);
    if (!lines.exists(line)) begin
      lines[line] = new();
      lines[line].line = line;
    end
    return lines[line];
  endfunction

  function int rand_pct();
    return $urandom_range(0, 99);
  endfunction

  // RESET
  // The L2 forgets every transaction with this L1 and keeps its memory.
  function void reset();
    foreach (lines[key]) begin
      dc_l2_line entry = lines[key];
      dc_l2_op kept[$];
      if (entry.cur != null && entry.cur.kind >= OP_OUT_READ && entry.cur.kind != OP_OUT_HOLD) kept.push_back(entry.cur);
      foreach (entry.queue[i]) if (entry.queue[i].kind >= OP_OUT_READ) kept.push_back(entry.queue[i]);
      entry.queue = kept;
      entry.busy = 0;
      entry.stage = 0;
      entry.cur = null;
      entry.l1 = 0;
      entry.evicted = 0;
    end
    for (int id = 0; id < 14; id++) begin
      id_state[id] = 0;
      id_thread[id] = -1;
      id_fill_done[id] = -1;
      id_free_cycle[id] = 0;
    end
    rsp_q.delete();
    snp_q.delete();
    snp_wait.delete();
    snp_cur = null;
    putm_open = -1;
    ackdata_open = 0;
    req_waiting = 0;
    snp_rsp_waiting = 0;
    free_expected = -2;
  endfunction

  function bit idle();
    foreach (lines[key]) if (lines[key].busy || lines[key].queue.size() != 0) return 0;
    for (int id = 0; id < 14; id++) if (id_state[id] != 0) return 0;
    return rsp_q.size() == 0 && snp_q.size() == 0 && snp_wait.size() == 0 && snp_cur == null;
  endfunction

  function int open_requests();
    int count = 0;
    for (int id = 0; id < 12; id++) if (id_state[id] != 0) count++;
    return count;
  endfunction

  // An answer to a snoop of the line may still sit in the snoop response channel.
  function bit snoop_open(bit [33:0] line);
    foreach (snp_wait[i]) if (snp_wait[i].line == line) return 1;
    return 0;
  endfunction

  function void push_op(bit [33:0] line, dc_op_kind_e kind, longint ready, bit inv = 0, int hold = 0, int id = -1);
    dc_l2_op op = new();
    op.kind = kind;
    op.ready = ready;
    op.inv = inv;
    op.hold = hold;
    op.id = id;
    line_of(line).queue.push_back(op);
  endfunction

  function bit [296:0] request_payload();
    bit [255:0] data = vif.l2_req_opcode == LK_L2_PUTM ? vif.l2_req_data : '0;
    return {vif.l2_req_opcode, vif.l2_req_id, vif.l2_req_line, vif.l2_req_beat, data};
  endfunction

  function bit [262:0] snoop_response_payload();
    bit [3:0] id = vif.snp_rsp_opcode == LK_SNPRSP_GRANTACK ? vif.snp_rsp_id : '0;
    bit [255:0] data = vif.snp_rsp_opcode == LK_SNPRSP_ACKDATA ? vif.snp_rsp_data : '0;
    return {vif.snp_rsp_opcode, id, vif.snp_rsp_beat, data};
  endfunction

  // SAMPLE AT THE CLOCK EDGE
  function void sample();
    if (!vif.rst_n) return;

    // Payload fields that do not apply to the message are don't care.
    if (req_waiting && vif.l2_req_valid && request_payload() != {req_opcode_q, req_id_q, req_line_q, req_beat_q, req_data_q})
      dc_log::error("l2_req payload changed before it was taken");
    if (req_waiting && !vif.l2_req_valid) dc_log::error("l2_req_valid dropped before it was taken");
    req_waiting = vif.l2_req_valid && !vif.l2_req_ready;
    {req_opcode_q, req_id_q, req_line_q, req_beat_q, req_data_q} = request_payload();
    if (vif.l2_req_valid && vif.l2_req_ready) take_request();

    if (vif.snp_valid && vif.snp_ready) begin
      snp_cur.taken = dc_log::cycle;
      note(snp_cur.line, $sformatf("snoop inv %0d taken", snp_cur.inv));
      snp_wait.push_back(snp_cur);
      snp_cur = null;
    end

    if (snp_rsp_waiting && vif.snp_rsp_valid && snoop_response_payload() != snp_rsp_q)
      dc_log::error("snp_rsp payload changed before it was taken");
    if (snp_rsp_waiting && !vif.snp_rsp_valid) dc_log::error("snp_rsp_valid dropped before it was taken");
    snp_rsp_waiting = vif.snp_rsp_valid && !vif.snp_rsp_ready;
    snp_rsp_q = snoop_response_payload();
    if (vif.snp_rsp_valid && vif.snp_rsp_ready) take_snoop_response();

    if (vif.dc_fill_done_valid) begin
      int id = vif.dc_fill_done_mshr;
      if (id >= 12 || id_state[id] != 2 || !id_data[id] || id_beats_sent[id] != 2 || id_fill_done[id] != -1)
        dc_log::error($sformatf("dc_fill_done for MSHR %0d, which has no DATA waiting for install", id));
      else id_fill_done[id] = dc_log::cycle;
    end
  endfunction

  function void take_request();
    bit [1:0] opcode = vif.l2_req_opcode;
    int id = vif.l2_req_id;
    bit [33:0] line = vif.l2_req_line;
    dc_l2_line entry = line_of(line);

    note(line, $sformatf("request %0d id %0d beat %0d (directory %0d, dirty %0d)", opcode, id, vif.l2_req_beat, entry.l1,
                         mem.dirty(line)));
    if (putm_open >= 0) begin
      if (opcode != LK_L2_PUTM || id != putm_open || vif.l2_req_beat != 1 || line != id_line[putm_open])
        dc_log::error($sformatf("request %0d id %0d between the beats of PUTM id %0d", opcode, id, putm_open));
      else finish_putm(id, {vif.l2_req_data, putm_beat0});
      putm_open = -1;
      return;
    end

    case (opcode)
      LK_L2_GETS, LK_L2_GETM, LK_L2_UPGRADE: begin
        if (id >= 12) begin
          dc_log::error($sformatf("request %0d for line %h uses id %0d", opcode, line, id));
          return;
        end
        if (id_state[id] != 0) begin
          dc_log::error($sformatf("request %0d for line %h reuses open id %0d", opcode, line, id));
          return;
        end
        for (int other = 0; other < 12; other++)
          if (id_state[other] != 0 && id_line[other] == line)
            dc_log::error($sformatf("second request (id %0d) for line %h while id %0d is open", id, line, other));
        if (entry.l1 == 2 && mem.dirty(line) && !snoop_open(line))
          line_error(line, $sformatf("request id %0d for line %h before the PUTM of its dirty copy", id, line));
        else if (opcode != LK_L2_UPGRADE && entry.l1 != 0 && !entry.gone && !snoop_open(line) &&
                 !(snp_cur != null && snp_cur.line == line))
          line_error(line, $sformatf("request %0d id %0d for line %h, which left the L1 without a line event", opcode,
                                     id, line));
        id_state[id] = 1;
        id_line[id] = line;
        id_opcode[id] = opcode;
        id_beats_sent[id] = 0;
        id_fill_done[id] = -1;
        id_data[id] = 0;
        push_op(line, opcode == LK_L2_GETS ? OP_GETS : opcode == LK_L2_GETM ? OP_GETM : OP_UPGRADE,
                dc_log::cycle + latency + $urandom_range(0, jitter), 0, 0, id);
      end
      LK_L2_PUTM: begin
        if (id != 12 && id != 13) dc_log::error($sformatf("PUTM for line %h uses id %0d", line, id));
        else if (id_state[id] != 0 || dc_log::cycle < id_free_cycle[id])
          dc_log::error($sformatf("PUTM for line %h reuses open id %0d", line, id));
        else if (vif.l2_req_beat != 0) dc_log::error($sformatf("PUTM for line %h starts with beat 1", line));
        else begin
          for (int other = 12; other < 14; other++)
            if (id_state[other] != 0 && id_line[other] == line)
              dc_log::error($sformatf("second PUTM for line %h before PUTACK", line));
          putm_open = id;
          id_line[id] = line;
          putm_beat0 = vif.l2_req_data;
        end
      end
      default: ;
    endcase
  endfunction

  function void take_grantack(int id);
    dc_l2_line entry;
    if (id >= 12 || id_state[id] != 2) begin
      dc_log::error($sformatf("GRANTACK id %0d without an open grant", id));
      return;
    end
    entry = line_of(id_line[id]);
    note(id_line[id], $sformatf("GRANTACK id %0d", id));
    if (id_data[id] && (id_beats_sent[id] != 2 || dc_log::cycle <= id_last_beat[id]))
      dc_log::error($sformatf("GRANTACK id %0d before both DATA beats arrived", id));
    if (!id_data[id] && dc_log::cycle <= id_last_beat[id])
      dc_log::error($sformatf("GRANTACK id %0d in the cycle of its UPGRADEACK", id));
    if (id_data[id] && id_fill_done[id] < 0)
      dc_log::error($sformatf("GRANTACK id %0d (line %h) before dc_fill_done named it", id, id_line[id]));
    if (entry.stage != 2 || entry.grant_id != id) dc_log::error($sformatf("GRANTACK id %0d for an idle line", id));
    entry.busy = 0;
    entry.stage = 0;
    entry.cur = null;
    id_state[id] = 0;
    free_expected = id_thread[id];
    id_thread[id] = -1;
  endfunction

  function void finish_putm(int id, bit [511:0] data);
    dc_l2_line entry = line_of(id_line[id]);
    dc_beat ack = new();
    putms++;
    if (!entry.gone) entry.putm_event_due = dc_log::cycle + 16;
    if (entry.l1 == 2) begin
      if (data != mem.get_ref(id_line[id]))
        dc_log::error($sformatf("PUTM line %h: expected %h seen %h", id_line[id], mem.get_ref(id_line[id]), data));
      mem.put_l2(id_line[id], data);
      entry.l1 = 0;
    end
    id_state[id] = 3;
    ack.ready = dc_log::cycle + latency / 2 + $urandom_range(0, jitter);
    ack.opcode = LK_L2_PUTACK;
    ack.id = id;
    rsp_q.push_back(ack);
  endfunction

  function void take_snoop_response();
    if (vif.snp_rsp_opcode == LK_SNPRSP_GRANTACK) begin
      if (ackdata_open) dc_log::error("GRANTACK between the beats of an ACKDATA");
      if (vif.snp_rsp_beat != 0) dc_log::error("GRANTACK with beat 1");
      take_grantack(vif.snp_rsp_id);
    end else if (vif.snp_rsp_opcode > LK_SNPRSP_GRANTACK) begin
      dc_log::error($sformatf("reserved snoop response opcode %0d", vif.snp_rsp_opcode));
    end else if (ackdata_open) begin
      if (vif.snp_rsp_opcode != LK_SNPRSP_ACKDATA || vif.snp_rsp_beat != 1)
        dc_log::error("snoop response between the beats of an ACKDATA");
      else finish_snoop(1, {vif.snp_rsp_data, ackdata_beat0});
      ackdata_open = 0;
    end else if (vif.snp_rsp_opcode == LK_SNPRSP_ACK) begin
      if (vif.snp_rsp_beat != 0) dc_log::error("ACK with beat 1");
      finish_snoop(0, '0);
    end else begin
      if (vif.snp_rsp_beat != 0) dc_log::error("ACKDATA starts with beat 1");
      ackdata_open = 1;
      ackdata_beat0 = vif.snp_rsp_data;
    end
  endfunction

  function void finish_snoop(bit with_data, bit [511:0] data);
    dc_snoop snoop;
    dc_l2_line entry;
    if (snp_wait.size() == 0) begin
      dc_log::error("snoop response without a snoop");
      return;
    end
    snoop = snp_wait.pop_front();
    snoop.answered = dc_log::cycle;
    note(snoop.line, $sformatf("snoop inv %0d answered, data %0d", snoop.inv, with_data));
    snp_done.push_back(snoop);
    snoops_answered++;
    entry = line_of(snoop.line);
    // Data from an L1 that is no longer owner comes from a writeback buffer that an earlier snoop already took.
    if (with_data && entry.l1 != 2) ackdatas++;
    else if (with_data) begin
      ackdatas++;
      if (data != mem.get_ref(snoop.line))
        dc_log::error($sformatf("ACKDATA line %h: expected %h seen %h", snoop.line, mem.get_ref(snoop.line), data));
      mem.put_l2(snoop.line, data);
    end else if (mem.dirty(snoop.line)) begin
      dc_log::error($sformatf("ACK for line %h whose latest data %h the L2 does not hold (%h)", snoop.line,
                              mem.get_ref(snoop.line), mem.get_l2(snoop.line)));
      mem.put_l2(snoop.line, mem.get_ref(snoop.line));
    end
    if (snoop.inv) entry.l1 = 0;
    else if (entry.l1 == 2) entry.l1 = 1;
    if (snoop.from_op && entry.stage == 1) finish_op(entry);
  endfunction

  // LINE TRANSACTIONS
  function void send_snoop(dc_l2_line entry, bit inv);
    dc_snoop snoop = new();
    for (int id = 0; id < 12; id++)
      if (id_state[id] == 2 && id_line[id] == entry.line)
        dc_log::error($sformatf("L2 model snoops line %h between its grant and GRANTACK", entry.line));
    snoop.line = entry.line;
    snoop.inv = inv;
    snoop.from_op = 1;
    snp_q.push_back(snoop);
    entry.stage = 1;
  endfunction

  function void send_data(int id, bit [33:0] line, bit [1:0] grant);
    bit [511:0] value = mem.get_l2(line);
    for (int beat = 0; beat < 2; beat++) begin
      dc_beat item = new();
      item.ready = dc_log::cycle + beat * $urandom_range(0, 3);
      item.opcode = LK_L2_DATA;
      item.id = id;
      item.grant = grant;
      item.beat = beat;
      item.data = value[beat*256+:256];
      rsp_q.push_back(item);
    end
    id_data[id] = 1;
    id_grant[id] = grant;
  endfunction

  function void start_op(dc_l2_line entry);
    dc_l2_op op = entry.queue.pop_front();
    entry.cur = op;
    entry.busy = 1;
    case (op.kind)
      OP_GETS, OP_GETM, OP_UPGRADE: begin
        if (mem.dirty(entry.line))
          dc_log::error($sformatf("grant of line %h while the L1 still holds newer data", entry.line));
        if (op.kind == OP_UPGRADE && entry.l1 == 2)
          dc_log::error($sformatf("UPGRADE id %0d from the owner of line %h", op.id, entry.line));
        if (op.kind == OP_UPGRADE && entry.l1 == 1) begin
          dc_beat item = new();
          if (entry.evicted)
            dc_log::error($sformatf("UPGRADE id %0d for line %h, which the L1 evicted while it was pending",
                                    op.id, entry.line));
          item.ready = dc_log::cycle;
          item.opcode = LK_L2_UPGRADEACK;
          note(entry.line, $sformatf("UPGRADEACK id %0d", op.id));
          item.id = op.id;
          rsp_q.push_back(item);
          entry.l1 = 2;
          entry.others = 0;
        end else begin
          bit [1:0] grant = LK_MESI_M;
          if (op.kind == OP_GETS) begin
            grant = (entry.others != 0 || rand_pct() < grant_s_pct) ? LK_MESI_S : LK_MESI_E;
            if (entry.others == 2) entry.others = 1;
          end else entry.others = 0;
          send_data(op.id, entry.line, grant);
          note(entry.line, $sformatf("DATA id %0d grant %0d", op.id, grant));
          entry.l1 = grant == LK_MESI_S ? 1 : 2;
          entry.evicted = 0;
          entry.gone = 0;
          entry.data_grants++;
        end
        id_state[op.id] = 2;
        entry.stage = 2;
        entry.grant_id = op.id;
        grants++;
      end
      OP_OUT_READ:
      if (entry.l1 == 2) send_snoop(entry, 0);
      else finish_op(entry);
      OP_OUT_WRITE, OP_FLUSH:
      if (entry.l1 != 0) send_snoop(entry, 1);
      else finish_op(entry);
      OP_OUT_SNOOP: send_snoop(entry, op.inv);
      OP_OUT_HOLD: begin
        entry.stage = 3;
        entry.hold_until = dc_log::cycle + op.hold;
      end
      default: ;
    endcase
  endfunction

  function void finish_op(dc_l2_line entry);
    case (entry.cur.kind)
      OP_OUT_READ: if (entry.others == 0 || entry.others == 2) entry.others = 1;
      OP_OUT_WRITE: begin
        bit [63:0] mask = {$urandom(), $urandom()};
        bit [511:0] data;
        for (int i = 0; i < 16; i++) data[i*32+:32] = $urandom();
        if ($urandom_range(0, 3) == 0) mask = '1;
        mem.outside_write(entry.line, mask, data);
        note(entry.line, "outside write");
        entry.others = 2;
        outside_writes++;
      end
      OP_FLUSH:
      if (mem.dirty(entry.line))
        dc_log::error($sformatf("line %h: the L2 holds %h after the L1 let go, latest is %h", entry.line,
                                mem.get_l2(entry.line), mem.get_ref(entry.line)));
      default: ;
    endcase
    entry.busy = 0;
    entry.stage = 0;
    entry.cur = null;
  endfunction

  // DRIVE AFTER THE FALLING EDGE
  function void drive_quiet();
    vif.l2_req_ready = 0;
    vif.snp_rsp_ready = 0;
    vif.snp_valid = 0;
    vif.l2_rsp_valid = 0;
  endfunction

  function void drive();
    if (!vif.rst_n) begin
      vif.l2_req_ready = 0;
      vif.snp_rsp_ready = 0;
      vif.snp_valid = 0;
      vif.l2_rsp_valid = 0;
      return;
    end
    vif.l2_req_ready = dc_log::cycle >= req_stall_until && rand_pct() < req_ready_pct;
    // Only a hold of fixed length may stall the channel, as it waits for no message of the L1.
    if (vif.l2_req_valid && lines.exists(vif.l2_req_line) && lines[vif.l2_req_line].stage == 3 &&
        rand_pct() < hold_busy_pct)
      vif.l2_req_ready = 0;
    vif.snp_rsp_ready = dc_log::cycle >= snp_rsp_stall_until && rand_pct() < snp_rsp_ready_pct;

    foreach (lines[key]) begin
      dc_l2_line entry = lines[key];
      if (entry.stage == 3 && dc_log::cycle >= entry.hold_until) begin
        entry.busy = 0;
        entry.stage = 0;
        entry.cur = null;
      end
      if (!entry.busy && entry.queue.size() != 0 && entry.queue[0].ready <= dc_log::cycle &&
          dc_log::cycle >= entry.delay_until)
        start_op(entry);
    end

    if (outside_permille > 0 && pool.size() > 0 && $urandom_range(0, 999) < outside_permille) begin
      bit [33:0] line = pool[$urandom_range(0, pool.size() - 1)];
      int pick = $urandom_range(0, 7);
      if (line_of(line).queue.size() < 2)
        push_op(line, pick < 4 ? OP_OUT_WRITE : pick < 6 ? OP_OUT_READ : OP_OUT_SNOOP, dc_log::cycle, pick[0]);
    end

    if (snp_cur == null && snp_q.size() != 0 && dc_log::cycle >= snp_stall_until) snp_cur = snp_q.pop_front();
    vif.snp_valid = snp_cur != null;
    if (snp_cur != null) begin
      vif.snp_opcode = snp_cur.inv ? LK_SNP_INV : LK_SNP_SHARED;
      vif.snp_line = snp_cur.line;
    end

    vif.l2_rsp_valid = 0;
    if (dc_log::cycle >= rsp_stall_until && rand_pct() >= rsp_gap_pct) begin
      for (int i = 0; i < rsp_q.size(); i++) begin
        dc_beat item = rsp_q[i];
        bit blocked = 0;
        if (item.ready > dc_log::cycle) continue;
        for (int j = 0; j < i; j++) if (rsp_q[j].id == item.id) blocked = 1;
        if (blocked) continue;
        vif.l2_rsp_valid = 1;
        vif.l2_rsp_opcode = item.opcode;
        vif.l2_rsp_id = item.id;
        vif.l2_rsp_grant = item.grant;
        vif.l2_rsp_beat = item.beat;
        vif.l2_rsp_data = item.data;
        if (item.opcode == LK_L2_DATA) begin
          id_beats_sent[item.id]++;
          id_last_beat[item.id] = dc_log::cycle;
        end
        if (item.opcode == LK_L2_UPGRADEACK) id_last_beat[item.id] = dc_log::cycle;
        if (item.opcode == LK_L2_PUTACK) begin
          id_state[item.id] = 0;
          id_free_cycle[item.id] = dc_log::cycle + 1;
        end
        rsp_q.delete(i);
        break;
      end
    end
  endfunction
endclass
