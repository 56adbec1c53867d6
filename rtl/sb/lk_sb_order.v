// Store buffer fence epochs, ordered completion and order busy.
module lk_sb_order #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    r1_valid,
    r1_thread,
    r1_fence,
    r1_ordering,
    r1_rob,

    ent_valid,
    ent_thread,
    ent_atomic,
    ent_aq,

    amo_busy,
    amo_result,
    amo_thread,
    amo_aq,
    amo_rob,
    amo_value,
    amo_send,

    dis_probe_busy,
    dis_probe_done,
    epoch,

    ord_valid,
    ord_thread,
    ord_rob,
    ord_data,
    ord_performed_valid,
    ord_performed_thread,
    ord_performed_rob,
    sb_order_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SB_EPOCH_W = 2;
  localparam B = LK_SB_ENTRIES;
  localparam Q = LK_PROBE_QUEUE;

  input wire clk;
  input wire rst_n;

  // RELEASE BEING APPLIED
  input wire r1_valid;
  input wire [LK_TID_W-1:0] r1_thread;
  input wire r1_fence;
  input wire r1_ordering;
  input wire [LK_ROB_W-1:0] r1_rob;

  // ENTRY STATE
  input wire [B-1:0] ent_valid;
  input wire [B-1:0] ent_thread;
  input wire [B-1:0] ent_atomic;
  input wire [B-1:0] ent_aq;

  // ATOMIC UNIT
  input wire amo_busy;
  input wire amo_result;
  input wire [LK_TID_W-1:0] amo_thread;
  input wire amo_aq;
  input wire [LK_ROB_W-1:0] amo_rob;
  input wire [LK_XLEN-1:0] amo_value;
  output wire amo_send;

  input wire [LK_THREADS*Q-1:0] dis_probe_busy;  // thread 0 slots, then thread 1 slots
  input wire [Q-1:0] dis_probe_done;
  output wire [LK_THREADS*SB_EPOCH_W-1:0] epoch;

  // ORDERED COMPLETION
  output reg ord_valid;
  output reg [LK_TID_W-1:0] ord_thread;
  output reg [LK_ROB_W-1:0] ord_rob;
  output reg [LK_XLEN-1:0] ord_data;

  // ORDERING OP PERFORMED
  output reg ord_performed_valid;
  output reg [LK_TID_W-1:0] ord_performed_thread;
  output reg [LK_ROB_W-1:0] ord_performed_rob;

  output reg [LK_THREADS-1:0] sb_order_busy;

  integer i;
  genvar e;

  // FENCE EPOCHS AND PENDING FENCES
  reg [SB_EPOCH_W-1:0] epoch_q[0:LK_THREADS-1];
  reg [LK_THREADS-1:0] fence_pending_q;
  reg [LK_ROB_W-1:0] fence_rob_q[0:LK_THREADS-1];
  wire [LK_THREADS-1:0] fence_send;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        epoch_q[i] <= {SB_EPOCH_W{1'b0}};
        fence_rob_q[i] <= {LK_ROB_W{1'b0}};
      end
      fence_pending_q <= {LK_THREADS{1'b0}};
    end else begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        if (fence_send[i]) fence_pending_q[i] <= 1'b0;
        if (r1_valid && r1_fence && r1_thread == i[LK_TID_W-1:0]) begin
          epoch_q[i] <= epoch_q[i] + 1'b1;
          fence_pending_q[i] <= 1'b1;
          fence_rob_q[i] <= r1_rob;
        end
      end
    end
  end

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_epoch
      assign epoch[e*SB_EPOCH_W+:SB_EPOCH_W] = epoch_q[e];
    end
  endgenerate

  // PERFORMED OPS
  // A fence has performed once its thread has no store buffer entry, and an acquire once its
  // atomic has a result. The op is then reported to the LQ on ord_performed_*, one per cycle, and
  // its completion waits only for the line searches of the thread that are busy in that cycle,
  // events of the cycle included. Later events take their snapshots after the LQ has dropped
  // the op's ordering, so they cannot name a load that the op ordered, and a stream of them
  // cannot hold the completion.
  wire [LK_THREADS-1:0] fence_drained;
  wire [LK_THREADS-1:0] acquire_done;
  wire [LK_THREADS-1:0] performed = fence_drained | acquire_done;
  wire [LK_THREADS-1:0] reported;  // on ord_performed_*, waiting for its searches
  reg report_rr_q;
  wire [LK_THREADS-1:0] to_report = performed & ~reported;
  wire report_thread = (to_report[0] && to_report[1]) ? !report_rr_q : to_report[1];
  wire [LK_THREADS-1:0] report_now = (|to_report) ? (report_thread ? 2'b10 : 2'b01) : 2'b00;
  wire [LK_THREADS-1:0] searched;

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_report
      localparam [LK_TID_W-1:0] THREAD = e;
      wire [B-1:0] in_thread = (e == 0) ? ~ent_thread : ent_thread;
      wire [Q-1:0] busy = dis_probe_busy[e*Q+:Q];
      wire own_acquire = amo_aq && amo_thread == THREAD;
      reg reported_q;
      reg [Q-1:0] wait_q;  // searches the op waits for
      wire [Q-1:0] wait_left = wait_q & ~dis_probe_done;

      assign fence_drained[e] = fence_pending_q[e] && !(|(ent_valid & in_thread));
      assign acquire_done[e] = amo_result && own_acquire;
      assign reported[e] = reported_q;
      assign searched[e] = (reported_q && !(|wait_left)) || (report_now[e] && !(|busy));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reported_q <= 1'b0;
          wait_q <= {Q{1'b0}};
        end else begin
          if (report_now[e]) begin
            reported_q <= 1'b1;
            wait_q <= busy;
          end else begin
            wait_q <= wait_left;
          end
          if (fence_send[e] || (amo_send && own_acquire)) reported_q <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_performed_valid <= 1'b0;
      report_rr_q <= 1'b0;
    end else begin
      ord_performed_valid <= |report_now;
      if (|report_now) report_rr_q <= report_thread;
    end
  end

  always @(posedge clk) begin
    if (|report_now) begin
      ord_performed_thread <= report_thread;
      ord_performed_rob <= fence_drained[report_thread] ? fence_rob_q[report_thread] : amo_rob;
    end
  end

  // ORDERED COMPLETION
  // atomic result first, then fences in turn
  reg ord_rr_q;
  reg ord_ordering_q;
  wire [LK_THREADS-1:0] fence_ready = fence_drained & searched;

  assign amo_send = amo_result && !(amo_aq && !searched[amo_thread]);
  wire fence_thread = (fence_ready[0] && fence_ready[1]) ? !ord_rr_q : fence_ready[1];
  wire fence_go = !amo_send && (|fence_ready);
  assign fence_send = fence_go ? (fence_thread ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid <= 1'b0;
      ord_rr_q <= 1'b0;
      ord_ordering_q <= 1'b0;
    end else begin
      ord_valid <= amo_send || fence_go;
      ord_ordering_q <= amo_send ? amo_aq : fence_go;
      if (fence_go) ord_rr_q <= fence_thread;
    end
  end

  always @(posedge clk) begin
    if (amo_send) begin
      ord_thread <= amo_thread;
      ord_rob <= amo_rob;
      ord_data <= amo_value;
    end else if (fence_go) begin
      ord_thread <= fence_thread;
      ord_rob <= fence_rob_q[fence_thread];
      ord_data <= {LK_XLEN{1'b0}};
    end
  end

  // ORDER BUSY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_order_busy <= {LK_THREADS{1'b0}};
    end else begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        sb_order_busy[i] <= fence_pending_q[i] ||
            (r1_valid && r1_ordering && r1_thread == i[LK_TID_W-1:0]) ||
            (|(ent_valid & ent_atomic & ent_aq & ((i == 0) ? ~ent_thread : ent_thread))) ||
            (amo_busy && amo_aq && amo_thread == i[LK_TID_W-1:0]) ||
            (ord_valid && ord_ordering_q && ord_thread == i[LK_TID_W-1:0]);
      end
    end
  end

endmodule
