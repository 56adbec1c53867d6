package lq_model_pkg;

  localparam int ROB_W = 8;
  localparam int WORD_W = 37;
  localparam int SLOTS = 8;

  typedef enum int {
    FREE,
    LIVE,
    REMOVING,
    RETURNING
  } state_e;

  typedef struct {
    state_e state;
    bit thread;
    bit [7:0] rob;
    bit [47:0] pc;
    bit epoch;
    bit split;
    bit [1:0] exec;
    bit [1:0] fwd_sq;
    bit [1:0] fwd_sb;
    bit [1:0] flt_ins;
    bit [1:0] s2_done;
    bit [7:0] fwd_rob[2];
    int flt_idx[2][2];
    bit [WORD_W-1:0] word[2];
    bit [7:0] mask[2];
    bit [47:0] va;
    bit [1:0] size;
    bit sign;
    bit parked;
    bit woken;
    bit [2:0] reason;
    bit [7:0] event_id;
    longint seq;
  } entry_t;

  typedef struct {
    bit valid;
    bit thread;
    bit [1:0] flt_valid;
    int flt_idx[2][2];
  } removal_t;

  typedef struct {
    bit std_valid;
    bit std_thread;
    bit [7:0] std_rob;
    bit drain_valid;
    bit drain_thread;
    bit [7:0] drain_rob;
    bit fill_valid;
    bit [3:0] fill_mshr;
  } events_t;

  // Wrap-aware age of ROB ids within the 128-op window.
  function automatic bit at_or_after(bit [7:0] a, bit [7:0] b);
    bit [7:0] distance = a - b;
    return !distance[7];
  endfunction

  function automatic bit younger(bit [7:0] a, bit [7:0] b);
    return a != b && at_or_after(a, b);
  endfunction

  // Reasons from the replay encoding
  localparam bit [2:0] R_STDATA = 3'd3, R_PARTIAL = 3'd4, R_ATOMIC = 3'd5, R_MISS = 3'd6;

  function automatic bit wakes(bit [2:0] reason, bit [7:0] event_id, bit thread, events_t ev);
    if (ev.std_valid && reason == R_STDATA && ev.std_thread == thread && ev.std_rob == event_id)
      return 1;
    if (ev.drain_valid && (reason == R_PARTIAL || reason == R_ATOMIC) &&
        ev.drain_thread == thread && at_or_after(ev.drain_rob, event_id))
      return 1;
    if (ev.fill_valid && reason == R_MISS && ev.fill_mshr == event_id[3:0]) return 1;
    return 0;
  endfunction

  class lq_model;
    int n;
    int cap;
    entry_t e[];
    int ring[2][$];
    bit [7:0] orders[2][$];  // incomplete fences and acquires, oldest first
    longint next_seq;
    events_t previous;
    events_t before_previous;

    // Snapshot slots
    bit snap_thread[SLOTS];
    bit snap_read[SLOTS][2][];
    bit snap_unread[SLOTS][2][];
    bit snap_ordered[SLOTS][];

    // Re-issue register
    bit rei_valid;
    int rei_lq;
    entry_t rei_entry;

    function new(int entries, int thread_cap);
      n = entries;
      cap = thread_cap;
      e = new[n];
      for (int s = 0; s < SLOTS; s++) begin
        snap_read[s][0] = new[n];
        snap_read[s][1] = new[n];
        snap_unread[s][0] = new[n];
        snap_unread[s][1] = new[n];
        snap_ordered[s] = new[n];
      end
      reset();
    endfunction

    function void reset();
      foreach (e[i]) begin
        e[i].state = FREE;
        e[i].epoch = 0;
        e[i].flt_ins = 0;
        e[i].parked = 0;
        e[i].woken = 0;
        e[i].seq = 0;
        e[i].exec = 0;
        e[i].split = 0;
      end
      ring[0].delete();
      ring[1].delete();
      orders[0].delete();
      orders[1].delete();
      next_seq = 1;
      previous = '{default: 0};
      before_previous = '{default: 0};
      for (int s = 0; s < SLOTS; s++) begin
        snap_thread[s] = 0;
        for (int i = 0; i < n; i++) begin
          snap_read[s][0][i] = 0;
          snap_read[s][1][i] = 0;
          snap_unread[s][0][i] = 0;
          snap_unread[s][1][i] = 0;
          snap_ordered[s][i] = 0;
        end
      end
      rei_valid = 0;
    endfunction

    function bit live(int i);
      return e[i].state == LIVE;
    endfunction

    // ORDERING
    // A load is ordered while a fence or acquire of its thread that is older than it has not
    // completed.
    function bit ordered(int i);
      for (int k = 0; k < orders[e[i].thread].size(); k++)
      if (younger(e[i].rob, orders[e[i].thread][k])) return 1;
      return 0;
    endfunction

    // Returns whether the completion named a listed op.
    function bit complete(bit thread, bit [7:0] rob);
      for (int k = 0; k < orders[thread].size(); k++)
      if (orders[thread][k] == rob) begin
        orders[thread].delete(k);
        return 1;
      end
      return 0;
    endfunction

    // Returns the number of ops removed.
    function int kill_orders(bit thread, bit [7:0] from);
      int removed = 0;
      for (int k = orders[thread].size() - 1; k >= 0; k--)
      if (at_or_after(orders[thread][k], from)) begin
        orders[thread].delete(k);
        removed++;
      end
      return removed;
    endfunction

    // Oldest of a set by allocation order
    function int oldest(bit set[]);
      int best = -1;
      for (int i = 0; i < n; i++) if (set[i] && (best < 0 || e[i].seq < e[best].seq)) best = i;
      return best;
    endfunction

    // STORE CAM
    function int store_cam(bit thread, bit [7:0] rob, bit [WORD_W-1:0] word[2], bit [7:0] mask[2]);
      bit stale[] = new[n];
      for (int i = 0; i < n; i++) begin
        bit any_half = 0;
        stale[i] = 0;
        if (!live(i) || e[i].thread != thread || !younger(e[i].rob, rob)) continue;
        for (int h = 0; h < 2; h++) begin
          bit overlap = 0;
          for (int p = 0; p < 2; p++)
          if (e[i].word[h] == word[p] && (e[i].mask[h] & mask[p]) != 0) overlap = 1;
          if (e[i].exec[h] && overlap && !(e[i].fwd_sq[h] && at_or_after(e[i].fwd_rob[h], rob)))
            any_half = 1;
        end
        stale[i] = any_half;
      end
      return oldest(stale);
    endfunction

    // LINE CAM
    // A half is on the line when its PA says so. A half without a PA yet may be on it, so it
    // counts as on the line when it stands for an older load that has not read.
    function bit half_on_line(int i, int h, bit [33:0] line);
      return e[i].word[h][36:3] == line;
    endfunction

    function int line_cam(int slot, bit [33:0] line);
      bit match[] = new[n];
      for (int i = 0; i < n; i++) begin
        bit read_on_line, older_unread;
        match[i] = 0;
        if (!live(i)) continue;
        read_on_line = (snap_read[slot][0][i] && half_on_line(i, 0, line)) ||
            (snap_read[slot][1][i] && e[i].split && half_on_line(i, 1, line));
        older_unread = 0;
        for (int j = 0; j < n; j++) begin
          bit unread_on_line;
          if (!live(j) || j == i || e[j].seq > e[i].seq) continue;
          unread_on_line = (snap_unread[slot][0][j] &&
                            (!e[j].s2_done[0] || half_on_line(j, 0, line))) ||
              (snap_unread[slot][1][j] && e[j].split &&
               (!e[j].s2_done[1] || half_on_line(j, 1, line)));
          if (unread_on_line) older_unread = 1;
        end
        match[i] = read_on_line && (snap_ordered[slot][i] || older_unread);
      end
      return oldest(match);
    endfunction

    // The pipes name the loads in stage 3, and those in stage 4 before their executed bit is
    // set. Every other half of the thread, stage 2 included, has not read, and so has a half
    // whose stage 4 in the event cycle takes no data (no_data). The executed lower half of a
    // split load has read only with its upper half executed or in stage 4, and a split load's
    // lower half in stage 3 counts both as read and as not read.
    function void capture(int slot, bit thread, bit pipe_valid[4], int pipe_lq[4],
                          bit pipe_half[4], bit no_data[2][]);
      bit upper_s4[] = new[n];
      bit lower_s3[] = new[n];
      for (int k = 0; k < 4; k++) begin
        if (pipe_valid[k] && k >= 2 && pipe_half[k]) upper_s4[pipe_lq[k]] = 1;
        if (pipe_valid[k] && k < 2 && !pipe_half[k] && e[pipe_lq[k]].split) lower_s3[pipe_lq[k]] = 1;
      end
      snap_thread[slot] = thread;
      for (int i = 0; i < n; i++) begin
        bit mine = live(i) && e[i].thread == thread;
        snap_read[slot][0][i] = mine && e[i].exec[0] && (!e[i].split || e[i].exec[1] || upper_s4[i]);
        snap_read[slot][1][i] = mine && e[i].exec[1];
        snap_ordered[slot][i] = mine && ordered(i);
      end
      for (int k = 0; k < 4; k++)
      if (pipe_valid[k] && live(pipe_lq[k]) && e[pipe_lq[k]].thread == thread)
        snap_read[slot][pipe_half[k]][pipe_lq[k]] = 1;
      for (int i = 0; i < n; i++) begin
        bit mine = live(i) && e[i].thread == thread;
        for (int h = 0; h < 2; h++) if (no_data[h][i]) snap_read[slot][h][i] = 0;
        snap_unread[slot][0][i] = mine && (!snap_read[slot][0][i] || lower_s3[i]);
        snap_unread[slot][1][i] = mine && !snap_read[slot][1][i];
      end
    endfunction

    // A half named in stage 3 at the event learns its outcome in its stage 4, in the next
    // cycle. If it takes no data there, the slot counts it as not read. Returns the halves moved.
    function int correct(int slot, bit no_data[2][]);
      int moved = 0;
      for (int i = 0; i < n; i++)
      for (int h = 0; h < 2; h++)
      if (no_data[h][i] && snap_read[slot][h][i]) begin
        snap_read[slot][h][i] = 0;
        snap_unread[slot][h][i] = 1;
        moved++;
      end
      return moved;
    endfunction

    function void clear_snapshots(int i);
      for (int s = 0; s < SLOTS; s++) begin
        snap_read[s][0][i] = 0;
        snap_read[s][1][i] = 0;
        snap_unread[s][0][i] = 0;
        snap_unread[s][1][i] = 0;
        snap_ordered[s][i] = 0;
      end
    endfunction

    function removal_t removal_of(int i);
      removal_t r;
      r.valid = 1;
      r.thread = e[i].thread;
      r.flt_valid = e[i].flt_ins;
      r.flt_idx = e[i].flt_idx;
      return r;
    endfunction
  endclass

endpackage
