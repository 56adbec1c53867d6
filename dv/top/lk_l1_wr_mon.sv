// Store buffer writes into the L1, reported to the reference model in the order they complete.
module lk_l1_wr_mon (
    clk,
    rst_n,
    sb_dc_wr_valid,
    dc_sb_wr_ready,
    sb_dc_wr_entry,
    sb_dc_wr_thread,
    sb_dc_wr_line,
    sb_dc_wr_mask,
    sb_dc_wr_data,
    dc_sb_wr_done_valid,
    dc_sb_wr_done_entry,
    sb_fwd_valid,
    sb_fwd_rob
);
  `include "lk_defs.vh"

  localparam B = LK_SB_ENTRIES;
  localparam BW = LK_SB_IDX_W;
  localparam LW = LK_LINE_W;

  input wire clk;
  input wire rst_n;
  input wire sb_dc_wr_valid;
  input wire dc_sb_wr_ready;
  input wire [BW-1:0] sb_dc_wr_entry;
  input wire [LK_TID_W-1:0] sb_dc_wr_thread;
  input wire [LW-1:0] sb_dc_wr_line;
  input wire [LK_LINE_BYTES-1:0] sb_dc_wr_mask;
  input wire [8*LK_LINE_BYTES-1:0] sb_dc_wr_data;
  input wire dc_sb_wr_done_valid;
  input wire [BW-1:0] dc_sb_wr_done_entry;
  input wire [B-1:0] sb_fwd_valid;
  input wire [B*LK_ROB_W-1:0] sb_fwd_rob;

  // WRITES TAKEN BY THE L1
  logic                       taken       [B];
  logic [       LK_TID_W-1:0] taken_thread[B];
  logic [             LW-1:0] taken_line  [B];
  logic [  LK_LINE_BYTES-1:0] taken_mask  [B];
  logic [8*LK_LINE_BYTES-1:0] taken_data  [B];
  int                         e;

  // The write is reported at dc_sb_wr_done, from whose next cycle every load
  // reads the new bytes. The entry still holds its ROB id in that cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < B; k++) taken[k] <= 1'b0;
    end else begin
      if (dc_sb_wr_done_valid) begin
        e = dc_sb_wr_done_entry;
        if (!taken[e]) $error("L1 write done for store buffer entry %0d, which sent no write", e);
        else if (!sb_fwd_valid[e]) $error("L1 write done for free store buffer entry %0d", e);
        else if (lk_tb_pkg::lk_rvwmo::inst != null) begin
          lk_tb_pkg::lk_rvwmo::inst.l1_write_rob(taken_thread[e], sb_fwd_rob[e*LK_ROB_W+:LK_ROB_W]);
          lk_tb_pkg::lk_rvwmo::inst.l1_write(taken_thread[e], {taken_line[e], 6'd0}, taken_mask[e],
                                             taken_data[e]);
        end
        taken[e] <= 1'b0;
      end
      if (sb_dc_wr_valid && dc_sb_wr_ready) begin
        if (taken[sb_dc_wr_entry] && !(dc_sb_wr_done_valid && dc_sb_wr_done_entry == sb_dc_wr_entry))
          $error(
              "store buffer entry %0d sent a second L1 write before the first was done",
              sb_dc_wr_entry
          );
        taken[sb_dc_wr_entry]        <= 1'b1;
        taken_thread[sb_dc_wr_entry] <= sb_dc_wr_thread;
        taken_line[sb_dc_wr_entry]   <= sb_dc_wr_line;
        taken_mask[sb_dc_wr_entry]   <= sb_dc_wr_mask;
        taken_data[sb_dc_wr_entry]   <= sb_dc_wr_data;
      end
    end
  end
endmodule

// First bank of a store buffer write, from which loads may read the new bytes.
module lk_l1_wr_first_mon (
    clk,
    rst_n,
    dc_sbw_valid,
    dc_sbw_thread,
    dc_sbw_line
);
  `include "lk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dc_sbw_valid;
  input wire [LK_TID_W-1:0] dc_sbw_thread;
  input wire [LK_LINE_W-1:0] dc_sbw_line;

  always @(posedge clk) begin
    if (rst_n && dc_sbw_valid && lk_tb_pkg::lk_rvwmo::inst != null)
      lk_tb_pkg::lk_rvwmo::inst.l1_write_start(dc_sbw_thread, {dc_sbw_line, 6'd0});
  end
endmodule

bind lk_sb lk_l1_wr_mon u_l1_wr_mon (
    .clk                (clk),
    .rst_n              (rst_n),
    .sb_dc_wr_valid     (sb_dc_wr_valid),
    .dc_sb_wr_ready     (dc_sb_wr_ready),
    .sb_dc_wr_entry     (sb_dc_wr_entry),
    .sb_dc_wr_thread    (sb_dc_wr_thread),
    .sb_dc_wr_line      (sb_dc_wr_line),
    .sb_dc_wr_mask      (sb_dc_wr_mask),
    .sb_dc_wr_data      (sb_dc_wr_data),
    .dc_sb_wr_done_valid(dc_sb_wr_done_valid),
    .dc_sb_wr_done_entry(dc_sb_wr_done_entry),
    .sb_fwd_valid       (sb_fwd_valid),
    .sb_fwd_rob         (sb_fwd_rob)
);

bind lk_dc lk_l1_wr_first_mon u_l1_wr_first_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .dc_sbw_valid (dc_sbw_valid),
    .dc_sbw_thread(dc_sbw_thread),
    .dc_sbw_line  (dc_sbw_line)
);
