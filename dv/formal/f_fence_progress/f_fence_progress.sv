module f_fence_progress #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire r1_valid,
    input wire r1_thread,
    input wire r1_fence,
    input wire r1_ordering,
    input wire [7:0] r1_rob,
    input wire [15:0] ent_valid,
    input wire [15:0] ent_thread,
    input wire [15:0] ent_atomic,
    input wire [15:0] ent_aq,
    input wire amo_busy,
    input wire amo_result,
    input wire amo_thread,
    input wire amo_aq,
    input wire [7:0] amo_rob,
    input wire [63:0] amo_value,
    input wire [15:0] dis_probe_busy,
    input wire [7:0] dis_probe_done
);

  localparam Q = 8;
  localparam REPORT_BOUND = 2;  // cycles from drained to the performed report
  localparam SEND_BOUND = 2;  // cycles from the last search end to ord_valid

  wire amo_send;
  wire [3:0] epoch;
  wire ord_valid;
  wire ord_thread;
  wire [7:0] ord_rob;
  wire [63:0] ord_data;
  wire ord_performed_valid;
  wire ord_performed_thread;
  wire [7:0] ord_performed_rob;
  wire [1:0] sb_order_busy;

  lk_sb_order #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_order (
      .*
  );

  // RESET AT THE START
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // CORE AND STORE BUFFER RULES
  // The core releases nothing of a thread between a fence or atomic and its
  // ordered completion, so no entry of the thread is taken meanwhile. An
  // atomic stays busy with its fields until it is sent, its result is held
  // until then, and the next atomic needs a new pick after a cycle without one.
  reg [1:0] fence_wait_q;
  reg [15:0] valid_prev_q;
  reg [15:0] thread_prev_q;
  reg amo_sent_q;
  reg amo_result_q;
  reg amo_busy_q;
  reg amo_thread_q;
  reg amo_aq_q;
  reg [7:0] amo_rob_q;
  integer t;
  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_wait_q <= 2'b00;
      valid_prev_q <= 16'd0;
      thread_prev_q <= 16'd0;
      amo_sent_q <= 1'b0;
      amo_result_q <= 1'b0;
      amo_busy_q <= 1'b0;
    end else begin
      if (ord_valid) fence_wait_q[ord_thread] <= 1'b0;
      if (r1_valid && r1_fence) fence_wait_q[r1_thread] <= 1'b1;
      valid_prev_q <= ent_valid;
      thread_prev_q <= ent_thread;
      amo_sent_q <= amo_send;
      amo_result_q <= amo_result;
      amo_busy_q <= amo_busy;
    end
    amo_thread_q <= amo_thread;
    amo_aq_q <= amo_aq;
    amo_rob_q <= amo_rob;
  end

  always @(*) begin
    if (rst_n) begin
      if (r1_valid) assume (!fence_wait_q[r1_thread]);
      if (r1_valid) assume (!(amo_busy && amo_thread == r1_thread));
      if (r1_valid) assume (!(ord_valid && ord_thread == r1_thread));
      if (amo_busy) assume (!fence_wait_q[amo_thread]);
      for (e = 0; e < 16; e = e + 1)
      if (ent_valid[e] && fence_wait_q[ent_thread[e]])
        assume (valid_prev_q[e] && thread_prev_q[e] == ent_thread[e]);
      if (amo_result) assume (amo_busy);
      if (amo_sent_q) assume (!amo_busy);
      if (amo_busy_q && !amo_sent_q)
        assume (amo_busy && amo_thread == amo_thread_q && amo_aq == amo_aq_q);
      if (amo_result_q && !amo_sent_q) begin
        assume (amo_result);
        assume (amo_thread == amo_thread_q && amo_aq == amo_aq_q && amo_rob == amo_rob_q);
      end
    end
  end

  // SEARCHES THE FENCE WAITS FOR
  // The slots busy in the cycle of the report, taken from the ports: the
  // report shows on ord_performed_* one cycle later.
  reg [2*Q-1:0] busy_prev_q;
  reg [Q-1:0] left_q[0:1];
  reg [Q-1:0] left[0:1];
  reg [1:0] reported_q;

  always @(*) begin
    for (t = 0; t < 2; t = t + 1) begin
      left[t] = left_q[t] & ~dis_probe_done;
      if (ord_performed_valid && ord_performed_thread == t && fence_wait_q[t])
        left[t] = busy_prev_q[t*Q+:Q] & ~dis_probe_done;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_prev_q <= {2 * Q{1'b0}};
      left_q[0] <= {Q{1'b0}};
      left_q[1] <= {Q{1'b0}};
      reported_q <= 2'b00;
    end else begin
      busy_prev_q <= dis_probe_busy;
      for (t = 0; t < 2; t = t + 1) begin
        left_q[t] <= (ord_valid && ord_thread == t) ? {Q{1'b0}} : left[t];
        if (ord_performed_valid && ord_performed_thread == t && fence_wait_q[t]) reported_q[t] <= 1'b1;
        if (ord_valid && ord_thread == t) reported_q[t] <= 1'b0;
      end
    end
  end

  // WAITS
  // Cycles since the fence's thread drained without a report, and since the
  // reported fence's last search ended without a completion.
  reg [3:0] drained_wait_q[0:1];
  reg [3:0] send_wait_q[0:1];
  reg [1:0] drained;

  always @(*) begin
    for (t = 0; t < 2; t = t + 1)
    drained[t] = fence_wait_q[t] && u_order.fence_pending_q[t] &&
        !(|(ent_valid & (t == 0 ? ~ent_thread : ent_thread)));
  end

  always @(posedge clk) begin
    for (t = 0; t < 2; t = t + 1) begin
      if (!rst_n || !drained[t] || reported_q[t] || (ord_performed_valid && ord_performed_thread == t))
        drained_wait_q[t] <= 4'd0;
      else if (drained_wait_q[t] != 4'd15) drained_wait_q[t] <= drained_wait_q[t] + 4'd1;

      if (!rst_n || !reported_q[t] || left[t] != {Q{1'b0}} || (ord_valid && ord_thread == t))
        send_wait_q[t] <= 4'd0;
      else if (send_wait_q[t] != 4'd15) send_wait_q[t] <= send_wait_q[t] + 4'd1;
    end
  end

  // INDUCTION HELPERS
  // The tracking above agrees with the unit's own report and wait state.
  always @(*) begin
    if (rst_n) begin
      if (u_order.g_report[0].reported_q)
        assert (fence_wait_q[0] || (amo_busy && amo_aq && !amo_thread) || (ord_valid && !ord_thread));
      if (u_order.g_report[1].reported_q)
        assert (fence_wait_q[1] || (amo_busy && amo_aq && amo_thread) || (ord_valid && ord_thread));
      if (fence_wait_q[0]) begin
        if (u_order.g_report[0].reported_q)
          assert (reported_q[0] || (ord_performed_valid && !ord_performed_thread));
        if (reported_q[0] && !(ord_valid && !ord_thread)) assert (u_order.g_report[0].reported_q);
        if (reported_q[0] || (ord_performed_valid && !ord_performed_thread))
          assert (u_order.g_report[0].wait_q ==
                  ((ord_performed_valid && !ord_performed_thread) ? busy_prev_q[0+:Q] : left_q[0]));
      end
      if (fence_wait_q[1]) begin
        if (u_order.g_report[1].reported_q)
          assert (reported_q[1] || (ord_performed_valid && ord_performed_thread));
        if (reported_q[1] && !(ord_valid && ord_thread)) assert (u_order.g_report[1].reported_q);
        if (reported_q[1] || (ord_performed_valid && ord_performed_thread))
          assert (u_order.g_report[1].wait_q ==
                  ((ord_performed_valid && ord_performed_thread) ? busy_prev_q[Q+:Q] : left_q[1]));
      end
      for (t = 0; t < 2; t = t + 1) begin
        if ((reported_q[t] || drained_wait_q[t] != 4'd0) && !(ord_valid && ord_thread == t))
          assert (drained[t] || !fence_wait_q[t]);
        if (send_wait_q[t] != 4'd0) assert (reported_q[t] && fence_wait_q[t]);
        if (reported_q[t]) assert (fence_wait_q[t]);
        if (u_order.fence_pending_q[t]) assert (fence_wait_q[t]);
        if (fence_wait_q[t] && !(ord_valid && ord_thread == t)) assert (u_order.fence_pending_q[t]);
        if (left_q[t] != {Q{1'b0}}) assert (reported_q[t]);
      end
    end
  end

  // PROGRESS
  always @(*) begin
    if (rst_n) begin
      for (t = 0; t < 2; t = t + 1) begin
        assert (drained_wait_q[t] <= REPORT_BOUND);
        assert (send_wait_q[t] <= SEND_BOUND);
      end
    end
  end

endmodule
