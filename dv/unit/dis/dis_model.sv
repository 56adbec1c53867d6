// Reference model of the disambiguation unit, written from its unit note.
package dis_model_pkg;

  `include "lk_h3_table.vh"
  `include "lk_defs.vh"

  localparam int THREADS = 2;
  localparam int PIPES = 2;
  localparam int SLOTS = LK_PROBE_QUEUE;
  localparam int RM_LANES = 5;
  localparam int COUNT_MAX = 7;

  typedef struct {
    bit flt_valid[PIPES];
    bit flt_thread[PIPES];
    int flt_lq[PIPES];
    bit flt_epoch[PIPES];
    bit flt_half[PIPES];
    bit [33:0] flt_line[PIPES];
    bit entry_epoch[PIPES];  // lq_epoch of the named entry
    bit entry_inserted[PIPES];  // lq_flt_ins of the named half

    bit rm_thread[RM_LANES];
    bit rm_valid[2*RM_LANES];
    int rm_idx_a[2*RM_LANES];
    int rm_idx_b[2*RM_LANES];

    bit sta_valid;
    bit sta_thread;
    bit [7:0] sta_rob;
    int sta_sq;
    bit sta_half;
    bit [36:0] sta_word;
    bit [7:0] sta_mask;
    bit scam_hit;
    bit [7:0] scam_ld_rob;
    bit [47:0] scam_ld_pc;

    bit lev_valid;
    bit [33:0] lev_line;
    bit lev_inv;
    bit sbw_valid;
    bit sbw_thread;
    bit [33:0] sbw_line;
    bit wr_valid;
    bit wr_ready;
    bit [7:0] wr_banks;
    bit sb_lev_valid;
    bit sb_lev_thread;
    bit [33:0] sb_lev_line;
    bit lcam_hit;
    bit [7:0] lcam_ld_rob;
    bit [47:0] lcam_ld_pc;

    bit kill_valid[THREADS];
    bit [7:0] kill_rob[THREADS];
    bit full_search[THREADS];
  } dis_in_t;

  typedef struct {
    bit s3_flt_valid[PIPES];
    int s3_flt_idx_a[PIPES];
    int s3_flt_idx_b[PIPES];
    bit replay[PIPES];
    int replay_slot[PIPES];
    bit walk_ready;

    bit scam_valid;
    bit scam_thread;
    bit [7:0] scam_rob;
    bit [73:0] scam_word;
    bit [15:0] scam_mask;

    bit lsnap_valid[SLOTS];
    bit lsnap_thread[SLOTS];
    bit lcam_valid;
    int lcam_slot;
    bit [33:0] lcam_line;
    bit lev_ready;
    bit sb_ready;
    bit pending[THREADS];
    bit busy[THREADS][SLOTS];
    bit done[SLOTS];

    bit viol_valid;
    bit viol_thread;
    bit [7:0] viol_rob;
    bit [47:0] viol_pc;
    bit viol_store;
    int viol_sq;

    bit mode[THREADS];
    int probes[THREADS];
    int searches[THREADS];
    int needless[THREADS];
    int violations[THREADS];
  } dis_out_t;

  // H3 written column by column: index = XOR of the columns of the set bits.
  function automatic int h3(input int which, input bit [33:0] line, input int index_w);
    int value = 0;
    for (int i = 0; i < LK_H3_IN_W; i++) begin
      if (line[i]) begin
        int column = 0;
        for (int j = 0; j < index_w; j++) begin
          bit b = (which == 0) ? LK_H3_MATRIX_A[j*LK_H3_IN_W+i] : LK_H3_MATRIX_B[j*LK_H3_IN_W+i];
          column |= int'(b) << j;
        end
        value ^= column;
      end
    end
    return value;
  endfunction

  // r lies at or after k in the 128-op window
  function automatic bit at_or_after(input bit [7:0] r, input bit [7:0] k);
    bit [7:0] d = r - k;
    return d < 128;
  endfunction

  class dis_ref;
    int counters;
    int index_w;

    // filter
    int cnt[];
    bit ins_late_valid[PIPES];
    bit ins_late_thread[PIPES];
    int ins_late_a[PIPES];
    int ins_late_b[PIPES];
    bit rm_late_valid[2*RM_LANES];
    bit rm_late_thread[2*RM_LANES];
    int rm_late_a[2*RM_LANES];
    int rm_late_b[2*RM_LANES];
    bit mode[THREADS];
    int resident[THREADS];

    // probe queue
    bit q_valid[SLOTS];
    bit q_waiting[SLOTS];
    bit q_writing[SLOTS];  // store buffer write not yet reported complete
    bit q_searched[SLOTS];  // search over, held for the write
    bit q_thread[SLOTS];
    bit [33:0] q_line[SLOTS];
    int q_a[SLOTS];
    int q_b[SLOTS];
    longint q_seq[SLOTS];
    longint next_seq;
    bit s_valid;
    int s_slot;
    bit s_hit;
    bit r_valid;
    int r_slot;
    bit r_thread;
    bit done_prev[SLOTS];
    int pend;
    bit wr_valid_prev;
    bit wr_ready_prev;
    bit running;
    int reports_first;  // writes reported complete before their search ended
    int searches_first;  // searches that ended while their write went on

    // store pipe
    bit s4_valid;
    bit s4_thread;
    bit [7:0] s4_rob;
    int s4_sq;
    bit s4_half;
    bit [36:0] s4_word;
    bit [7:0] s4_mask;
    bit s5_valid;
    bit s5_thread;
    int s5_sq;

    // violations
    bit kill_prev[THREADS];
    bit [7:0] kill_prev_rob[THREADS];
    bit h_valid[THREADS];
    bit [7:0] h_rob[THREADS];
    bit [47:0] h_pc[THREADS];
    bit h_slots[THREADS][SLOTS];
    bit rr;

    string errors[$];

    function new(int counters);
      this.counters = counters;
      this.index_w = $clog2(counters);
      cnt = new[THREADS * counters];
      reset();
    endfunction

    function void reset();
      foreach (cnt[i]) cnt[i] = 0;
      for (int t = 0; t < THREADS; t++) begin
        mode[t] = 0;
        resident[t] = 0;
        kill_prev[t] = 0;
        kill_prev_rob[t] = 0;
        h_valid[t] = 0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        q_valid[s] = 0;
        q_waiting[s] = 0;
        q_writing[s] = 0;
        q_searched[s] = 0;
        done_prev[s] = 0;
      end
      for (int h = 0; h < 2 * RM_LANES; h++) rm_late_valid[h] = 0;
      for (int p = 0; p < PIPES; p++) ins_late_valid[p] = 0;
      next_seq = 0;
      s_valid = 0;
      r_valid = 0;
      pend = 0;
      wr_valid_prev = 0;
      wr_ready_prev = 0;
      running = 0;
      s4_valid = 0;
      s5_valid = 0;
      rr = 0;
    endfunction

    function int count(int t, int i);
      return cnt[t*counters+i];
    endfunction

    // An insert is counted a cycle after its stage 3, and probes see it
    // meanwhile.
    function bit counted(bit t, int i);
      if (cnt[t*counters+i] != 0) return 1;
      for (int p = 0; p < PIPES; p++)
      if (ins_late_valid[p] && ins_late_thread[p] == t && (ins_late_a[p] == i || ins_late_b[p] == i))
        return 1;
      return 0;
    endfunction

    function bit filter_hit(bit t, int a, int b, bit full);
      return full || mode[t] || (counted(t, a) && counted(t, b));
    endfunction

    // One cycle: fills the outputs expected in it, then moves to the next.
    function void step(input dis_in_t in, output dis_out_t out);
      bit fire[PIPES];
      int inc[THREADS][int];
      int dec[THREADS][int];
      int fires[THREADS];
      int removes[THREADS];
      bit finish[SLOTS];
      bit write_end[SLOTS];
      bit ends[SLOTS];
      int arr_thread[$];
      bit arr_write[$];
      bit [33:0] arr_line[$];
      int free_slots[$];
      int probe_slot;
      bit probe_hit;
      bit store_ok, line_ok;
      bit cand[THREADS];
      bit cand_store[THREADS];
      bit [7:0] cand_rob[THREADS];
      bit [47:0] cand_pc[THREADS];
      bit l_valid[THREADS];
      bit [7:0] l_rob[THREADS];
      bit [47:0] l_pc[THREADS];
      bit l_slots[THREADS][SLOTS];
      int chosen;
      int occupied;
      int need;
      bit seen;
      int pend_now;

      out = '{default: '0};
      for (int s = 0; s < SLOTS; s++) finish[s] = 0;
      for (int t = 0; t < THREADS; t++) begin
        fires[t] = 0;
        removes[t] = 0;
        out.mode[t] = mode[t];
      end
      out.walk_ready = running;

      // inserts
      for (int p = 0; p < PIPES; p++) begin
        out.s3_flt_idx_a[p] = h3(0, in.flt_line[p], index_w);
        out.s3_flt_idx_b[p] = h3(1, in.flt_line[p], index_w);
        fire[p] = in.flt_valid[p] && !in.entry_inserted[p] && in.entry_epoch[p] == in.flt_epoch[p];
        out.s3_flt_valid[p] = fire[p];
        if (ins_late_valid[p]) begin
          inc[ins_late_thread[p]][ins_late_a[p]] += 1;
          inc[ins_late_thread[p]][ins_late_b[p]] += 1;
          fires[ins_late_thread[p]]++;
        end
      end

      // removals, counted one cycle after their lane
      for (int h = 0; h < 2 * RM_LANES; h++) begin
        if (rm_late_valid[h]) begin
          bit t = rm_late_thread[h];
          dec[t][rm_late_a[h]] += 1;
          dec[t][rm_late_b[h]] += 1;
          removes[t]++;
        end
        rm_late_valid[h] = in.rm_valid[h];
        rm_late_thread[h] = in.rm_thread[h/2];
        rm_late_a[h] = in.rm_idx_a[h];
        rm_late_b[h] = in.rm_idx_b[h];
      end

      // store probe at S3, CAM at S4, result at S5
      out.scam_valid = s4_valid;
      out.scam_thread = s4_thread;
      out.scam_rob = s4_rob;
      out.scam_word = s4_half ? {s4_word, 37'd0} : {37'd0, s4_word};
      out.scam_mask = s4_half ? {s4_mask, 8'd0} : {8'd0, s4_mask};
      if (s4_valid) out.searches[s4_thread]++;
      if (s5_valid && !in.scam_hit) out.needless[s5_thread]++;
      if (in.sta_valid) out.probes[in.sta_thread]++;

      // line events
      if (in.lev_valid && in.lev_inv) begin
        arr_thread.push_back(0);
        arr_line.push_back(in.lev_line);
        arr_write.push_back(0);
        arr_thread.push_back(1);
        arr_line.push_back(in.lev_line);
        arr_write.push_back(0);
      end
      if (in.sbw_valid) begin
        arr_thread.push_back(!in.sbw_thread);
        arr_line.push_back(in.sbw_line);
        arr_write.push_back(1);
      end
      occupied = 0;
      for (int s = 0; s < SLOTS; s++) begin
        if (q_valid[s]) occupied++;
        else free_slots.push_back(s);
        if (q_valid[s]) out.pending[q_thread[s]] = 1;
        if (q_valid[s]) out.busy[q_thread[s]][s] = 1;
        out.done[s] = done_prev[s];
      end
      // an event of this cycle is pending and busy at once, in the slot it takes
      foreach (arr_thread[k]) out.pending[arr_thread[k]] = 1;
      for (int k = 0; k < arr_thread.size() && k < free_slots.size(); k++)
        out.busy[arr_thread[k]][free_slots[k]] = 1;
      if (arr_thread.size() > free_slots.size())
        errors.push_back($sformatf("%0d line events find %0d free probe queue entries",
                                   arr_thread.size(), free_slots.size()));

      // readies
      seen = in.wr_valid && (!wr_valid_prev || wr_ready_prev) && in.wr_banks != 0;
      pend_now = pend + int'(seen) - int'(in.sbw_valid);
      if (pend_now < 0) errors.push_back("store buffer write event without a write in flight");
      need = occupied + arr_thread.size() + pend_now;
      out.lev_ready = running && need + 2 <= SLOTS;
      out.sb_ready = running && need + 1 + (out.lev_ready ? 2 : 0) <= SLOTS;

      // replay of loads on a pending line
      for (int p = 0; p < PIPES; p++) begin
        out.replay_slot[p] = -1;
        for (int s = SLOTS - 1; s >= 0; s--)
        if (q_valid[s] && q_thread[s] == in.flt_thread[p] && q_line[s] == in.flt_line[p])
          out.replay_slot[p] = s;
        out.replay[p] = in.flt_valid[p] && out.replay_slot[p] >= 0;
      end

      // probe of the oldest entry not yet probed
      probe_slot = -1;
      for (int s = 0; s < SLOTS; s++)
      if (q_valid[s] && q_waiting[s] && (probe_slot < 0 || q_seq[s] < q_seq[probe_slot]))
        probe_slot = s;
      probe_hit = 0;
      if (probe_slot >= 0) begin
        probe_hit = filter_hit(q_thread[probe_slot], q_a[probe_slot], q_b[probe_slot],
                               in.full_search[q_thread[probe_slot]]);
        out.probes[q_thread[probe_slot]]++;
      end

      // search stage
      out.lcam_valid = s_valid && s_hit;
      out.lcam_slot = s_slot;
      out.lcam_line = q_line[s_slot];
      if (out.lcam_valid) out.searches[q_thread[s_slot]]++;
      if (s_valid && !s_hit) finish[s_slot] = 1;
      if (r_valid && !in.lcam_hit) out.needless[r_thread]++;

      // violations
      store_ok = s5_valid && in.scam_hit &&
          !(kill_prev[s5_thread] && at_or_after(in.scam_ld_rob, kill_prev_rob[s5_thread]));
      line_ok = r_valid && in.lcam_hit &&
          !(kill_prev[r_thread] && at_or_after(in.lcam_ld_rob, kill_prev_rob[r_thread]));
      if (r_valid && !line_ok) finish[r_slot] = 1;
      for (int t = 0; t < THREADS; t++) begin
        l_valid[t] = h_valid[t];
        l_rob[t] = h_rob[t];
        l_pc[t] = h_pc[t];
        for (int s = 0; s < SLOTS; s++) l_slots[t][s] = h_valid[t] && h_slots[t][s];
        if (line_ok && r_thread == t) begin
          l_slots[t][r_slot] = 1;
          if (!h_valid[t] || at_or_after(h_rob[t], in.lcam_ld_rob)) begin
            l_rob[t] = in.lcam_ld_rob;
            l_pc[t]  = in.lcam_ld_pc;
          end
          l_valid[t] = 1;
        end
        cand_store[t] = store_ok && s5_thread == t;
        cand[t] = l_valid[t] || (store_ok && s5_thread == t);
        cand_rob[t] = cand_store[t] ? in.scam_ld_rob : l_rob[t];
        cand_pc[t] = cand_store[t] ? in.scam_ld_pc : l_pc[t];
      end
      if (store_ok) chosen = s5_thread;
      else if (cand[0] && cand[1]) chosen = rr;
      else if (cand[1]) chosen = 1;
      else chosen = 0;
      out.viol_valid = cand[0] || cand[1];
      if (out.viol_valid) begin
        out.viol_thread = chosen;
        out.viol_rob = cand_rob[chosen];
        out.viol_pc = cand_pc[chosen];
        out.viol_store = cand_store[chosen];
        out.viol_sq = cand_store[chosen] ? s5_sq : 0;
        out.violations[chosen]++;
        if (!store_ok && cand[0] && cand[1]) rr = !chosen;
      end
      for (int t = 0; t < THREADS; t++) begin
        // a store report of the thread keeps the line violation of an older load
        bit reported = out.viol_valid && chosen == t &&
            (!cand_store[t] || at_or_after(l_rob[t], in.scam_ld_rob));
        bit killed = in.kill_valid[t] && at_or_after(l_rob[t], in.kill_rob[t]);
        if (l_valid[t] && (reported || killed)) begin
          for (int s = 0; s < SLOTS; s++) if (l_slots[t][s]) finish[s] = 1;
          h_valid[t] = 0;
        end else begin
          h_valid[t] = l_valid[t];
          h_rob[t] = l_rob[t];
          h_pc[t] = l_pc[t];
          for (int s = 0; s < SLOTS; s++) h_slots[t][s] = l_slots[t][s];
        end
      end

      // snapshots and new entries
      for (int k = 0; k < arr_thread.size() && k < free_slots.size(); k++) begin
        int s = free_slots[k];
        out.lsnap_valid[s] = 1;
        out.lsnap_thread[s] = arr_thread[k];
      end

      // A store buffer write entry ends once its search is over and the
      // writing thread has reported the line complete, in either order.
      for (int s = 0; s < SLOTS; s++) begin
        write_end[s] = in.sb_lev_valid && q_valid[s] && q_writing[s] &&
            q_thread[s] != in.sb_lev_thread && q_line[s] == in.sb_lev_line;
        ends[s] = q_valid[s] && (finish[s] || q_searched[s]) && (!q_writing[s] || write_end[s]);
        if (write_end[s] && !finish[s] && !q_searched[s]) reports_first++;
        if (finish[s] && q_writing[s] && !write_end[s]) searches_first++;
      end

      // END OF CYCLE
      // store pipe
      s5_valid = s4_valid;
      s5_thread = s4_thread;
      s5_sq = s4_sq;
      s4_valid = in.sta_valid &&
          filter_hit(in.sta_thread, h3(0, in.sta_word[36:3], index_w),
                     h3(1, in.sta_word[36:3], index_w), in.full_search[in.sta_thread]) &&
          !(in.kill_valid[in.sta_thread] && at_or_after(in.sta_rob, in.kill_rob[in.sta_thread]));
      s4_thread = in.sta_thread;
      s4_rob = in.sta_rob;
      s4_sq = in.sta_sq;
      s4_half = in.sta_half;
      s4_word = in.sta_word;
      s4_mask = in.sta_mask;

      // queue
      r_valid = out.lcam_valid;
      r_slot = s_slot;
      r_thread = q_thread[s_slot];
      s_valid = probe_slot >= 0;
      s_slot = (probe_slot >= 0) ? probe_slot : 0;
      s_hit = probe_hit;
      if (probe_slot >= 0) q_waiting[probe_slot] = 0;
      for (int s = 0; s < SLOTS; s++) begin
        done_prev[s] = ends[s];
        if (ends[s]) begin
          q_valid[s] = 0;
          q_writing[s] = 0;
          q_searched[s] = 0;
        end else if (q_valid[s]) begin
          if (finish[s]) q_searched[s] = 1;
          if (write_end[s]) q_writing[s] = 0;
        end
      end
      for (int k = 0; k < arr_thread.size() && k < free_slots.size(); k++) begin
        int s = free_slots[k];
        q_valid[s] = 1;
        q_waiting[s] = 1;
        q_writing[s] = arr_write[k];
        q_searched[s] = 0;
        q_thread[s] = arr_thread[k];
        q_line[s] = arr_line[k];
        q_a[s] = h3(0, arr_line[k], index_w);
        q_b[s] = h3(1, arr_line[k], index_w);
        q_seq[s] = next_seq++;
      end
      pend = pend_now;
      wr_valid_prev = in.wr_valid;
      wr_ready_prev = in.wr_ready;
      running = 1;
      for (int t = 0; t < THREADS; t++) begin
        kill_prev[t] = in.kill_valid[t];
        kill_prev_rob[t] = in.kill_rob[t];
      end

      // filter
      for (int t = 0; t < THREADS; t++) begin
        if (!mode[t]) begin
          bit saturated = 0;
          int touched[int];
          int inc_t[int] = inc[t];
          int dec_t[int] = dec[t];
          foreach (inc_t[i]) touched[i] = 1;
          foreach (dec_t[i]) touched[i] = 1;
          foreach (touched[i]) begin
            int value = cnt[t*counters+i] + (inc_t.exists(i) ? inc_t[i] : 0) -
                (dec_t.exists(i) ? dec_t[i] : 0);
            if (value < 0)
              errors.push_back($sformatf("thread %0d counter %0d removed below zero", t, i));
            if (value > COUNT_MAX) saturated = 1;
            cnt[t*counters+i] = value & COUNT_MAX;
          end
          mode[t] = saturated;
        end else if (resident[t] == 0) begin
          int inc_t[int] = inc[t];
          for (int i = 0; i < counters; i++) cnt[t*counters+i] = 0;
          foreach (inc_t[i]) cnt[t*counters+i] = inc_t[i];
          mode[t] = 0;
        end
        resident[t] += fires[t] - removes[t];
        if (resident[t] < 0)
          errors.push_back($sformatf("thread %0d has fewer than zero resident halves", t));
      end
      for (int p = 0; p < PIPES; p++) begin
        ins_late_valid[p] = fire[p];
        ins_late_thread[p] = in.flt_thread[p];
        ins_late_a[p] = out.s3_flt_idx_a[p];
        ins_late_b[p] = out.s3_flt_idx_b[p];
      end
    endfunction
  endclass

endpackage
