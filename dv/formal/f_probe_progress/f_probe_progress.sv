module f_probe_progress #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire dc_sb_lev_valid,
    input wire [33:0] dc_sb_lev_line,
    input wire dc_sb_lev_inv,
    input wire dc_sbw_valid,
    input wire dc_sbw_thread,
    input wire [33:0] dc_sbw_line,
    input wire sb_dc_wr_valid,
    input wire dc_sb_wr_ready,
    input wire [7:0] sb_dc_wr_banks,
    input wire sb_lev_valid,
    input wire sb_lev_thread,
    input wire [33:0] sb_lev_line,
    input wire probe_hit,
    input wire [7:0] line_done,
    input wire [1:0] agu_flt_valid_s3,
    input wire [1:0] agu_flt_thread_s3,
    input wire [67:0] agu_flt_line_s3
);

  localparam Q = 8;
  localparam BOUND = 8;  // probes within eight cycles of the event cycle

  wire dis_lev_ready;
  wire dis_sb_ready;
  wire [Q-1:0] lsnap_valid;
  wire [Q-1:0] lsnap_thread;
  wire probe_valid;
  wire probe_thread;
  wire [1:0] probe_idx;
  wire lcam_valid;
  wire [Q-1:0] lcam_hot;
  wire [33:0] lcam_line;
  wire search_thread;
  wire result_valid;
  wire [2:0] result_slot;
  wire result_thread;
  wire [1:0] dis_probe_replay_s3;
  wire [5:0] dis_probe_slot_s3;
  wire [2*Q-1:0] dis_probe_busy;
  wire [Q-1:0] dis_probe_done;

  lk_dis_queue #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_queue (
      .*
  );

  // RESET AT THE START
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // WAIT PER SLOT
  // Counts the cycles from the event cycle while the entry waits for its
  // probe. An entry probed at count 8 took eight cycles.
  reg [3:0] wait_q[0:Q-1];
  integer slot;
  integer other;
  integer third;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < Q; slot = slot + 1) wait_q[slot] <= 4'd0;
    end else begin
      for (slot = 0; slot < Q; slot = slot + 1) begin
        if (u_queue.write_hot[slot]) wait_q[slot] <= 4'd1;
        else if (u_queue.valid_q[slot] && u_queue.waiting_q[slot] && wait_q[slot] != 4'd15)
          wait_q[slot] <= wait_q[slot] + 4'd1;
      end
    end
  end

  // INDUCTION HELPERS
  // The waiting entries are ordered by age, and an entry's wait plus the
  // waiting entries older than it never passes the bound.
  reg [3:0] ahead[0:Q-1];
  wire [Q-1:0] pending = u_queue.valid_q & u_queue.waiting_q;

  always @(*) begin
    for (slot = 0; slot < Q; slot = slot + 1) begin
      ahead[slot] = 4'd0;
      for (other = 0; other < Q; other = other + 1)
      if (pending[other] && u_queue.older_q[other*Q+slot]) ahead[slot] = ahead[slot] + 4'd1;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      for (slot = 0; slot < Q; slot = slot + 1) begin
        if (pending[slot]) begin
          assert (wait_q[slot] >= 4'd1);
          assert (wait_q[slot] + ahead[slot] <= BOUND);
          assert (!u_queue.older_q[slot*Q+slot]);
        end
        for (other = 0; other < Q; other = other + 1) begin
          if (other != slot && pending[slot] && pending[other]) begin
            assert (u_queue.older_q[slot*Q+other] != u_queue.older_q[other*Q+slot]);
            if (u_queue.older_q[other*Q+slot]) assert (wait_q[other] >= wait_q[slot]);
            for (third = 0; third < Q; third = third + 1)
            if (pending[third] && u_queue.older_q[other*Q+slot] && u_queue.older_q[third*Q+other])
              assert (u_queue.older_q[third*Q+slot]);
          end
        end
      end
    end
  end

  // PROBED WITHIN THE BOUND
  always @(*) begin
    if (started && rst_n)
      for (slot = 0; slot < Q; slot = slot + 1)
      if (pending[slot]) assert (wait_q[slot] <= BOUND);
  end

endmodule
