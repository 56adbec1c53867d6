class dc_load;
  int serial;
  int thread;
  bit [33:0] line;
  int word;
  int pipe;  // -1 either pipe
  longint at_cycle;
  longint created;
  int mshr;
  bit xlat;
  bit [63:0] value_s2;
  bit pend_s2;
  bit [63:0] pend_value_s2;
  bit in_l1_s2;  // the L2 lists the line in the L1 at stage 2
  bit hit_s3;  // the L1 showed a tag hit in stage 3
  int outcomes[$];  // 0 data, 1 miss, 2 bank replay, 3 MSHR replay
  bit done;
  bit dropped;
  bit [63:0] data;
endclass

class dc_ld_agent;
  `include "lk_defs.vh"

  virtual dc_if vif;
  dc_mem mem;
  dc_l2 l2;
  dc_sb_agent sb;

  // SETTINGS
  int issue_pct = 60;
  int kill_pct = 2;
  int no_xlat_pct = 3;
  bit random_on;
  int random_threads = 3;  // threads that random loads use, one bit each
  int max_live = 40;
  bit exact_mshr;  // directed quota phases, where every MSHR is a load's
  bit quiet;

  dc_load ready_q[$];
  dc_load fixed_q[2][$];
  dc_load waiting[$];
  dc_load s1[2];
  dc_load s2[2];
  dc_load s3[2];
  dc_load s4[2];
  int serial;
  int live;
  bit [33:0] pool[$];

  // MSHRS SEEN AT THE PORTS
  bit mshr_live[12];
  bit [33:0] mshr_line[12];
  int mshr_thread[12];
  longint fill_done_at[12];
  longint freed_at[12];
  bit [33:0] freed_line[12];
  longint last_free_any;
  int active_same[2];  // cycles since thread_active last changed

  int hits;
  int misses;
  int bank_replays;
  int mshr_replays;
  int conflicts;
  int same_word_pairs;
  int completed;

  function new(virtual dc_if vif, dc_mem mem, dc_l2 l2, dc_sb_agent sb);
    this.vif = vif;
    this.mem = mem;
    this.l2 = l2;
    this.sb = sb;
    reset();
  endfunction

  function void reset();
    ready_q.delete();
    fixed_q[0].delete();
    fixed_q[1].delete();
    waiting.delete();
    s1 = '{null, null};
    s2 = '{null, null};
    s3 = '{null, null};
    s4 = '{null, null};
    live = 0;
    foreach (mshr_live[i]) begin
      mshr_live[i] = 0;
      fill_done_at[i] = -10;
      freed_at[i] = -10;
    end
  endfunction

  function dc_load make(int thread, bit [33:0] line, int word);
    dc_load load = new();
    load.serial = serial++;
    load.thread = thread;
    load.line = line;
    load.word = word;
    load.pipe = -1;
    load.created = dc_log::cycle;
    live++;
    return load;
  endfunction

  function dc_load add(int thread, bit [33:0] line, int word);
    dc_load load = make(thread, line, word);
    ready_q.push_back(load);
    return load;
  endfunction

  // A load placed on one pipe in a given cycle; its retries take either pipe.
  function dc_load add_fixed(int pipe, int thread, bit [33:0] line, int word, longint at_cycle);
    dc_load load = make(thread, line, word);
    load.pipe = pipe;
    load.at_cycle = at_cycle;
    fixed_q[pipe].push_back(load);
    return load;
  endfunction

  function int quota(int thread);
    return vif.thread_active[1-thread] ? LK_MSHR_QUOTA_SHARED : LK_MSHRS;
  endfunction

  function int mshrs_of(int thread);
    int count = 0;
    foreach (mshr_live[i]) if (mshr_live[i] && mshr_thread[i] == thread) count++;
    return count;
  endfunction

  function int mshrs_total();
    int count = 0;
    foreach (mshr_live[i]) if (mshr_live[i]) count++;
    return count;
  endfunction

  function void finish(dc_load load);
    load.done = 1;
    live--;
    completed++;
  endfunction

  function void retry(dc_load load, int delay);
    load.at_cycle = dc_log::cycle + delay;
    load.pipe = -1;
    ready_q.push_back(load);
  endfunction

  // STAGE 4 OUTCOMES
  function void sample_s4();
    bit p0_new = 0;
    if (!vif.rst_n) return;
    for (int p = 0; p < 2; p++) begin
      dc_load load = s4[p];
      bit replay = vif.dc_ld_replay_s4[p];
      bit [2:0] reason = vif.dc_ld_reason_s4[p*3+:3];
      int id = vif.dc_ld_mshr_s4[p*4+:4];
      bit miss_expected = load != null && load.xlat && replay && reason == LK_RPL_MISS;
      if (vif.dc_ld_miss_s4[p] !== miss_expected)
        dc_log::error($sformatf("pipe %0d: dc_ld_miss_s4 %b for %s", p, vif.dc_ld_miss_s4[p],
                                load == null ? "no load" : $sformatf("load %0d xlat %0d replay %0d reason %0d",
                                                                     load.serial, load.xlat, replay, reason)));
      if (load != null && vif.dc_ld_thread_s4[p] !== load.thread[0])
        dc_log::error($sformatf("pipe %0d load %0d: dc_ld_thread_s4 %0d, load of thread %0d", p, load.serial,
                                vif.dc_ld_thread_s4[p], load.thread));
      if (load == null) continue;

      // Without a translation the outcome is don't care and the pipe runs it again.
      if (!load.xlat) begin
        retry(load, $urandom_range(1, 4));
        continue;
      end

      if (load.hit_s3 && replay && reason != LK_RPL_BANK)
        dc_log::error($sformatf("pipe %0d load %0d: tag hit in stage 3, then replay reason %0d", p, load.serial,
                                reason));
      if (!load.hit_s3 && !replay)
        dc_log::error($sformatf("pipe %0d load %0d: data without a tag hit in stage 3", p, load.serial));

      if (!replay) begin
        bit [63:0] seen = vif.dc_ld_word_s4[p*64+:64];
        load.outcomes.push_back(0);
        hits++;
        if (!(seen == load.value_s2 || load.pend_s2 && seen == load.pend_value_s2))
          dc_log::error($sformatf("pipe %0d load %0d thread %0d PA %h: expected %h seen %h", p, load.serial,
                                  load.thread, {load.line, load.word[2:0], 3'b0}, load.value_s2, seen));
        if (!load.in_l1_s2)
          dc_log::error($sformatf("pipe %0d load %0d: data for line %h, which the L2 did not list in the L1", p,
                                  load.serial, load.line));
        if (p == 1 && s4[0] != null && s4[0].word == load.word &&
            {s4[0].line[7:0], s4[0].word[2:0]} != {load.line[7:0], load.word[2:0]})
          dc_log::error($sformatf("pipe 1 load %0d served in the cycle pipe 0 used bank %0d for another row",
                                  load.serial, load.word));
        load.data = seen;
        finish(load);
      end else if (reason == LK_RPL_BANK) begin
        load.outcomes.push_back(2);
        bank_replays++;
        retry(load, $urandom_range(1, 3));
      end else if (reason == LK_RPL_MSHR) begin
        load.outcomes.push_back(3);
        mshr_replays++;
        // Stage 3 saw the MSHRs as they were before frees of the last cycles.
        // A pipe 0 miss without a translation counts against pipe 1 and is not seen here.
        if (exact_mshr && dc_log::cycle > last_free_any + 3 && active_same[1-load.thread] > 3 &&
            !(p == 1 && s4[0] != null && !s4[0].xlat)) begin
          int own = mshrs_of(load.thread) + (p == 1 && p0_new && s4[0].thread == load.thread);
          int total = mshrs_total() + (p == 1 && p0_new);
          if (own < quota(load.thread) && total < LK_MSHRS)
            dc_log::error($sformatf("pipe %0d load %0d thread %0d: MSHR replay with %0d of %0d MSHRs held, %0d in all",
                                    p, load.serial, load.thread, own, quota(load.thread), total));
        end
        retry(load, $urandom_range(2, 12));
      end else if (reason == LK_RPL_MISS) begin
        load.outcomes.push_back(1);
        misses++;
        if (id >= LK_MSHRS) begin
          dc_log::error($sformatf("pipe %0d load %0d: miss names MSHR %0d", p, load.serial, id));
          retry(load, 1);
          continue;
        end
        if (mshr_live[id] && mshr_line[id] != load.line) begin
          dc_log::error($sformatf("pipe %0d load %0d line %h: miss names MSHR %0d of line %h", p, load.serial,
                                  load.line, id, mshr_line[id]));
          retry(load, 1);
          continue;
        end
        load.mshr = id;
        load.at_cycle = dc_log::cycle;

        // The MSHR freed after this load merged in stage 3: its line is in.
        if (!mshr_live[id] && freed_at[id] >= dc_log::cycle - 2 && freed_line[id] == load.line) begin
          retry(load, 0);
          continue;
        end

        // A load may merge into the MSHR of an ownership request that has not reached the channel yet.
        if (!mshr_live[id]) begin
          bit own_line = sb.own_out.exists(load.line);
          foreach (mshr_live[other])
          if (mshr_live[other] && mshr_line[other] == load.line)
            dc_log::error($sformatf("pipe %0d load %0d line %h: new MSHR %0d while MSHR %0d holds the line", p,
                                    load.serial, load.line, id, other));
          if (!own_line && mshrs_of(load.thread) >= quota(load.thread) && active_same[1-load.thread] > 3)
            dc_log::error($sformatf("pipe %0d load %0d thread %0d: new MSHR %0d beyond the quota of %0d", p,
                                    load.serial, load.thread, id, quota(load.thread)));
          if (mshrs_total() >= LK_MSHRS) dc_log::error($sformatf("load %0d: thirteenth MSHR", load.serial));
          if (p == 0) p0_new = 1;
          mshr_live[id] = 1;
          mshr_line[id] = load.line;
          mshr_thread[id] = own_line ? -1 : load.thread;
          l2.id_thread[id] = mshr_thread[id];
          fill_done_at[id] = -10;
        end

        if (fill_done_at[id] >= dc_log::cycle - 1) retry(load, 0);
        else waiting.push_back(load);
      end else begin
        dc_log::error($sformatf("pipe %0d load %0d: replay with reason %0d", p, load.serial, reason));
        retry(load, 1);
      end
    end
  endfunction

  // STAGE 3 TAG HIT
  function void sample_s3();
    if (!vif.rst_n) return;
    for (int p = 0; p < 2; p++) begin
      if (s3[p] != null) s3[p].hit_s3 = vif.dc_ld_hit_s3[p];
      else if (vif.dc_ld_hit_s3[p]) dc_log::error($sformatf("pipe %0d: tag hit with no load in stage 3", p));
    end
  endfunction

  // Stage 2 values are taken after the L2 and store buffer have seen this edge.
  function void sample_s2();
    if (!vif.rst_n) return;
    for (int p = 0; p < 2; p++) begin
      dc_load load = s2[p];
      dc_l2_line entry;
      if (load == null) continue;
      entry = l2.line_of(load.line);
      load.value_s2 = mem.ref_dword(load.line, load.word);
      load.pend_s2 = sb.pending_dword(load.line, load.word, load.pend_value_s2);
      load.in_l1_s2 = entry.l1 != 0 && !entry.gone;
    end
    if (s2[0] != null && s2[1] != null && s2[0].word == s2[1].word) begin
      if ({s2[0].line[7:0], s2[0].word[2:0]} != {s2[1].line[7:0], s2[1].word[2:0]}) conflicts++;
      else same_word_pairs++;
    end
  endfunction

  function void fill_done(int id);
    dc_load keep[$];
    if (id < 12) fill_done_at[id] = dc_log::cycle;
    foreach (waiting[i]) begin
      if (waiting[i].mshr == id) retry(waiting[i], $urandom_range(0, 2));
      else keep.push_back(waiting[i]);
    end
    waiting = keep;
  endfunction

  function void mshr_freed(int id);
    if (id >= 12) return;
    mshr_live[id] = 0;
    freed_at[id] = dc_log::cycle;
    freed_line[id] = mshr_line[id];
    last_free_any = dc_log::cycle;
  endfunction

  function void request_seen(int id, bit [2:0] opcode, bit [33:0] line);
    if (id >= 12) return;
    if (mshr_live[id] && mshr_line[id] != line)
      dc_log::error($sformatf("request id %0d for line %h, but MSHR %0d was allocated for line %h", id, line, id,
                              mshr_line[id]));
    if (!mshr_live[id]) begin
      if (opcode == LK_L2_GETS)
        dc_log::error($sformatf("GETS id %0d for line %h, which no load allocated", id, line));
      mshr_live[id] = 1;
      mshr_line[id] = line;
      mshr_thread[id] = -1;  // an ownership request, whose thread the port does not show
      l2.id_thread[id] = -1;
      fill_done_at[id] = -10;
    end
  endfunction

  // DRIVE
  function dc_load pick(int p);
    if (fixed_q[p].size() != 0) begin
      if (fixed_q[p][0].at_cycle <= dc_log::cycle) return fixed_q[p].pop_front();
      return null;
    end
    for (int i = 0; i < ready_q.size(); i++)
    if (ready_q[i].at_cycle <= dc_log::cycle) begin
      dc_load load = ready_q[i];
      ready_q.delete(i);
      return load;
    end
    if (random_on && pool.size() != 0 && live < max_live && $urandom_range(0, 99) < issue_pct) begin
      int thread = $urandom_range(0, 1);
      if (!random_threads[thread]) thread = 1 - thread;
      return make(thread, pool[$urandom_range(0, pool.size() - 1)], $urandom_range(0, 7));
    end
    return null;
  endfunction

  function void drive();
    if (!vif.rst_n || quiet) begin
      vif.dc_ld_valid_s1 = 0;
      vif.dc_ld_valid_s2 = 0;
      vif.dc_ld_xlat_s2 = 0;
      return;
    end
    for (int p = 0; p < 2; p++) begin
      s4[p] = s3[p];
      s3[p] = s2[p];
      s2[p] = s1[p];
      if (s2[p] != null && s2[p].pipe < 0 && $urandom_range(0, 99) < kill_pct) begin
        retry(s2[p], $urandom_range(1, 4));
        s2[p] = null;
      end
      if (s2[p] != null) s2[p].xlat = s2[p].pipe >= 0 || $urandom_range(0, 99) >= no_xlat_pct;
      s1[p] = pick(p);

      vif.dc_ld_valid_s1[p] = s1[p] != null;
      if (s1[p] != null) vif.dc_ld_index_s1[p*9+:9] = {s1[p].line[5:0], s1[p].word[2:0]};
      vif.dc_ld_valid_s2[p] = s2[p] != null;
      vif.dc_ld_xlat_s2[p] = s2[p] != null && s2[p].xlat;
      if (s2[p] != null) begin
        vif.dc_ld_thread_s2[p] = s2[p].thread;
        vif.dc_ld_pa_s2[p*40+:40] = {s2[p].line, s2[p].word[2:0], 3'b0};
      end
    end
  endfunction

  function void check_progress();
    foreach (waiting[i])
    if (dc_log::cycle - waiting[i].at_cycle > 3000) begin
      dc_log::error($sformatf("load %0d line %h waits on MSHR %0d for %0d cycles", waiting[i].serial, waiting[i].line,
                              waiting[i].mshr, dc_log::cycle - waiting[i].at_cycle));
      waiting[i].at_cycle = dc_log::cycle;
    end
  endfunction
endclass
