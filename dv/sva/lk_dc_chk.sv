// Bound checker of the L1 data cache.
module lk_dc_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] thread_active,
    input logic [1:0] dc_ld_hit_s3,
    input logic [1:0] dc_ld_replay_s4,
    input logic [5:0] dc_ld_reason_s4,
    input logic [7:0] dc_mshr_count,
    input logic [11:0] mshr_valid,
    input logic [12*34-1:0] mshr_line,
    input logic [12*8-1:0] mshr_set,
    input logic [12*2-1:0] mshr_way,
    input logic [12*3-1:0] mshr_state,
    input logic [11:0] mshr_thread,
    input logic [11:0] mshr_own_alloc,
    input logic [1:0] own_pend_valid,
    input logic [2*34-1:0] own_pend_line,
    input logic [2048-1:0] mesi,
    input logic [256*3-1:0] plru,
    input logic [7:0] svc_look_set,
    input logic [7:0] svc_read_states,
    input logic [2:0] svc_read_plru,
    input logic [3:0] svc_hit_vec,
    input logic [15:0] lock_valid,
    input logic [16*8-1:0] lock_set,
    input logic [16*2-1:0] lock_way,
    input logic [7:0] drain_grant,
    input logic [7:0] drain_set,
    input logic [1:0] drain_way,
    input logic [1:0] wb_copy_valid,
    input logic [2*34-1:0] wb_line,
    input logic l2_req_valid,
    input logic l2_req_ready,
    input logic [1:0] l2_req_opcode,
    input logic [3:0] l2_req_id,
    input logic [33:0] l2_req_line,
    input logic l2_req_beat,
    input logic [255:0] l2_req_data,
    input logic snp_ready,
    input logic snp_rsp_valid,
    input logic snp_rsp_ready,
    input logic [1:0] snp_rsp_opcode,
    input logic [3:0] snp_rsp_id,
    input logic snp_rsp_beat,
    input logic [255:0] snp_rsp_data,
    input logic [33:0] snp_engine_line,
    input logic dc_sb_lock_ready,
    input logic dc_sb_wr_ready,
    input logic [1:0] dc_sb_own_ready,
    input logic sb_own_valid,
    input logic sb_own_thread,
    input logic sb_dc_lock_valid,
    input logic [3:0] sb_dc_lock_entry,
    input logic dc_sb_lock_rsp_valid,
    input logic [3:0] dc_sb_lock_rsp_entry,
    input logic sb_dc_wr_valid,
    input logic [3:0] sb_dc_wr_entry,
    input logic dc_sb_wr_done_valid,
    input logic [3:0] dc_sb_wr_done_entry,
    input logic snp_valid,
    input logic l2_rsp_valid,
    input logic [1:0] l2_rsp_opcode,
    input logic [3:0] l2_rsp_id,
    input logic l2_rsp_beat,
    input logic dis_lev_ready,
    input logic fill_retry,
    input logic snoop_retry,
    input logic [1:0] fill_slot_busy,
    input logic [2*34-1:0] fill_slot_line,
    input logic [1:0] snoop_slot_busy,
    input logic [2*34-1:0] snoop_slot_line,
    input logic [33:0] snp_line
);
  `include "lk_defs.vh"

  localparam int M = 12;
  localparam bit [2:0] MSHR_ACK = 3'd4;

  // SINGLE COPY AND SINGLE WRITER
  // A line sits in at most one way, and a drain writes only a locked way in M.
  a_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(svc_hit_vec) <= 1);

  logic drain_locked;
  always_comb begin
    drain_locked = 1'b0;
    for (int entry = 0; entry < 16; entry++) begin
      if (lock_valid[entry] && lock_set[entry*8+:8] == drain_set && lock_way[entry*2+:2] == drain_way) begin
        drain_locked = 1'b1;
      end
    end
  end

  a_drain_locked_m :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_grant != 0 |-> drain_locked && mesi[(drain_set*4+drain_way)*2+:2] == LK_MESI_M);

  // ONE OUTSTANDING REQUEST PER LINE
  logic line_twice;
  always_comb begin
    line_twice = 1'b0;
    for (int first = 0; first < M; first++) begin
      for (int second = first + 1; second < M; second++) begin
        if (mshr_valid[first] && mshr_valid[second] &&
            mshr_line[first*34+:34] == mshr_line[second*34+:34]) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  a_one_request_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  // ONE REQUEST PER LINE IN THE ALLOCATION REGISTERS
  // A line waiting for its MSHR in an allocation register has no MSHR yet and is not waiting in
  // the other thread's register, so the two requests can never both allocate.
  logic pend_twice;
  always_comb begin
    pend_twice = own_pend_valid == 2'b11 && own_pend_line[0+:34] == own_pend_line[34+:34];
    for (int thread = 0; thread < 2; thread++) begin
      for (int entry = 0; entry < M; entry++) begin
        if (own_pend_valid[thread] && mshr_valid[entry] &&
            mshr_line[entry*34+:34] == own_pend_line[thread*34+:34]) begin
          pend_twice = 1'b1;
        end
      end
    end
  end

  a_one_pending_request_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_twice);

  // MSHR QUOTA
  // The count may pass a quota that has just shrunk, but never grows past the quota it was
  // allocated under.
  for (genvar thread = 0; thread < 2; thread++) begin : g_quota
    logic [4:0] quota_q;
    logic [3:0] count_q;
    always_ff @(posedge clk) begin
      quota_q <= thread_active[1-thread] ? 5'd6 : 5'd12;
      count_q <= dc_mshr_count[thread*4+:4];
    end
    a_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
        dc_mshr_count[thread*4+:4] > count_q |-> dc_mshr_count[thread*4+:4] <= quota_q);
  end

  // STAGE 3 HIT
  // The pipe control leaves a stage 3 hit out of its quota count, so a hit
  // must take no MSHR and never end with MISS or MSHR. Data comes only after
  // a hit.
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_hit
    a_hit_takes_no_mshr :
    assert property (@(posedge clk) disable iff (!rst_n) dc_ld_hit_s3[pipe] |=>
        !dc_ld_replay_s4[pipe] || dc_ld_reason_s4[pipe*3+:3] == LK_RPL_BANK);
    a_data_after_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && !dc_ld_replay_s4[pipe] |-> $past(dc_ld_hit_s3[pipe]));
  end

  // OWNERSHIP QUOTA
  // A request is taken only while the MSHRs and the allocation register of its thread's
  // ownership requests are below the quota of the cycle before, two less than the MSHR quota.
  for (genvar thread = 0; thread < 2; thread++) begin : g_own_quota
    logic [4:0] own_quota_q;
    int own_used;
    always_ff @(posedge clk) own_quota_q <= thread_active[1-thread] ? 5'd4 : 5'd10;
    always_comb begin
      own_used = int'(own_pend_valid[thread]);
      for (int entry = 0; entry < M; entry++) begin
        if (mshr_valid[entry] && mshr_own_alloc[entry] && mshr_thread[entry] == thread) own_used++;
      end
    end
    a_own_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
        sb_own_valid && sb_own_thread == thread && dc_sb_own_ready[thread] |-> own_used < own_quota_q);
  end

  // GRANTACK ONLY AFTER INSTALL
  wire grantack_taken = snp_rsp_valid && snp_rsp_ready && snp_rsp_opcode == LK_SNPRSP_GRANTACK;
  wire [7:0] ack_set = mshr_set[snp_rsp_id*8+:8];
  wire [1:0] ack_way = mshr_way[snp_rsp_id*2+:2];

  a_grantack_installed :
  assert property (@(posedge clk) disable iff (!rst_n)
      grantack_taken |-> snp_rsp_id < M && mshr_state[snp_rsp_id*3+:3] == MSHR_ACK &&
      mesi[(ack_set*4+ack_way)*2+:2] != LK_MESI_I);

  // NO SNOOP ANSWER DURING A COPY
  wire response_start = snp_rsp_valid && snp_rsp_ready && snp_rsp_opcode != LK_SNPRSP_GRANTACK &&
      snp_rsp_beat == 1'b0;
  logic copy_of_snoop_line;
  always_comb begin
    copy_of_snoop_line = 1'b0;
    for (int wbuf = 0; wbuf < 2; wbuf++) begin
      if (wb_copy_valid[wbuf] && wb_line[wbuf*34+:34] == snp_engine_line) copy_of_snoop_line = 1'b1;
    end
  end

  a_snoop_not_during_copy :
  assert property (@(posedge clk) disable iff (!rst_n) response_start |-> !copy_of_snoop_line);

  // INSTALLER AND SNOOP SLOTS
  // The two fill slots work on different sets, and the two snoop slots on different lines.
  a_fill_slots_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_slot_busy == 2'b11 |-> fill_slot_line[0+:8] != fill_slot_line[34+:8]);
  a_snoop_slots_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_slot_busy == 2'b11 |-> snoop_slot_line[0+:34] != snoop_slot_line[34+:34]);

  // HANDSHAKES
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_req_valid && !l2_req_ready |=> l2_req_valid && $stable(
      l2_req_opcode
  ) && $stable(
      l2_req_id
  ) && $stable(
      l2_req_line
  ) && $stable(
      l2_req_beat
  ) && $stable(
      l2_req_data
  ));

  a_snp_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && !snp_rsp_ready |=> snp_rsp_valid && $stable(
      snp_rsp_opcode
  ) && $stable(
      snp_rsp_beat
  ) && $stable(
      snp_rsp_data
  ));

  a_putm_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_req_valid && l2_req_ready && l2_req_opcode == LK_L2_PUTM && l2_req_beat == 1'b0 |=>
      l2_req_valid && l2_req_opcode == LK_L2_PUTM && l2_req_beat == 1'b1 && $stable(
      l2_req_id
  ));

  a_ackdata_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && snp_rsp_ready && snp_rsp_opcode == LK_SNPRSP_ACKDATA && snp_rsp_beat == 1'b0 |=>
      snp_rsp_valid && snp_rsp_opcode == LK_SNPRSP_ACKDATA && snp_rsp_beat == 1'b1);

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !l2_req_valid && !snp_rsp_valid && !snp_ready && !dc_sb_lock_ready &&
      !dc_sb_wr_ready && dc_sb_own_ready == 2'b00);

  // ONE ANSWER PER LOCK AND ONE DONE PER WRITE
  logic [15:0] lock_open_q;
  logic [15:0] write_open_q;
  wire lock_taken = sb_dc_lock_valid && dc_sb_lock_ready;
  wire write_taken = sb_dc_wr_valid && dc_sb_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_open_q  <= '0;
      write_open_q <= '0;
    end else begin
      if (dc_sb_lock_rsp_valid) lock_open_q[dc_sb_lock_rsp_entry] <= 1'b0;
      if (lock_taken) lock_open_q[sb_dc_lock_entry] <= 1'b1;
      if (dc_sb_wr_done_valid) write_open_q[dc_sb_wr_done_entry] <= 1'b0;
      if (write_taken) write_open_q[sb_dc_wr_entry] <= 1'b1;
    end
  end

  a_lock_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_sb_lock_rsp_valid |-> lock_open_q[dc_sb_lock_rsp_entry]);
  a_lock_not_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_taken |-> !lock_open_q[sb_dc_lock_entry]);
  a_write_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_sb_wr_done_valid |-> write_open_q[dc_sb_wr_done_entry]);

  // ONE RESPONSE PER SNOOP, IN ORDER
  logic [1:0] snoops_open_q;
  wire snoop_taken = snp_valid && snp_ready;
  wire snoop_answered = snp_rsp_valid && snp_rsp_ready &&
      (snp_rsp_opcode == LK_SNPRSP_ACK || (snp_rsp_opcode == LK_SNPRSP_ACKDATA && snp_rsp_beat == 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoops_open_q <= '0;
    else snoops_open_q <= snoops_open_q + snoop_taken - snoop_answered;
  end

  // ONE OPEN SNOOP PER LINE
  // A snoop is open from the cycle it is taken to the cycle its ACK or second ACKDATA beat is
  // taken, and the L2 sends no snoop of a line that has one open. Answers come in order, so the
  // open lines are kept oldest first.
  logic [1:0] open_valid_q;
  logic [2*34-1:0] open_line_q;
  logic [1:0] open_valid_d;
  logic [2*34-1:0] open_line_d;
  logic snoop_line_open;

  always_comb begin
    snoop_line_open = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (open_valid_q[slot] && open_line_q[slot*34+:34] == snp_line) snoop_line_open = 1'b1;
    end
    open_valid_d = open_valid_q;
    open_line_d  = open_line_q;
    if (snoop_answered) begin
      open_valid_d = {1'b0, open_valid_d[1]};
      open_line_d  = {34'd0, open_line_d[34+:34]};
    end
    if (snoop_taken && !open_valid_d[0]) begin
      open_valid_d[0] = 1'b1;
      open_line_d[0+:34] = snp_line;
    end else if (snoop_taken) begin
      open_valid_d[1] = 1'b1;
      open_line_d[34+:34] = snp_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= '0;
      open_line_q  <= '0;
    end else begin
      open_valid_q <= open_valid_d;
      open_line_q  <= open_line_d;
    end
  end

  a_snoop_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_taken |-> !snoop_line_open);

  a_snoop_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && snp_rsp_opcode != LK_SNPRSP_GRANTACK |-> snoops_open_q != 0);
  a_two_snoops_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) snoops_open_q <= 2);

  // ONE GRANTACK PER GRANT
  logic [11:0] granted_q;
  wire grant_received = l2_rsp_valid && l2_rsp_id < M &&
      ((l2_rsp_opcode == LK_L2_DATA && l2_rsp_beat) || l2_rsp_opcode == LK_L2_UPGRADEACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      if (grantack_taken && snp_rsp_id < M) granted_q[snp_rsp_id] <= 1'b0;
      if (grant_received) granted_q[l2_rsp_id] <= 1'b1;
    end
  end

  a_grantack_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grantack_taken |-> granted_q[snp_rsp_id]);

  // READIES AFTER RESET
  logic rst_n_q;
  always_ff @(posedge clk) rst_n_q <= rst_n;

  a_ready_after_reset :
  assert property (@(posedge clk)
      rst_n && !rst_n_q |=> snp_ready && dc_sb_lock_ready && dc_sb_wr_ready && dc_sb_own_ready == 2'b11);

  // OCCUPANCY
  // snoop and fill wait counts, printed at the end of the run
  longint occ_cycles;
  longint occ_snoops;
  longint occ_snoop_stall;
  longint occ_snoop_open;
  longint occ_snoop_two;
  longint occ_snoop_retry;
  longint occ_fills;
  longint occ_fill_wait;
  longint occ_fill_install;
  longint occ_fill_retry;
  longint occ_fill_lev_wait;
  logic [M-1:0] filled_q;
  int filled_now;
  int installing_now;
  int fills_new;

  always_comb begin
    filled_now = 0;
    installing_now = 0;
    fills_new = 0;
    for (int entry = 0; entry < M; entry++) begin
      if (mshr_valid[entry] && mshr_state[entry*3+:3] == 3'd2) begin
        filled_now++;
        if (!filled_q[entry]) fills_new++;
      end
      if (mshr_valid[entry] && mshr_state[entry*3+:3] == 3'd3) installing_now++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      for (int entry = 0; entry < M; entry++) begin
        filled_q[entry] <= mshr_valid[entry] && mshr_state[entry*3+:3] == 3'd2;
      end
    end
  end

  initial begin
    occ_cycles = 0;
    occ_snoops = 0;
    occ_snoop_stall = 0;
    occ_snoop_open = 0;
    occ_snoop_two = 0;
    occ_snoop_retry = 0;
    occ_fills = 0;
    occ_fill_wait = 0;
    occ_fill_install = 0;
    occ_fill_retry = 0;
    occ_fill_lev_wait = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      occ_cycles++;
      occ_snoops += snoop_taken;
      occ_snoop_stall += snp_valid && !snp_ready;
      occ_snoop_open += snoops_open_q != 0;
      occ_snoop_two += snoops_open_q == 2;
      occ_snoop_retry += snoop_retry;
      occ_fills += fills_new;
      occ_fill_wait += filled_now;
      occ_fill_install += installing_now;
      occ_fill_retry += fill_retry;
      occ_fill_lev_wait += installing_now != 0 && !dis_lev_ready;
    end
  end

  final begin
    $display("DC_OCC cycles=%0d snoops=%0d snoop_stall=%0d snoop_open=%0d snoop_two=%0d snoop_retry=%0d",
             occ_cycles, occ_snoops, occ_snoop_stall, occ_snoop_open, occ_snoop_two, occ_snoop_retry);
    $display("DC_OCC fills=%0d fill_wait=%0d fill_install=%0d fill_retry=%0d fill_lev_wait=%0d",
             occ_fills, occ_fill_wait, occ_fill_install, occ_fill_retry, occ_fill_lev_wait);
  end

  // SERVICE STATE READ
  // The service port reads its set's state a cycle ahead, merged with the
  // writes of that edge, so the copy must match the flops in every cycle.
  logic [7:0] svc_read_set;
  always_ff @(posedge clk) svc_read_set <= svc_look_set;

  a_svc_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      svc_read_states == mesi[svc_read_set*8+:8] && svc_read_plru == plru[svc_read_set*3+:3]);

  // COVER
  c_putm :
  cover property (@(posedge clk) disable iff (!rst_n)
      l2_req_valid && l2_req_ready && l2_req_opcode == LK_L2_PUTM);
  c_two_snoops :
  cover property (@(posedge clk) disable iff (!rst_n) snoops_open_q == 2);
  c_ackdata :
  cover property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && snp_rsp_ready && snp_rsp_opcode == LK_SNPRSP_ACKDATA);

endmodule

bind lk_dc lk_dc_chk u_lk_dc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .thread_active(thread_active),
    .dc_ld_hit_s3(dc_ld_hit_s3),
    .dc_ld_replay_s4(dc_ld_replay_s4),
    .dc_ld_reason_s4(dc_ld_reason_s4),
    .dc_mshr_count(dc_mshr_count),
    .mshr_valid(mshr_valid),
    .mshr_line(mshr_line),
    .mshr_set(u_mshr.set_q),
    .mshr_way(u_mshr.way_q),
    .mshr_state(u_mshr.state_q),
    .mshr_thread(u_mshr.thread_q),
    .mshr_own_alloc(u_mshr.own_alloc_q),
    .own_pend_valid(u_mshr.pend_valid_q),
    .own_pend_line(u_mshr.pend_line_q),
    .mesi(u_state.mesi_q),
    .plru(u_state.plru_q),
    .svc_look_set(svc_look_set),
    .svc_read_states(u_state.svc_states),
    .svc_read_plru(u_state.svc_plru),
    .svc_hit_vec(u_svc.hit_vec & {4{u_svc.kind_q != 3'd0}}),
    .lock_valid(lock_valid),
    .lock_set(lock_set),
    .lock_way(lock_way),
    .drain_grant(bg_grant[3*8+:8]),
    .drain_set(bg_set[3*8+:8]),
    .drain_way(bg_way[3*2+:2]),
    .wb_copy_valid(wb_copy_valid),
    .wb_line(wb_held_line),
    .l2_req_valid(l2_req_valid),
    .l2_req_ready(l2_req_ready),
    .l2_req_opcode(l2_req_opcode),
    .l2_req_id(l2_req_id),
    .l2_req_line(l2_req_line),
    .l2_req_beat(l2_req_beat),
    .l2_req_data(l2_req_data),
    .snp_ready(snp_ready),
    .snp_rsp_valid(snp_rsp_valid),
    .snp_rsp_ready(snp_rsp_ready),
    .snp_rsp_opcode(snp_rsp_opcode),
    .snp_rsp_id(snp_rsp_id),
    .snp_rsp_beat(snp_rsp_beat),
    .snp_rsp_data(snp_rsp_data),
    .snp_engine_line(u_snoop.line_q[u_snoop.head_q*34+:34]),
    .dc_sb_lock_ready(dc_sb_lock_ready),
    .dc_sb_wr_ready(dc_sb_wr_ready),
    .dc_sb_own_ready(dc_sb_own_ready),
    .sb_own_valid(sb_own_valid),
    .sb_own_thread(sb_own_thread),
    .sb_dc_lock_valid(sb_dc_lock_valid),
    .sb_dc_lock_entry(sb_dc_lock_entry),
    .dc_sb_lock_rsp_valid(dc_sb_lock_rsp_valid),
    .dc_sb_lock_rsp_entry(dc_sb_lock_rsp_entry),
    .sb_dc_wr_valid(sb_dc_wr_valid),
    .sb_dc_wr_entry(sb_dc_wr_entry),
    .dc_sb_wr_done_valid(dc_sb_wr_done_valid),
    .dc_sb_wr_done_entry(dc_sb_wr_done_entry),
    .snp_valid(snp_valid),
    .l2_rsp_valid(l2_rsp_valid),
    .l2_rsp_opcode(l2_rsp_opcode),
    .l2_rsp_id(l2_rsp_id),
    .l2_rsp_beat(l2_rsp_beat),
    .dis_lev_ready(dis_lev_ready),
    .fill_retry(u_svc.fil_res_valid && u_svc.fil_res_retry),
    .snoop_retry(u_svc.snp_res_valid && u_svc.snp_res_wait),
    .fill_slot_busy(~u_fill.idle),
    .fill_slot_line(u_fill.line_q),
    .snoop_slot_busy(~u_snoop.idle),
    .snoop_slot_line(u_snoop.line_q),
    .snp_line(snp_line)
);
