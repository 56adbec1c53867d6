module f_replay_progress #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] thr_active,
    input wire [1:0] ins_valid_s4,
    input wire [1:0] ins_thread_s4,
    input wire [15:0] ins_rob_s4,
    input wire [5:0] ins_lq_s4,
    input wire [1:0] ins_epoch_s4,
    input wire [5:0] ins_reason_s4,
    input wire [15:0] ins_event_s4,
    input wire [95:0] ins_va_s4,
    input wire [3:0] ins_size_s4,
    input wire [1:0] ins_signed_s4,
    input wire [1:0] ins_split_s4,
    input wire [1:0] tlb_walk_done,
    input wire [1:0] dc_mshr_free,
    input wire [7:0] dc_mshr_count,
    input wire sq_wake_std_valid,
    input wire sq_wake_std_thread,
    input wire [7:0] sq_wake_std_rob,
    input wire sq_wake_drain_valid,
    input wire sq_wake_drain_thread,
    input wire [7:0] sq_wake_drain_rob,
    input wire [7:0] dis_probe_done,
    input wire [LQ_ENTRIES-1:0] lq_epoch,
    input wire [1:0] agu_rei_ready,
    input wire flush_valid,
    input wire flush_thread,
    input wire [7:0] flush_rob,
    input wire dis_viol_valid,
    input wire dis_viol_thread,
    input wire [7:0] dis_viol_rob,
    input wire [47:0] dis_viol_pc,
    input wire [1:0] ins_watch,  // this insert is the watched load
    input wire [15:0] rob_head  // oldest ROB id in flight, per thread
);

  `include "lk_defs.vh"

  localparam N = LK_RPL_ENTRIES;

  wire [1:0] rpl_park_valid;
  wire [5:0] rpl_park_lq;
  wire [1:0] rpl_park_epoch;
  wire [5:0] rpl_park_reason;
  wire [15:0] rpl_park_event;
  wire [1:0] rpl_rei_valid;
  wire [1:0] rpl_rei_thread;
  wire [15:0] rpl_rei_rob;
  wire [5:0] rpl_rei_lq;
  wire [1:0] rpl_rei_epoch;
  wire [95:0] rpl_rei_va;
  wire [3:0] rpl_rei_size;
  wire [1:0] rpl_rei_signed;
  wire [1:0] rpl_rei_split;
  wire [9:0] rpl_credit;
  wire [1:0] kill_valid;
  wire [15:0] kill_rob;
  wire viol_valid;
  wire viol_thread;
  wire [7:0] viol_rob;
  wire [47:0] viol_pc;

  lk_rpl #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_rpl (
      .*
  );

  // RESET AT THE START
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // LOADS IN THE QUEUE
  // Kept from the ports: a load enters when its pipe presents it and it does
  // not park, and leaves when a pipe takes it from a re-issue register.
  reg [N-1:0] held_q;
  reg [N-1:0] held_thread_q;
  reg [8*N-1:0] held_rob_q;
  reg [N-1:0] held_next;
  reg [N-1:0] held_thread_next;
  reg [8*N-1:0] held_rob_next;
  reg [1:0] enters;
  reg [1:0] leaves;
  reg [4:0] count;
  reg [N-1:0] slot_hot;
  integer e;
  integer pipe;

  always @(*) begin
    enters = ins_valid_s4 & ~rpl_park_valid;
    leaves = rpl_rei_valid & agu_rei_ready;
    count = 5'd0;
    for (e = 0; e < N; e = e + 1) count = count + held_q[e];

    held_next = held_q;
    held_thread_next = held_thread_q;
    held_rob_next = held_rob_q;
    for (pipe = 0; pipe < 2; pipe = pipe + 1)
    for (e = 0; e < N; e = e + 1)
    if (leaves[pipe] && held_q[e] && held_thread_q[e] == rpl_rei_thread[pipe] &&
        held_rob_q[e*8+:8] == rpl_rei_rob[pipe*8+:8])
      held_next[e] = 1'b0;
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin
      slot_hot = ~held_next & (held_next + 1'b1);
      if (!enters[pipe]) slot_hot = {N{1'b0}};
      held_next = held_next | slot_hot;
      for (e = 0; e < N; e = e + 1)
      if (slot_hot[e]) begin
        held_thread_next[e] = ins_thread_s4[pipe];
        held_rob_next[e*8+:8] = ins_rob_s4[pipe*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_q <= {N{1'b0}};
      held_thread_q <= {N{1'b0}};
      held_rob_q <= {8 * N{1'b0}};
    end else begin
      held_q <= held_next;
      held_thread_q <= held_thread_next;
      held_rob_q <= held_rob_next;
    end
  end

  // WATCHED LOAD
  // A load inserted for a bank conflict is woken at its insert. From then on
  // count the cycles, and the loads of its thread already held that are older.
  reg watching_q;
  reg watch_thread_q;
  reg [7:0] watch_rob_q;
  reg [4:0] ahead_q;
  reg [5:0] wait_q;
  reg [4:0] ahead;
  reg [7:0] distance;
  reg watch_leaves;
  reg [1:0] watch_pick;

  always @(*) begin
    watch_pick = ins_watch & enters;
    ahead = 5'd0;
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin
      if (watch_pick[pipe]) begin
        for (e = 0; e < N; e = e + 1)
        if (held_q[e] && held_thread_q[e] == ins_thread_s4[pipe]) begin
          distance = ins_rob_s4[pipe*8+:8] - held_rob_q[e*8+:8];
          if (distance != 8'd0 && !distance[7]) ahead = ahead + 5'd1;
        end
        if (enters[1-pipe] && ins_thread_s4[1-pipe] == ins_thread_s4[pipe]) begin
          distance = ins_rob_s4[pipe*8+:8] - ins_rob_s4[(1-pipe)*8+:8];
          if (distance != 8'd0 && !distance[7]) ahead = ahead + 5'd1;
        end
      end
    end
    watch_leaves = 1'b0;
    for (pipe = 0; pipe < 2; pipe = pipe + 1)
    if (watching_q && leaves[pipe] && rpl_rei_thread[pipe] == watch_thread_q &&
        rpl_rei_rob[pipe*8+:8] == watch_rob_q)
      watch_leaves = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n || watch_leaves) begin
      watching_q <= 1'b0;
      wait_q <= 6'd0;
    end else if (!watching_q && watch_pick != 2'b00) begin
      watching_q <= 1'b1;
      watch_thread_q <= watch_pick[1] ? ins_thread_s4[1] : ins_thread_s4[0];
      watch_rob_q <= watch_pick[1] ? ins_rob_s4[15:8] : ins_rob_s4[7:0];
      ahead_q <= ahead;
      wait_q <= 6'd1;
    end else if (watching_q) begin
      wait_q <= wait_q + 6'd1;
    end
  end

  // CONDITIONS
  // The pipes take every re-issue register, nothing is flushed, no LQ entry
  // changes its epoch, and every insert finds an entry as the credits promise.
  // The loads of a thread in the queue have distinct ROB ids within one ROB
  // window of 128 from some oldest id, and no load of the watched thread older than it is inserted while
  // it waits.
  reg [7:0] gap;
  reg [7:0] own_gap;
  reg [LQ_ENTRIES-1:0] lq_epoch_q;

  always @(posedge clk) lq_epoch_q <= lq_epoch;

  always @(*) begin
    if (rst_n) begin
      assume (agu_rei_ready == 2'b11);
      assume (!flush_valid && !dis_viol_valid);
      assume (lq_epoch == lq_epoch_q);
      assume (count + ins_valid_s4[0] + ins_valid_s4[1] <= N);
      assume (ins_watch != 2'b11);
      if (watching_q) assume (ins_watch == 2'b00);
      for (e = 0; e < N; e = e + 1) begin
        gap = held_rob_q[e*8+:8] - rob_head[held_thread_q[e]*8+:8];
        if (held_q[e]) assume (!gap[7]);
      end
      for (pipe = 0; pipe < 2; pipe = pipe + 1) begin
        gap = ins_rob_s4[pipe*8+:8] - rob_head[ins_thread_s4[pipe]*8+:8];
        if (ins_valid_s4[pipe]) assume (!gap[7]);
        if (ins_watch[pipe]) assume (ins_reason_s4[pipe*3+:3] == LK_RPL_BANK);
        if (ins_valid_s4[pipe]) begin
          assume (ins_epoch_s4[pipe] == lq_epoch[ins_lq_s4[pipe*3+:3]]);
          for (e = 0; e < N; e = e + 1)
          if (held_q[e] && held_thread_q[e] == ins_thread_s4[pipe])
            assume (ins_rob_s4[pipe*8+:8] != held_rob_q[e*8+:8]);
          if (watching_q && ins_thread_s4[pipe] == watch_thread_q) begin
            own_gap = ins_rob_s4[pipe*8+:8] - watch_rob_q;
            assume (own_gap != 8'd0 && !own_gap[7]);
          end
        end
      end
      if (ins_valid_s4 == 2'b11 && ins_thread_s4[0] == ins_thread_s4[1])
        assume (ins_rob_s4[7:0] != ins_rob_s4[15:8]);
    end
  end

  // RE-ISSUED WITHIN THE BOUND
  // A woken load waits for at most the older loads of its thread, one a cycle,
  // and then a cycle in its register.
  always @(*) begin
    if (rst_n && watching_q) assert (wait_q <= ahead_q + 6'd2);
  end

endmodule
