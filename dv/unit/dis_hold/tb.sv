module tb;
  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam Q = LK_PROBE_QUEUE;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam HIW = LK_FLT_HASHES * LK_FLT_IDX_W;
  localparam LW = LK_LINE_W;
  localparam [LW-1:0] LINE_X = 34'h0_2008_0000;
  localparam [LW-1:0] LINE_Y = 34'h0_2008_0001;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic dc_sb_lev_valid;
  logic [LW-1:0] dc_sb_lev_line;
  logic dc_sb_lev_inv;
  logic dc_sbw_valid;
  logic dc_sbw_thread;
  logic [LW-1:0] dc_sbw_line;
  logic sb_dc_wr_valid;
  logic dc_sb_wr_ready;
  logic [LK_BANKS-1:0] sb_dc_wr_banks;
  logic sb_lev_valid;
  logic sb_lev_thread;
  logic [LW-1:0] sb_lev_line;
  wire dis_lev_ready;
  wire dis_sb_ready;
  wire [Q-1:0] lsnap_valid;
  wire [Q-1:0] lsnap_thread;
  wire probe_valid;
  wire probe_thread;
  wire [HIW-1:0] probe_idx;
  logic probe_hit;
  wire lcam_valid;
  wire [Q-1:0] lcam_hot;
  wire [LW-1:0] lcam_line;
  wire search_thread;
  wire result_valid;
  wire [SLOT_W-1:0] result_slot;
  wire result_thread;
  logic [Q-1:0] line_done;
  logic [1:0] agu_flt_valid_s3;
  logic [1:0] agu_flt_thread_s3;
  logic [2*LW-1:0] agu_flt_line_s3;
  wire [1:0] dis_probe_replay_s3;
  wire [2*SLOT_W-1:0] dis_probe_slot_s3;
  wire [2*Q-1:0] dis_probe_busy;
  wire [Q-1:0] dis_probe_done;

  lk_dis_queue #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dc_sb_lev_valid    (dc_sb_lev_valid),
      .dc_sb_lev_line     (dc_sb_lev_line),
      .dc_sb_lev_inv      (dc_sb_lev_inv),
      .dc_sbw_valid       (dc_sbw_valid),
      .dc_sbw_thread      (dc_sbw_thread),
      .dc_sbw_line        (dc_sbw_line),
      .sb_dc_wr_valid     (sb_dc_wr_valid),
      .dc_sb_wr_ready     (dc_sb_wr_ready),
      .sb_dc_wr_banks     (sb_dc_wr_banks),
      .sb_lev_valid       (sb_lev_valid),
      .sb_lev_thread      (sb_lev_thread),
      .sb_lev_line        (sb_lev_line),
      .dis_lev_ready      (dis_lev_ready),
      .dis_sb_ready       (dis_sb_ready),
      .lsnap_valid        (lsnap_valid),
      .lsnap_thread       (lsnap_thread),
      .probe_valid        (probe_valid),
      .probe_thread       (probe_thread),
      .probe_idx          (probe_idx),
      .probe_hit          (probe_hit),
      .lcam_valid         (lcam_valid),
      .lcam_hot           (lcam_hot),
      .lcam_line          (lcam_line),
      .search_thread      (search_thread),
      .result_valid       (result_valid),
      .result_slot        (result_slot),
      .result_thread      (result_thread),
      .line_done          (line_done),
      .agu_flt_valid_s3   (agu_flt_valid_s3),
      .agu_flt_thread_s3  (agu_flt_thread_s3),
      .agu_flt_line_s3    (agu_flt_line_s3),
      .dis_probe_replay_s3(dis_probe_replay_s3),
      .dis_probe_slot_s3  (dis_probe_slot_s3),
      .dis_probe_busy     (dis_probe_busy),
      .dis_probe_done     (dis_probe_done)
  );

  int cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic idle_inputs();
    dc_sb_lev_valid = 1'b0;
    dc_sb_lev_line = '0;
    dc_sb_lev_inv = 1'b0;
    dc_sbw_valid = 1'b0;
    dc_sbw_thread = 1'b0;
    dc_sbw_line = '0;
    sb_dc_wr_valid = 1'b0;
    dc_sb_wr_ready = 1'b1;
    sb_dc_wr_banks = '0;
    sb_lev_valid = 1'b0;
    sb_lev_thread = 1'b0;
    sb_lev_line = '0;
    line_done = '0;
  endtask

  // Thread 0 and thread 1 loads on LINE_X in stage 3 in every cycle, thread 1
  // writes, so only pipe 0 (thread 0) may replay.
  task automatic loads_on();
    agu_flt_valid_s3  = 2'b11;
    agu_flt_thread_s3 = 2'b10;
    agu_flt_line_s3   = {LINE_X, LINE_X};
  endtask

  task automatic check(input string what, input bit seen, input bit expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("ERROR: cycle %0d: %s is %b, expected %b", cycle, what, seen, expected);
    end
  endtask

  // One store buffer write of thread 1 into LINE_X. The event comes in cycle
  // 0 of the case, the store buffer reports the whole write in cycle
  // lev_at, and the search ends in search_at (the filter miss ends it in
  // cycle 2). wrong_lev_at gives an sb_lev that must not end the entry.
  task automatic run_case(input string name, input bit filter_hit, input int lev_at,
                          input int search_at, input int wrong_lev_at, input bit wrong_thread);
    int end_at;
    int slot;
    slot   = -1;
    end_at = (lev_at > search_at) ? lev_at : search_at;
    $display("case %s: event 0, sb_lev %0d, search end %0d, entry end %0d", name, lev_at,
             search_at, end_at);
    for (int step = -3; step <= end_at + 4; step++) begin
      @(negedge clk);
      idle_inputs();
      loads_on();
      probe_hit = filter_hit;
      if (step == -3) begin
        sb_dc_wr_valid = 1'b1;
        sb_dc_wr_banks = 8'h0f;
      end
      if (step == 0) begin
        dc_sbw_valid  = 1'b1;
        dc_sbw_thread = 1'b1;
        dc_sbw_line   = LINE_X;
      end
      if (step == lev_at) begin
        sb_lev_valid  = 1'b1;
        sb_lev_thread = 1'b1;
        sb_lev_line   = LINE_X;
      end
      if (step == wrong_lev_at) begin
        sb_lev_valid  = 1'b1;
        sb_lev_thread = wrong_thread ? 1'b0 : 1'b1;
        sb_lev_line   = wrong_thread ? LINE_X : LINE_Y;
      end
      if (filter_hit && step == search_at && slot >= 0) line_done[slot] = 1'b1;
      #1;
      if (step == 0) begin
        for (int s = Q - 1; s >= 0; s--) if (lsnap_valid[s]) slot = s;
        check("snapshot taken", slot >= 0, 1'b1);
        check("snapshot thread", lsnap_thread[slot], 1'b0);
      end
      check($sformatf("step %0d replay of thread 0", step), dis_probe_replay_s3[0],
            step > 0 && step <= end_at);
      check($sformatf("step %0d replay of the writing thread", step), dis_probe_replay_s3[1], 1'b0);
      check($sformatf("step %0d pending of thread 0", step), |dis_probe_busy[Q-1:0],
            step >= 0 && step <= end_at);
      if (slot >= 0) begin
        check($sformatf("step %0d done", step), dis_probe_done[slot], step == end_at + 1);
        if (dis_probe_replay_s3[0])
          check($sformatf("step %0d replay slot", step),
                dis_probe_slot_s3[SLOT_W-1:0] == slot[SLOT_W-1:0], 1'b1);
      end
    end
  endtask

  initial begin
    idle_inputs();
    agu_flt_valid_s3 = 2'b00;
    agu_flt_thread_s3 = 2'b00;
    agu_flt_line_s3 = '0;
    probe_hit = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (3) @(posedge clk);

    run_case("miss, long write", 1'b0, 9, 2, -100, 1'b0);
    run_case("miss, single bank", 1'b0, 2, 2, -100, 1'b0);
    run_case("hit, write ends first", 1'b1, 4, 11, -100, 1'b0);
    run_case("miss, other line reported", 1'b0, 8, 2, 5, 1'b0);
    run_case("miss, other thread reported", 1'b0, 7, 2, 4, 1'b1);

    repeat (5) @(posedge clk);
    $display("dis_hold: %0d checks", checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000;
    $display("FATAL: watchdog");
    $finish;
  end
endmodule
