// RESET AND THE FIRST CYCLE AFTER IT
task automatic phase_reset_first_cycle();
  dc_snoop snoop;
  dc_sb_entry entry;
  dc_load load;
  longint first;

  for (int round = 0; round < 2; round++) begin
    if (round == 0) repeat (4) @(posedge clk);
    else begin
      env.ld.random_on = 1;
      env.random_store_permille = 200;
      env.l2.outside_permille = 20;
      tick(300 + $urandom_range(0, 60));
      apply_reset($urandom_range(1, 4));
      rst_n = 1'b0;
    end

    env.sb.lock_gap_pct = 0;
    snoop = new();
    snoop.line = make_line(8'h05, 7 + round);
    snoop.inv = 1;
    env.l2.snp_q.push_back(snoop);
    entry = env.sb.add_random_store(0, make_line(8'h13, 7 + round));
    load = env.ld.add_fixed(0, 1, make_line(8'haa, 7 + round), 5, 0);
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1 first = dc_log::cycle;
    tick(4);
    env.sb.lock_gap_pct = 20;
    if (snoop.taken != first) dc_log::error($sformatf("snoop offered in the first cycle after reset taken in cycle %0d, not %0d", snoop.taken, first));
    if (entry.lock_taken != first) dc_log::error($sformatf("lock offered in the first cycle after reset taken in cycle %0d, not %0d", entry.lock_taken, first));
    if (load.outcomes.size() == 0) dc_log::error("load issued in the first cycle after reset has no outcome");
    env.ld.random_on = 0;
    env.random_store_permille = 0;
    env.l2.outside_permille = 0;
    quiesce("reset");
    if (!load.done) dc_log::error("load issued in the first cycle after reset never completed");
  end
  flush_all("reset");
endtask

// BANK CONFLICTS
task automatic phase_bank();
  bit [33:0] line_a = make_line(8'h05, 20);
  bit [33:0] line_b = make_line(8'h45, 20);  // same VA[11:6], other colour
  bit [33:0] line_c = make_line(8'h05, 21);  // same set, other tag
  dc_load pipe0;
  dc_load pipe1;

  void'(env.ld.add(0, line_a, 0));
  void'(env.ld.add(0, line_b, 0));
  void'(env.ld.add(1, line_c, 0));
  quiesce("bank");
  tick(20);

  for (int word = 0; word < 8; word++) begin
    pipe0 = env.ld.add_fixed(0, 0, line_a, word, dc_log::cycle + 2);
    pipe1 = env.ld.add_fixed(1, 1, line_b, word, dc_log::cycle + 2);
    tick(8);
    expect_first(pipe0, 0, "bank conflict, pipe 0");
    expect_first(pipe1, 2, "bank conflict, pipe 1");

    pipe0 = env.ld.add_fixed(0, 0, line_a, word, dc_log::cycle + 2);
    pipe1 = env.ld.add_fixed(1, 1, line_a, word, dc_log::cycle + 2);
    tick(8);
    expect_first(pipe0, 0, "same doubleword, pipe 0");
    expect_first(pipe1, 0, "same doubleword, pipe 1");

    pipe0 = env.ld.add_fixed(0, 1, line_a, word, dc_log::cycle + 2);
    pipe1 = env.ld.add_fixed(1, 0, line_c, word, dc_log::cycle + 2);
    tick(8);
    expect_first(pipe0, 0, "same row of another way, pipe 0");
    expect_first(pipe1, 0, "same row of another way, pipe 1");

    pipe0 = env.ld.add_fixed(0, 0, line_a, word, dc_log::cycle + 2);
    pipe1 = env.ld.add_fixed(1, 0, line_a, (word + 1) % 8, dc_log::cycle + 2);
    tick(8);
    expect_first(pipe0, 0, "different banks, pipe 0");
    expect_first(pipe1, 0, "different banks, pipe 1");
  end
  quiesce("bank");
  flush_all("bank");
endtask

// LOADS THAT MEET A MISS
task automatic phase_merge();
  for (int round = 0; round < 4; round++) begin
    bit [33:0] line = make_line(round % 2 ? 8'h13 : 8'h45, 24 + round);
    dc_load first;
    dc_load pair;
    dc_load later[$];
    longint start = dc_log::cycle + 2;

    first = env.ld.add_fixed(round % 2, 0, line, 0, start);
    pair = env.ld.add_fixed(1 - round % 2, 1, line, 1, start);
    for (int i = 0; i < 4; i++) later.push_back(env.ld.add_fixed(i % 2, i / 2, line, 2 + i, start + 4 + i));
    tick(16);

    // Pipe 1 replays BANK beside a pipe 0 miss on the same line.
    if (round % 2) begin
      expect_first(first, 2, "pipe 1 beside a pipe 0 miss");
      expect_first(pair, 1, "pipe 0 miss");
      first = pair;
    end else begin
      expect_first(first, 1, "pipe 0 miss");
      expect_first(pair, 2, "pipe 1 beside a pipe 0 miss");
    end
    foreach (later[i]) begin
      expect_first(later[i], 1, "load behind a miss");
      if (later[i].outcomes.size() != 0 && later[i].outcomes[0] == 1 && later[i].mshr != first.mshr)
        dc_log::error($sformatf("load %0d merged into MSHR %0d, the miss of line %h holds %0d", later[i].serial,
                                later[i].mshr, line, first.mshr));
    end
    quiesce("merge");
  end
  flush_all("merge");
endtask

// BACKGROUND ACCESSES UNDER A STREAM OF LOADS TO ONE BANK
task automatic phase_bank_pressure();
  bit [33:0] hot_line = make_line(8'h05, 26);
  for (int round = 0; round < 2; round++) begin
    bit [33:0] drain_line = make_line(round ? 8'h05 : 8'h45, 27 + round);
    bit [33:0] miss_line = make_line(8'h13, 29 + round);
    dc_sb_entry store;
    dc_load fill;
    longint stream_end;

    void'(env.ld.add(0, hot_line, 3));
    store_word(0, drain_line, 0, 64'h1);
    quiesce("bank pressure");
    stream_end = dc_log::cycle + 250;
    // The miss takes one slot of the stream; its fill must write bank 3 while the stream goes on.
    for (longint c = dc_log::cycle + 2; c < stream_end; c++) begin
      void'(env.ld.add_fixed(0, 0, hot_line, 3, c));
      if (c == stream_end - 230) fill = env.ld.add_fixed(1, 1, miss_line, 3, c);
      else void'(env.ld.add_fixed(1, 1, hot_line, 3, c));
    end
    tick(20);
    store = env.sb.add_store(1, drain_line, 64'hff << 24, {8{64'h0bad_cafe_0000_0003}});
    while (dc_log::cycle < stream_end - 20) tick();
    if (env.sb.entries[store.index] == store)
      dc_log::error($sformatf("drain write to bank 3 of line %h not done under a load stream to that bank", drain_line));
    if (env.l2.line_of(miss_line).data_grants == 0 || env.l2.line_of(miss_line).busy)
      dc_log::error($sformatf("fill of line %h not installed under a load stream to bank 3", miss_line));
    quiesce("bank pressure");
  end
  flush_all("bank pressure");
endtask

// MSHR QUOTA PER THREAD
task automatic phase_quota();
  dc_load sibling[$];
  dc_load own[$];
  longint start;
  int latency = env.l2.latency;

  env.l2.latency = 150;
  env.ld.exact_mshr = 1;
  env.active_setting = 2'b11;
  tick(6);
  start = dc_log::cycle + 2;
  for (int i = 0; i < 8; i++) sibling.push_back(env.ld.add_fixed(0, 1, make_line(8'h13, 30 + i), 0, start + i));
  for (int i = 0; i < 7; i++) own.push_back(env.ld.add_fixed(1, 0, make_line(8'haa, 30 + i), 0, start + i + (i == 6)));
  tick(30);
  for (int i = 0; i < 8; i++) expect_first(sibling[i], i < 6 ? 1 : 3, "quota of thread 1");
  for (int i = 0; i < 7; i++) expect_first(own[i], i < 6 ? 1 : 3, "quota of thread 0");
  if (bus.dc_mshr_count[3:0] != 6 || bus.dc_mshr_count[7:4] != 6)
    dc_log::error($sformatf("dc_mshr_count %h with six misses per thread", bus.dc_mshr_count));
  quiesce("quota");

  env.active_setting = 2'b10;
  tick(6);
  sibling.delete();
  start = dc_log::cycle + 2;
  for (int i = 0; i < 12; i++)
    sibling.push_back(env.ld.add_fixed(i % 2, 1, make_line(i < 6 ? 8'h05 : 8'h45, 40 + i), i / 2, start + i / 2));
  tick(30);
  for (int i = 0; i < 12; i++) expect_first(sibling[i], 1, "thread 1 alone");
  if (bus.dc_mshr_count[7:4] != 12)
    dc_log::error($sformatf("dc_mshr_count of thread 1 is %0d with twelve misses alone", bus.dc_mshr_count[7:4]));
  quiesce("quota alone");

  env.ld.exact_mshr = 0;
  env.active_setting = 2'b11;
  env.l2.latency = latency;
  flush_all("quota");
endtask

// WRITEBACK AND READ-MODIFY-WRITE
task automatic phase_writeback_rmw();
  bit [33:0] lines[6];
  dc_sb_entry first;
  dc_sb_entry second;
  int putms = env.l2.putms;

  foreach (lines[i]) lines[i] = make_line(8'h13, 50 + i);
  foreach (lines[i]) void'(env.sb.add_random_store(i % 2, lines[i]));
  quiesce("writeback");
  first = env.sb.add_rmw(0, lines[0], 3, 64'd5);
  second = env.sb.add_rmw(1, lines[0], 3, 64'd7);
  quiesce("rmw");
  if (second.read_value != first.read_value + 64'd5)
    dc_log::error($sformatf("second read-modify-write read %h after the first read %h and added 5", second.read_value,
                            first.read_value));
  foreach (lines[i]) void'(env.sb.add_random_store(1 - i % 2, lines[i]));
  foreach (lines[i]) for (int word = 0; word < 8; word++) void'(env.ld.add(word % 2, lines[i], word));
  quiesce("writeback");
  if (env.l2.putms < putms + 2) dc_log::error("six dirty lines in one set gave fewer than two PUTMs");
  flush_all("writeback");
endtask

// FILL INTO A SET WHOSE WAYS ALL WAIT FOR AN UPGRADE
task automatic phase_pinned_upgrade();
  bit [33:0] pinned[4];
  bit [33:0] fill_line = make_line(8'h45, 64);
  longint release_at;
  bit seen_request;
  dc_load load;

  foreach (pinned[i]) pinned[i] = make_line(8'h45, 60 + i);
  env.l2.grant_s_pct = 100;
  foreach (pinned[i]) void'(env.ld.add(0, pinned[i], i));
  quiesce("pinned set");
  env.l2.grant_s_pct = 15;

  release_at = dc_log::cycle + 400;
  foreach (pinned[i]) begin
    dc_l2_line entry = env.l2.line_of(pinned[i]);
    entry.delay_until = release_at;
  end
  foreach (pinned[i]) store_word(0, pinned[i], i, 64'h1 + i);
  tick(60);
  foreach (pinned[i]) begin
    bit found = 0;
    for (int id = 0; id < 12; id++)
      if (env.l2.id_state[id] == 1 && env.l2.id_line[id] == pinned[i] && env.l2.id_opcode[id] == LK_L2_UPGRADE) found = 1;
    if (!found) dc_log::error($sformatf("no UPGRADE pending for shared line %h with a store waiting", pinned[i]));
  end

  load = env.ld.add(1, fill_line, 2);
  seen_request = 0;
  for (int wait_cycles = 0; wait_cycles < 100 && !seen_request; wait_cycles++) begin
    tick();
    for (int id = 0; id < 12; id++) if (env.l2.id_state[id] != 0 && env.l2.id_line[id] == fill_line) seen_request = 1;
  end
  env.l2.push_op(fill_line, OP_OUT_SNOOP, dc_log::cycle, 1);
  while (dc_log::cycle < release_at - 4) tick();
  if (env.l2.line_of(fill_line).stage != 2)
    dc_log::error($sformatf("fill of line %h acknowledged while every way of its set waits for an UPGRADE", fill_line));
  quiesce("pinned set");

  // Unless a woken load fetched the line again after the snoop, it is absent.
  load = env.ld.add(1, fill_line, 2);
  quiesce("pinned set");
  if (env.l2.line_of(fill_line).data_grants == 1) expect_first(load, 1, "load after the snoop that followed GRANTACK");
  flush_all("pinned set");
endtask

// FILL INTO A SET PINNED BY AN UPGRADE, AN LR HOLD AND A LOCK
task automatic phase_pinned_mixed();
  bit [33:0] lines[4];
  bit [33:0] fill_line = make_line(8'haa, 74);
  dc_sb_entry locked;
  longint release_at;
  longint hold_end;
  longint acked = 0;
  dc_load load;

  foreach (lines[i]) lines[i] = make_line(8'haa, 70 + i);
  env.l2.grant_s_pct = 100;
  void'(env.ld.add(0, lines[0], 0));
  void'(env.ld.add(0, lines[3], 0));
  void'(env.ld.add(0, lines[2], 0));
  quiesce("mixed pins");
  env.l2.grant_s_pct = 15;
  void'(env.sb.add_random_store(1, lines[2]));
  quiesce("mixed pins");

  release_at = dc_log::cycle + 320;
  for (int i = 0; i < 4; i += 3) begin
    dc_l2_line entry = env.l2.line_of(lines[i]);
    entry.delay_until = release_at;
  end
  store_word(0, lines[0], 1, 64'hfeed_0000);
  store_word(0, lines[3], 1, 64'hfeed_0003);
  void'(env.sb.add_lr(1, lines[1], 4, 64));
  locked = env.sb.add_random_store(0, lines[2]);
  locked.write_delay = 240;
  for (int wait_cycles = 0; wait_cycles < 200; wait_cycles++) begin
    tick();
    if (env.sb.hold_on[1] && env.sb.locked(lines[2])) break;
  end
  if (!(env.sb.hold_on[1] && env.sb.locked(lines[2]))) dc_log::error("LR hold and drain lock not both in place");
  hold_end = env.sb.hold_end[1];

  load = env.ld.add(0, fill_line, 0);
  while (!load.done && dc_log::cycle < release_at + 600) begin
    tick();
    if (acked == 0 && env.l2.line_of(fill_line).stage == 0 && env.l2.line_of(fill_line).grant_id >= 0 &&
        env.l2.id_state[env.l2.line_of(fill_line).grant_id] == 0 && env.l2.grants > 0 && load.outcomes.size() != 0)
      acked = dc_log::cycle;
  end
  if (acked != 0 && acked < hold_end)
    dc_log::error($sformatf("fill of line %h acknowledged in cycle %0d before the LR hold ended in %0d", fill_line,
                            acked, hold_end));
  quiesce("mixed pins");
  flush_all("mixed pins");
endtask

// DRAIN INTO A LINE THAT IS BEING EVICTED
task automatic phase_drain_leaving_evict();
  bit [33:0] lines[6];
  int jitter = env.l2.jitter;
  dc_load load;
  longint start;

  foreach (lines[i]) lines[i] = make_line(8'h05, 80 + i);
  env.l2.jitter = 0;
  for (int offset = 0; offset < 16; offset++) begin
    for (int i = 0; i < 4; i++) void'(env.sb.add_random_store(0, lines[i]));
    quiesce("drain into eviction");
    start = dc_log::cycle;
    load = env.ld.add(1, lines[4 + offset % 2], 0);
    while (dc_log::cycle < start + env.l2.latency + offset) tick();
    for (int i = 0; i < 4; i++) void'(env.sb.add_random_store(i % 2, lines[i]));
    tick(4);
    for (int i = 0; i < 4; i++) void'(env.sb.add_random_store(0, lines[i]));
    quiesce("drain into eviction");
    foreach (lines[i]) for (int word = 0; word < 8; word += 3) void'(env.ld.add(0, lines[i], word));
    quiesce("drain into eviction");
  end
  env.l2.jitter = jitter;
  flush_all("drain into eviction");
endtask

// DRAIN INTO A LINE THAT A SNOOP TAKES
task automatic phase_drain_leaving_snoop();
  bit [33:0] line = make_line(8'h13, 90);
  longint start;

  for (int kind = 0; kind < 2; kind++)
    for (int offset = 0; offset < 16; offset++) begin
      void'(env.sb.add_random_store(0, line));
      quiesce("drain into snoop");
      start = dc_log::cycle;
      env.l2.push_op(line, OP_OUT_SNOOP, start + 2, kind == 0);
      while (dc_log::cycle < start + offset) tick();
      store_word(offset % 2, line, offset % 8, {32'hc0de_0000 + offset, 32'h0 + kind});
      quiesce("drain into snoop");
      for (int word = 0; word < 8; word++) void'(env.ld.add(word % 2, line, word));
      quiesce("drain into snoop");
    end
  flush_all("drain into snoop");
endtask

// SNOOP AND OUTSIDE WRITE RIGHT BEHIND A FILL
task automatic phase_snoop_fill_race();
  bit [33:0] line = make_line(8'haa, 91);
  longint start;

  for (int offset = 0; offset < 12; offset++) begin
    start = dc_log::cycle;
    void'(env.ld.add(offset % 2, line, offset % 8));
    env.l2.push_op(line, OP_OUT_WRITE, start + offset * 3);
    for (int i = 0; i < 30; i++) begin
      if (i % 3 == 0) void'(env.ld.add(i % 2, line, i % 8));
      tick();
    end
    quiesce("snoop behind fill");
    if (offset % 3 == 0) begin
      void'(env.sb.add_random_store(0, line));
      tick(env.l2.latency + offset);
      env.l2.push_op(line, OP_OUT_READ, dc_log::cycle);
      quiesce("snoop behind fill");
    end
  end
  flush_all("snoop behind fill");
endtask

// LR SPIN AGAINST A SNOOP
task automatic phase_lr_spin_snoop();
  bit [33:0] line = make_line(8'h45, 92);
  longint hold_start;
  longint deadline;
  bit store_sent = 0;
  bit answered = 0;

  void'(env.sb.add_lr(0, line, 1, 64));
  for (int wait_cycles = 0; wait_cycles < 300 && !env.sb.hold_on[0]; wait_cycles++) tick();
  if (!env.sb.hold_on[0]) begin
    dc_log::error("LR never started its hold");
    return;
  end
  hold_start = env.sb.hold_start[0];
  env.l2.push_op(line, OP_OUT_WRITE, hold_start + 10);
  deadline = hold_start + LK_LR_HOLD_CYCLES + 40;
  while (dc_log::cycle < deadline + 100) begin
    bit lr_live = 0;
    foreach (env.sb.entries[i]) if (env.sb.entries[i] != null && env.sb.entries[i].kind == KIND_LR) lr_live = 1;
    if (!lr_live && dc_log::cycle < deadline + 60) void'(env.sb.add_lr(0, line, 1, 64));
    if (!store_sent && !env.sb.hold_on[0] && dc_log::cycle > hold_start + 20) begin
      store_word(1, line, 6, 64'h5157_0000_0000_0001);
      store_sent = 1;
    end
    tick();
  end
  foreach (env.l2.snp_done[i])
    if (env.l2.snp_done[i].line == line && env.l2.snp_done[i].taken >= hold_start) begin
      answered = 1;
      if (env.l2.snp_done[i].answered > deadline)
        dc_log::error($sformatf("snoop of line %h under an LR spin answered in cycle %0d, hold began in %0d", line,
                                env.l2.snp_done[i].answered, hold_start));
    end
  if (!answered) dc_log::error($sformatf("snoop of line %h under an LR spin never answered", line));
  quiesce("LR spin");
  flush_all("LR spin");
endtask

// LR TO ANOTHER LINE WHILE A SNOOP WAITS FOR THE HELD ONE
task automatic phase_hold_switch();
  bit [33:0] first_line = make_line(8'h13, 95);
  bit [33:0] second_line = make_line(8'haa, 96);

  for (int round = 0; round < 4; round++) begin
    void'(env.sb.add_random_store(0, first_line));
    void'(env.sb.add_random_store(0, second_line));
    quiesce("hold switch");
    void'(env.sb.add_lr(0, first_line, 0, 64));
    for (int wait_cycles = 0; wait_cycles < 200 && !(env.sb.hold_on[0] && env.sb.hold_line[0] == first_line);
         wait_cycles++)
      tick();
    env.l2.push_op(first_line, OP_OUT_WRITE, dc_log::cycle);
    for (int wait_cycles = 0; wait_cycles < 60 && !env.sb.hold_snoop_q[0]; wait_cycles++) tick();
    if (!env.sb.hold_snoop_q[0]) dc_log::error($sformatf("no dc_sb_hold_snoop while a snoop waits for held line %h", first_line));
    tick(round);

    // The second hold stands for an LR followed at once by its SC.
    void'(env.sb.add_lr(0, second_line, 0, 2 + round));
    tick(40);
    void'(env.sb.add_lr(0, second_line, 0, 8));
    quiesce("hold switch", 2000);
  end
  flush_all("hold switch");
endtask

// GRANTACK WHILE THE L2 HOLDS A REQUEST FOR A BUSY LINE
task automatic phase_grantack_channel();
  bit [33:0] busy_line = make_line(8'h13, 94);
  bit [33:0] free_line = make_line(8'h13, 93);
  longint busy_until;
  int hold_busy = env.l2.hold_busy_pct;
  int held_cycles = 0;
  bit requested = 0;
  dc_load blocked;
  dc_load served;

  env.l2.hold_busy_pct = 100;
  busy_until = dc_log::cycle + 300;
  env.l2.push_op(busy_line, OP_OUT_HOLD, dc_log::cycle, 0, 300);
  served = env.ld.add(0, free_line, 0);
  for (int wait_cycles = 0; wait_cycles < 100 && !requested; wait_cycles++) begin
    tick();
    for (int id = 0; id < 12; id++) if (env.l2.id_state[id] != 0 && env.l2.id_line[id] == free_line) requested = 1;
  end
  blocked = env.ld.add(1, busy_line, 0);
  while (dc_log::cycle < busy_until - 10) begin
    tick();
    if (bus.l2_req_valid && bus.l2_req_line == busy_line && !bus.l2_req_ready) held_cycles++;
  end
  if (held_cycles < 100)
    dc_log::error($sformatf("request for busy line %h held only %0d cycles at the channel", busy_line, held_cycles));
  if (!served.done) dc_log::error($sformatf("load of line %h not served while a request for busy line %h is held", free_line, busy_line));
  if (env.l2.line_of(free_line).busy)
    dc_log::error($sformatf("no GRANTACK for line %h while a request for busy line %h is held", free_line, busy_line));
  if (blocked.done) dc_log::error($sformatf("load of line %h served while the line is held for another core", busy_line));
  env.l2.hold_busy_pct = hold_busy;
  quiesce("GRANTACK channel");
  flush_all("GRANTACK channel");
endtask

// SNOOPS WHILE THE L2 TAKES NO REQUEST AND SENDS NO RESPONSE
task automatic phase_snoop_no_wait();
  bit [33:0] lines[5];
  longint start;
  int bound = env.snoop_bound;

  foreach (lines[i]) lines[i] = make_line(8'haa, 100 + i);
  void'(env.sb.add_random_store(0, lines[0]));
  void'(env.ld.add(0, lines[1], 0));
  quiesce("snoop without waiting");
  env.l2.grant_s_pct = 100;
  void'(env.ld.add(0, lines[2], 0));
  quiesce("snoop without waiting");
  env.l2.grant_s_pct = 15;

  start = dc_log::cycle;
  env.l2.req_stall_until = start + 400;
  env.l2.rsp_stall_until = start + 400;
  env.snoop_bound = 100;
  for (int i = 0; i < 6; i++) void'(env.ld.add(i % 2, make_line(8'h05, 105 + i), 0));
  store_word(0, lines[2], 0, 64'h600d);
  store_word(1, lines[3], 0, 64'hbad0);
  store_word(0, lines[0], 7, 64'h1234);
  tick(20);
  env.l2.push_op(lines[0], OP_OUT_SNOOP, dc_log::cycle, 0);
  env.l2.push_op(lines[1], OP_OUT_SNOOP, dc_log::cycle, 1);
  env.l2.push_op(lines[2], OP_OUT_SNOOP, dc_log::cycle, 1);
  env.l2.push_op(lines[3], OP_OUT_SNOOP, dc_log::cycle, 1);
  env.l2.push_op(lines[4], OP_OUT_SNOOP, dc_log::cycle, 0);
  env.l2.push_op(lines[0], OP_OUT_SNOOP, dc_log::cycle, 1);
  tick(300);
  foreach (lines[i]) if (env.l2.line_of(lines[i]).busy)
    dc_log::error($sformatf("snoop round of line %h not ended while the request channel is stalled", lines[i]));
  quiesce("snoop without waiting");
  env.snoop_bound = bound;
  flush_all("snoop without waiting");
endtask

// RANDOM TRAFFIC WITH RESETS
task automatic phase_random();
  int segment = RANDOM_CYCLES / (RANDOM_RESETS + 1);
  env.ld.random_on = 1;
  env.random_store_permille = 150;
  env.l2.outside_permille = 15;
  env.active_toggle_permille = 2;
  for (int round = 0; round <= RANDOM_RESETS; round++) begin
    tick(segment);
    if (round < RANDOM_RESETS) apply_reset($urandom_range(1, 5));
  end
  env.ld.random_on = 0;
  env.random_store_permille = 0;
  env.l2.outside_permille = 0;
  env.active_toggle_permille = 0;
  env.active_setting = 2'b11;
  quiesce("random", 20000);
endtask

// OWNERSHIP QUOTA PER THREAD
// The L2 holds back thread 0's GETMs, so its ownership requests stop at its quota of four and
// its ready stays low. Thread 1's requests must still be taken and its stores written.
task automatic phase_own_quota();
  bit [33:0] held[8];
  dc_sb_entry others[$];
  longint release_at;
  longint full_at;
  int taken_before[2];
  int queued;
  int ready_high;

  env.active_setting = 2'b11;
  tick(6);
  taken_before = env.sb.own_taken;
  release_at = dc_log::cycle + 700;
  foreach (held[i]) begin
    held[i] = make_line(8'h05, 70 + i);
    env.l2.line_of(held[i]).delay_until = release_at;
    store_word(0, held[i], i, 64'h0de1_0000 + i);
  end
  tick(150);
  full_at = dc_log::cycle;
  if (env.sb.own_taken[0] - taken_before[0] != 4)
    dc_log::error($sformatf("thread 0 sent %0d ownership requests against a quota of 4",
                            env.sb.own_taken[0] - taken_before[0]));

  for (int i = 0; i < 4; i++) others.push_back(env.sb.add_random_store(1, make_line(8'h45, 70 + i)));
  ready_high = 0;
  while (dc_log::cycle < release_at - 10) begin
    tick();
    if (bus.dc_sb_own_ready[0]) ready_high++;
  end
  queued = 0;
  for (int id = 0; id < 12; id++)
    foreach (held[i]) if (env.l2.id_state[id] == 1 && env.l2.id_line[id] == held[i]) queued++;
  if (queued != 4) dc_log::error($sformatf("%0d GETMs of thread 0 held at the L2, expected 4", queued));
  if (ready_high != 0)
    dc_log::error($sformatf("ownership ready of thread 0 high in %0d cycles at its quota", ready_high));
  if (env.sb.own_taken[1] - taken_before[1] < 4)
    dc_log::error($sformatf("thread 1 sent %0d ownership requests while thread 0 was at its quota",
                            env.sb.own_taken[1] - taken_before[1]));
  foreach (others[i])
  if (env.sb.entries[others[i].index] == others[i])
    dc_log::error($sformatf("store of thread 1 to line %h not written while thread 0 was at its quota",
                            others[i].line));
  quiesce("ownership quota");
  flush_all("ownership quota");
endtask

// OWNERSHIP OF ONE LINE BY BOTH THREADS
bit [33:0] race_line;
bit race_on;
int race_requests[4];  // by request opcode

always @(posedge clk)
  if (race_on && rst_n && bus.l2_req_valid && bus.l2_req_ready && bus.l2_req_line == race_line)
    race_requests[bus.l2_req_opcode]++;

// The entry skips its lock and is shown to the L1 from the next falling edge on.
function automatic void ask_ownership(int thread, bit [33:0] line);
  dc_sb_entry entry;
  bit [511:0] data = '0;
  int word = $urandom_range(0, 7);

  if (env.sb.own_reg[thread] >= 0) begin
    dc_log::error($sformatf("ownership request of thread %0d for line %h finds the request register full", thread,
                            line));
    return;
  end
  data[word*64+:64] = {$urandom(), $urandom()};
  entry = env.sb.add_store(thread, line, 64'hff << (8 * word), data);
  entry.state = SB_OWNREQ;
  env.sb.own_reg[thread] = entry.index;
endfunction

// A line absent from the L1 gets one GETM, or one GETS that the ownership requests join, followed
// by at most one UPGRADE. A line in S gets one UPGRADE.
function automatic void check_race(string what, bit shared, bit load_miss);
  int gets = race_requests[LK_L2_GETS];
  int getms = race_requests[LK_L2_GETM];
  int upgrades = race_requests[LK_L2_UPGRADE];
  bit ok;

  if (shared) ok = gets == 0 && getms == 0 && upgrades == 1;
  else if (!load_miss) ok = gets == 0 && getms == 1 && upgrades == 0;
  else ok = (gets == 0 && getms == 1 && upgrades == 0) || (gets == 1 && getms == 0 && upgrades <= 1);
  if (!ok)
    env.l2.line_error(race_line, $sformatf("%s: %0d GETS, %0d GETM and %0d UPGRADE for line %h", what, gets, getms,
                                           upgrades, race_line));
endfunction

// Every word is read back against the reference, and the L2 takes the line back for the next round.
task automatic end_race_round();
  race_on = 0;
  for (int word = 0; word < 8; word++) void'(env.ld.add(word % 2, race_line, word));
  quiesce("ownership race");
  env.l2.push_op(race_line, OP_FLUSH, dc_log::cycle);
  quiesce("ownership race");
  // One dc_sb_own_done serves every request for the line, so requests that joined leave counts behind.
  env.sb.own_out.delete(race_line);
endtask

task automatic phase_own_race();
  int grant_s = env.l2.grant_s_pct;
  longint start;

  // Both threads ask for one line in the same cycle or up to eight cycles apart.
  race_line = make_line(8'h45, 120);
  for (int shared = 0; shared < 2; shared++)
    for (int gap = 0; gap <= 8; gap++)
      for (int load_miss = 0; load_miss < 2 - shared; load_miss++)
        for (int first = 0; first < 2; first++) begin
          string what = $sformatf("%s line, thread %0d first, gap %0d%s", shared ? "shared" : "absent", first, gap,
                                  load_miss ? ", load miss between" : "");
          if (shared) begin
            env.l2.grant_s_pct = 100;
            void'(env.ld.add(first, race_line, 0));
            quiesce("ownership race");
            env.l2.grant_s_pct = grant_s;
          end
          race_requests = '{0, 0, 0, 0};
          race_on = 1;
          start = dc_log::cycle;
          ask_ownership(first, race_line);
          if (load_miss)
            void'(env.ld.add_fixed($urandom_range(0, 1), $urandom_range(0, 1), race_line, $urandom_range(0, 7),
                                   start + 2 + $urandom_range(0, gap)));
          tick(gap);
          ask_ownership(1 - first, race_line);
          quiesce("ownership race");
          check_race(what, shared, load_miss);
          end_race_round();
        end

  // A load miss of one thread meets the other thread's request, from six cycles before to ten after.
  race_line = make_line(8'h13, 121);
  for (int offset = -6; offset <= 10; offset++)
    for (int thread = 0; thread < 2; thread++) begin
      race_requests = '{0, 0, 0, 0};
      race_on = 1;
      start = dc_log::cycle + 8;
      void'(env.ld.add_fixed((offset + 6) % 2, 1 - thread, race_line, $urandom_range(0, 7), start + offset));
      while (dc_log::cycle < start) tick();
      ask_ownership(thread, race_line);
      quiesce("ownership race");
      check_race($sformatf("load miss of thread %0d at offset %0d", 1 - thread, offset), 0, 1);
      end_race_round();
    end
  flush_all("ownership race");
endtask

// REPLACEMENT AGAINST THE PLRU MODEL
// One set of its own, one access at a time, so that every touch and victim
// choice happens in an order the model knows. A load that replays BANK may or
// may not have touched the tree, so the set is refilled after one.
localparam bit [7:0] PLRU_SET = 8'h3b;

int plru_tag = 200;
int plru_victims[4];  // invalid way, PLRU way, after a pinned PLRU way, other
int plru_touches;

function automatic bit [33:0] plru_new_line();
  return make_line(PLRU_SET, plru_tag++);
endfunction

// A random valid way, or -1 once snoops have emptied the set.
function automatic int plru_valid_way(dc_plru_set set);
  int ways[$];
  for (int w = 0; w < 4; w++) if (set.valid[w]) ways.push_back(w);
  return ways.size() == 0 ? -1 : ways[$urandom_range(0, ways.size() - 1)];
endfunction

function automatic int plru_hits(dc_load load, dc_plru_set set);
  int hits = 0;
  foreach (load.outcomes[i]) begin
    if (load.outcomes[i] == 0) hits++;
    if (load.outcomes[i] == 2) set.known = 0;
  end
  if (!load.done) dc_log::error($sformatf("replacement: load %0d of line %h never completed", load.serial, load.line));
  return hits;
endfunction

// A fill of a new line, from a load or a store, with the ways in pinned held
// by the caller. The line event of the victim must name the way the model picks.
task automatic plru_miss(dc_plru_set set, bit by_store, bit pinned[4], string what);
  bit [33:0] line = plru_new_line();
  int way = set.victim(pinned);
  int kind;
  dc_load load;

  if (way < 0) begin
    dc_log::error("replacement: every way pinned");
    return;
  end
  kind = !set.valid[way] ? 0 : way == set.plru_way() ? 1 : pinned[set.plru_way()] ? 2 : 3;
  env.eviction_lines.delete();
  if (by_store) store_word(0, line, $urandom_range(0, 7), {$urandom(), $urandom()});
  else load = env.ld.add($urandom_range(0, 1), line, $urandom_range(0, 7));
  quiesce("replacement");

  if (set.valid[way] && !(env.eviction_lines.size() == 1 && env.eviction_lines[0] == set.line[way]) ||
      !set.valid[way] && env.eviction_lines.size() != 0) begin
    dc_log::error($sformatf("replacement, %s: fill of %h evicted %p, expected %s (%s, pinned %p)", what, line,
                            env.eviction_lines, set.valid[way] ? $sformatf("%h from way %0d", set.line[way], way) :
                            $sformatf("nothing, way %0d invalid", way), set.describe(), pinned));
    set.known = 0;
    return;
  end
  plru_victims[kind]++;
  set.install(way, line);
  if (!by_store) repeat (plru_hits(load, set)) set.touch(way);
endtask

// Every resident line of the set is snooped out and four new lines fill it in
// way order. The four install touches leave the tree at zero whatever it held.
task automatic plru_refill(dc_plru_set set);
  bit none[4] = '{0, 0, 0, 0};
  foreach (env.l2.lines[line]) if (line[7:0] == PLRU_SET) env.l2.push_op(line, OP_OUT_SNOOP, dc_log::cycle, 1);
  quiesce("replacement refill");
  set.valid = '{0, 0, 0, 0};
  set.known = 1;
  for (int w = 0; w < 4 && set.known; w++) plru_miss(set, 0, none, "refill");
endtask

// One or two hits in one cycle, on two banks, touched in pipe order.
task automatic plru_hit(dc_plru_set set, int count);
  dc_load loads[2];
  int ways[2];
  int words[2];
  longint at = dc_log::cycle + 2;

  words[0] = $urandom_range(0, 7);
  words[1] = (words[0] + $urandom_range(1, 7)) % 8;
  for (int p = 0; p < count; p++) begin
    ways[p] = plru_valid_way(set);
    if (ways[p] < 0) return;
    loads[p] = env.ld.add_fixed(p, $urandom_range(0, 1), set.line[ways[p]], words[p], at);
  end
  quiesce("replacement hits");
  for (int p = 0; p < count; p++) begin
    int hits = plru_hits(loads[p], set);
    if (loads[p].outcomes.size() == 0 || loads[p].outcomes[0] != 0 && loads[p].outcomes[0] != 2)
      dc_log::error($sformatf("replacement: resident line %h did not hit", set.line[ways[p]]));
    repeat (hits) set.touch(ways[p]);
    plru_touches += hits;
  end
endtask

// The PLRU way, or another valid way, is held by an LR hold or a drain lock
// while a fill picks its victim.
task automatic plru_pinned_miss(dc_plru_set set);
  bit pinned[4] = '{0, 0, 0, 0};
  int way = set.plru_way();
  bit by_lock = $urandom_range(0, 1);
  dc_sb_entry entry;
  bit ready = 0;

  if (!set.valid[way] || $urandom_range(0, 3) == 0) way = plru_valid_way(set);
  if (way < 0) return;
  if (by_lock) begin
    entry = env.sb.add_random_store(0, set.line[way]);
    entry.write_delay = 150;
  end else entry = env.sb.add_lr(0, set.line[way], $urandom_range(0, 7), 64);
  for (int wait_cycles = 0; wait_cycles < 200 && !ready; wait_cycles++) begin
    tick();
    ready = by_lock ? env.sb.locked(set.line[way]) : env.sb.held(set.line[way]);
  end
  if (!ready) begin
    dc_log::error($sformatf("replacement: %s of line %h never in place", by_lock ? "drain lock" : "LR hold",
                            set.line[way]));
    quiesce("replacement pin");
    set.known = 0;
    return;
  end
  pinned[way] = 1;
  plru_miss(set, $urandom_range(0, 1), pinned, by_lock ? "way under a drain lock" : "way under an LR hold");
  while (env.sb.hold_on[0]) tick();
endtask

task automatic phase_replacement();
  dc_plru_set set = new();
  bit none[4] = '{0, 0, 0, 0};
  int latency = env.l2.latency;
  int grant_s = env.l2.grant_s_pct;
  int kill = env.ld.kill_pct;

  // Lines come in E, so no UPGRADE or second fill touches the set, and the
  // short latency lands every fill inside a 64-cycle hold.
  env.l2.latency = 8;
  env.l2.grant_s_pct = 0;
  env.ld.kill_pct = 0;
  set.known = 0;
  for (int round = 0; round < 160; round++) begin
    int pick = $urandom_range(0, 99);
    if (!set.known) plru_refill(set);
    if (pick < 30) plru_hit(set, $urandom_range(1, 2));
    else if (pick < 55) plru_miss(set, pick < 40, none, "unpinned");
    else if (pick < 75) plru_pinned_miss(set);
    else if (pick < 85) begin
      int way = plru_valid_way(set);
      if (way < 0) continue;
      env.l2.push_op(set.line[way], OP_OUT_SNOOP, dc_log::cycle, 1);
      quiesce("replacement snoop");
      set.invalidate(set.line[way]);
    end else begin
      int way = plru_valid_way(set);
      if (way < 0) continue;
      store_word($urandom_range(0, 1), set.line[way], $urandom_range(0, 7), {$urandom(), $urandom()});
      quiesce("replacement store");
    end
  end
  $display("replacement: victims %0d invalid, %0d PLRU, %0d after a pinned PLRU way, %0d other pinned; %0d touches",
           plru_victims[0], plru_victims[1], plru_victims[2], plru_victims[3], plru_touches);
  if (plru_victims[0] == 0 || plru_victims[1] == 0 || plru_victims[2] == 0 || plru_touches == 0)
    dc_log::error("replacement: a kind of victim choice was never checked");
  env.l2.latency = latency;
  env.l2.grant_s_pct = grant_s;
  env.ld.kill_pct = kill;
  flush_all("replacement");
endtask
