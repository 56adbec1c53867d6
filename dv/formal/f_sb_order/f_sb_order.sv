module f_sb_order #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire sq_rel_valid,
    input wire sq_rel_thread,
    input wire [2:0] sq_rel_kind,
    input wire [3:0] sq_rel_amo_op,
    input wire sq_rel_aq,
    input wire [7:0] sq_rel_rob,
    input wire [1:0] sq_rel_size,
    input wire [36:0] sq_rel_word0,
    input wire [7:0] sq_rel_mask0,
    input wire [36:0] sq_rel_word1,
    input wire [7:0] sq_rel_mask1,
    input wire [63:0] sq_rel_data,
    input wire dc_sb_lock_ready,
    input wire dc_sb_lock_rsp_valid,
    input wire [3:0] dc_sb_lock_rsp_entry,
    input wire [1:0] dc_sb_lock_rsp_status,
    input wire [511:0] dc_sb_lock_rsp_data,
    input wire dc_sb_wr_ready,
    input wire dc_sb_wr_done_valid,
    input wire [3:0] dc_sb_wr_done_entry,
    input wire [1:0] dc_sb_own_ready,
    input wire dc_sb_own_done_valid,
    input wire [33:0] dc_sb_own_done_line,
    input wire [7:0] dc_sb_bank_busy,
    input wire [1:0] dc_sb_hold_snoop,
    input wire dc_sb_lev_valid,
    input wire [33:0] dc_sb_lev_line,
    input wire dc_sb_lev_inv,
    input wire dis_sb_ready,
    input wire [15:0] dis_probe_busy,
    input wire [7:0] dis_probe_done
);

  `include "lk_defs.vh"

  localparam B = LK_SB_ENTRIES;

  wire [1:0] sq_rel_ready;
  wire [1:0] sq_rel_pair_ready;
  wire sb_dc_lock_valid;
  wire [3:0] sb_dc_lock_entry;
  wire sb_dc_lock_thread;
  wire sb_dc_lock_sc;
  wire [33:0] sb_dc_lock_line;
  wire [7:0] sb_dc_lock_rd_banks;
  wire sb_dc_wr_valid;
  wire [3:0] sb_dc_wr_entry;
  wire sb_dc_wr_thread;
  wire [33:0] sb_dc_wr_line;
  wire [7:0] sb_dc_wr_banks;
  wire [63:0] sb_dc_wr_mask;
  wire [511:0] sb_dc_wr_data;
  wire sb_own_valid;
  wire sb_own_thread;
  wire [33:0] sb_own_line;
  wire [1:0] sb_dc_hold_valid;
  wire [67:0] sb_dc_hold_line;
  wire sb_lev_valid;
  wire sb_lev_thread;
  wire [33:0] sb_lev_line;
  wire sb_drain_valid;
  wire sb_drain_thread;
  wire [7:0] sb_drain_rob;
  wire [15:0] sb_fwd_valid;
  wire [15:0] sb_fwd_thread;
  wire [543:0] sb_fwd_line;
  wire [1023:0] sb_fwd_mask;
  wire [8191:0] sb_fwd_data;
  wire [15:0] sb_fwd_atomic;
  wire [127:0] sb_fwd_rob;
  wire [255:0] sb_fwd_younger;
  wire ord_valid;
  wire ord_thread;
  wire [7:0] ord_rob;
  wire [63:0] ord_data;
  wire ord_performed_valid;
  wire ord_performed_thread;
  wire [7:0] ord_performed_rob;
  wire [1:0] sb_order_busy;

  lk_sb #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_sb (
      .*
  );

  // RESET AT THE START
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // REQUESTS IN FLIGHT AT THE L1
  reg [B-1:0] lock_out_q;  // lock taken, not yet answered
  reg [B-1:0] write_out_q;  // write taken, not yet done
  reg [B-1:0] write_new_q;  // write taken in the last cycle
  reg [1:0] fence_wait_q;  // fence released, not yet completed
  reg [1:0] atomic_wait_q;  // atomic released, not yet completed
  wire lock_take = sb_dc_lock_valid && dc_sb_lock_ready;
  wire write_take = sb_dc_wr_valid && dc_sb_wr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_out_q <= {B{1'b0}};
      write_out_q <= {B{1'b0}};
      write_new_q <= {B{1'b0}};
      fence_wait_q <= 2'b00;
      atomic_wait_q <= 2'b00;
    end else begin
      if (dc_sb_lock_rsp_valid) lock_out_q[dc_sb_lock_rsp_entry] <= 1'b0;
      if (lock_take) lock_out_q[sb_dc_lock_entry] <= 1'b1;
      if (dc_sb_wr_done_valid) write_out_q[dc_sb_wr_done_entry] <= 1'b0;
      if (write_take) write_out_q[sb_dc_wr_entry] <= 1'b1;
      write_new_q <= {B{1'b0}};
      if (write_take) write_new_q[sb_dc_wr_entry] <= 1'b1;
      if (ord_valid) begin
        fence_wait_q[ord_thread]  <= 1'b0;
        atomic_wait_q[ord_thread] <= 1'b0;
      end
      if (sq_rel_valid && sq_rel_kind == LK_KIND_FENCE) fence_wait_q[sq_rel_thread] <= 1'b1;
      if (sq_rel_valid && sq_rel_kind != LK_KIND_STORE && sq_rel_kind != LK_KIND_FENCE)
        atomic_wait_q[sq_rel_thread] <= 1'b1;
    end
  end

  // SQ AND L1 RULES
  // The SQ offers a thread only under its ready, a store with bytes in its
  // first half, and a store across two lines only under the pair ready. Nothing of a thread follows an atomic before
  // its ordered completion. Stores may follow a fence before its completion,
  // as if the core committed past it, but no fence or atomic may, which
  // leaves the two live epochs that the epoch field covers. The L1 answers
  // each lock it took once, and reports each write it took done once, at the
  // earliest a cycle later.
  wire two_lines = sq_rel_mask1 != 8'd0 && sq_rel_word1[36:3] != sq_rel_word0[36:3];

  always @(*) begin
    if (rst_n) begin
      if (sq_rel_valid) begin
        assume (sq_rel_ready[sq_rel_thread]);
        assume (!two_lines || sq_rel_pair_ready[sq_rel_thread]);
        assume (sq_rel_kind != LK_KIND_LOAD && sq_rel_kind <= LK_KIND_AMO);
        if (sq_rel_kind == LK_KIND_STORE) assume (sq_rel_mask0 != 8'd0);
        assume (!atomic_wait_q[sq_rel_thread]);
        if (sq_rel_kind != LK_KIND_STORE) assume (!fence_wait_q[sq_rel_thread]);
      end
      if (dc_sb_lock_rsp_valid) begin
        assume (lock_out_q[dc_sb_lock_rsp_entry]);
        assume (dc_sb_lock_rsp_status != 2'd3);
      end
      if (dc_sb_wr_done_valid) begin
        assume (write_out_q[dc_sb_wr_done_entry]);
        assume (!write_new_q[dc_sb_wr_done_entry]);
      end
    end
  end

  // ENTRY ORDER
  // Kept from the valid bits alone: an entry taken in a cycle is younger than
  // every entry that was valid before it. The rows forget an entry taken again
  // only from the next cycle, so the check below skips it in its first cycle.
  reg [B-1:0] valid_prev_q;
  reg [B-1:0] taken_after_q[0:B-1];  // bit f of row e: entry e was taken after entry f
  wire [B-1:0] rising = u_sb.ent_valid & ~valid_prev_q;
  integer e;
  integer f;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_prev_q <= {B{1'b0}};
      for (e = 0; e < B; e = e + 1) taken_after_q[e] <= {B{1'b0}};
    end else begin
      valid_prev_q <= u_sb.ent_valid;
      for (e = 0; e < B; e = e + 1)
      taken_after_q[e] <= rising[e] ? valid_prev_q : (taken_after_q[e] & ~rising);
    end
  end

  // WRITES IN ORDER AND APART
  always @(*) begin
    if (rst_n) begin
      for (e = 0; e < B; e = e + 1) begin
        for (f = 0; f < B; f = f + 1) begin
          if (f != e) begin
            assert (!(write_out_q[e] && write_out_q[f] &&
                      u_sb.ent_thread[e] == u_sb.ent_thread[f] &&
                      u_sb.ent_line[e*LK_LINE_W+:LK_LINE_W] == u_sb.ent_line[f*LK_LINE_W+:LK_LINE_W]));
            if (dc_sb_wr_done_valid && dc_sb_wr_done_entry == e)
              assert (!(u_sb.ent_valid[f] && taken_after_q[e][f] && !rising[f] &&
                        u_sb.ent_thread[f] == u_sb.ent_thread[e] &&
                        u_sb.ent_epoch[f*2+:2] != u_sb.ent_epoch[e*2+:2]));
          end
        end
      end
    end
  end

endmodule
