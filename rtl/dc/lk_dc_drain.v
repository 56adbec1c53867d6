// Store buffer drain port of the L1.
module lk_dc_drain (
    clk,
    rst_n,
    sb_dc_lock_valid,
    dc_sb_lock_ready,
    sb_dc_lock_entry,
    sb_dc_lock_thread,
    sb_dc_lock_sc,
    sb_dc_lock_line,
    sb_dc_lock_rd_banks,
    dc_sb_lock_rsp_valid,
    dc_sb_lock_rsp_entry,
    dc_sb_lock_rsp_status,
    dc_sb_lock_rsp_data,
    sb_dc_wr_valid,
    dc_sb_wr_ready,
    sb_dc_wr_entry,
    sb_dc_wr_thread,
    sb_dc_wr_line,
    sb_dc_wr_banks,
    sb_dc_wr_data,
    dc_sb_wr_done_valid,
    dc_sb_wr_done_entry,
    dc_sbw_valid,
    dc_sbw_thread,
    dc_sbw_line,
    svc_valid,
    svc_line,
    svc_thread,
    svc_sc,
    svc_take,
    res_valid,
    res_status,
    res_set,
    res_way,
    lock_valid,
    lock_set,
    lock_way,
    rd_pend,
    rd_set,
    rd_way,
    rd_grant,
    ld_valid,
    ld_row,
    wr_free,
    wr_pend,
    wr_urgent,
    wr_set,
    wr_way,
    wr_row,
    wr_data,
    wr_grant,
    bank_rdata
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam B = LK_SB_ENTRIES;
  localparam BW = LK_SB_IDX_W;
  localparam LW = LK_LINE_W;
  localparam ROW_W = LK_DC_SET_W - 2;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;
  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam P = LK_LD_PIPES;
  localparam WAIT_W = 4;

  localparam RSP_W = 2;
  localparam [RSP_W-1:0] RSP_GRANT = 2'd0;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_SVC = 3'd1;
  localparam [ST_W-1:0] ST_LOOKUP = 3'd2;
  localparam [ST_W-1:0] ST_READ = 3'd3;
  localparam [ST_W-1:0] ST_ANSWER = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire sb_dc_lock_valid;
  output reg dc_sb_lock_ready;
  input wire [BW-1:0] sb_dc_lock_entry;
  input wire [LK_TID_W-1:0] sb_dc_lock_thread;
  input wire sb_dc_lock_sc;
  input wire [LW-1:0] sb_dc_lock_line;
  input wire [LK_BANKS-1:0] sb_dc_lock_rd_banks;
  output reg dc_sb_lock_rsp_valid;
  output reg [BW-1:0] dc_sb_lock_rsp_entry;
  output reg [RSP_W-1:0] dc_sb_lock_rsp_status;
  output reg [LINE_DATA_W-1:0] dc_sb_lock_rsp_data;
  input wire sb_dc_wr_valid;
  output reg dc_sb_wr_ready;
  input wire [BW-1:0] sb_dc_wr_entry;
  input wire [LK_TID_W-1:0] sb_dc_wr_thread;
  input wire [LW-1:0] sb_dc_wr_line;
  input wire [LK_BANKS-1:0] sb_dc_wr_banks;
  input wire [LINE_DATA_W-1:0] sb_dc_wr_data;
  output reg dc_sb_wr_done_valid;
  output reg [BW-1:0] dc_sb_wr_done_entry;
  output reg dc_sbw_valid;
  output reg [LK_TID_W-1:0] dc_sbw_thread;
  output reg [LW-1:0] dc_sbw_line;
  output reg svc_valid;
  output reg [LW-1:0] svc_line;
  output reg [LK_TID_W-1:0] svc_thread;
  output reg svc_sc;
  input wire svc_take;
  input wire res_valid;
  input wire [RSP_W-1:0] res_status;
  input wire [LK_DC_SET_W-1:0] res_set;
  input wire [LK_DC_WAY_W-1:0] res_way;
  output reg [B-1:0] lock_valid;
  output reg [B*LK_DC_SET_W-1:0] lock_set;
  output reg [B*LK_DC_WAY_W-1:0] lock_way;
  output wire [LK_BANKS-1:0] rd_pend;
  output wire [LK_DC_SET_W-1:0] rd_set;
  output wire [LK_DC_WAY_W-1:0] rd_way;
  input wire [LK_BANKS-1:0] rd_grant;
  input wire [P-1:0] ld_valid;
  input wire [P*ROW_W-1:0] ld_row;
  input wire [LK_BANKS-1:0] wr_free;
  output wire [LK_BANKS-1:0] wr_pend;
  output wire wr_urgent;
  output wire [LK_DC_SET_W-1:0] wr_set;
  output wire [LK_DC_WAY_W-1:0] wr_way;
  output wire [ROW_W-1:0] wr_row;
  output wire [LINE_DATA_W-1:0] wr_data;
  input wire [LK_BANKS-1:0] wr_grant;
  input wire [WAY_BANKS*LK_XLEN-1:0] bank_rdata;

  // LOCK SLOTS
  reg [SLOTS*ST_W-1:0] state_q;
  reg [SLOTS*BW-1:0] entry_q;
  reg [SLOTS*LW-1:0] line_q;
  reg [SLOTS*LK_TID_W-1:0] thread_q;
  reg [SLOTS-1:0] sc_q;
  reg [SLOTS*LK_BANKS-1:0] pend_q;
  reg [SLOTS*RSP_W-1:0] status_q;
  reg [SLOTS*LK_DC_SET_W-1:0] set_q;
  reg [SLOTS*LK_DC_WAY_W-1:0] way_q;
  reg [SLOTS*LINE_DATA_W-1:0] data_q;
  reg [SLOT_W-1:0] lookup_slot_q;  // slot whose lookup is in stage 1
  reg [SLOT_W-1:0] res_slot_q;  // slot whose lookup is in stage 2, answered
  reg [LK_BANKS-1:0] read_q;
  reg [SLOT_W-1:0] read_slot_q;

  integer slot;
  integer bank;
  integer entry;
  integer pipe;

  // SLOT PICKS
  reg [SLOT_W-1:0] free_slot;
  reg svc_found;
  reg [SLOT_W-1:0] svc_slot;
  reg read_found;
  reg [SLOT_W-1:0] read_slot;
  reg answer_found;
  reg [SLOT_W-1:0] answer_slot;
  reg [SLOT_W:0] free_count;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    svc_found = 1'b0;
    svc_slot = {SLOT_W{1'b0}};
    read_found = 1'b0;
    read_slot = {SLOT_W{1'b0}};
    answer_found = 1'b0;
    answer_slot = {SLOT_W{1'b0}};
    free_count = {(SLOT_W + 1) {1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (state_q[slot*ST_W+:ST_W] == ST_FREE) begin
        free_slot  = slot[SLOT_W-1:0];
        free_count = free_count + 1'b1;
      end
      if (state_q[slot*ST_W+:ST_W] == ST_SVC) begin
        svc_found = 1'b1;
        svc_slot  = slot[SLOT_W-1:0];
      end
      if (state_q[slot*ST_W+:ST_W] == ST_READ && pend_q[slot*LK_BANKS+:LK_BANKS] != 0) begin
        read_found = 1'b1;
        read_slot  = slot[SLOT_W-1:0];
      end
      if (state_q[slot*ST_W+:ST_W] == ST_ANSWER) begin
        answer_found = 1'b1;
        answer_slot  = slot[SLOT_W-1:0];
      end
    end
    svc_valid = svc_found;
    svc_line = line_q[svc_slot*LW+:LW];
    svc_thread = thread_q[svc_slot*LK_TID_W+:LK_TID_W];
    svc_sc = sc_q[svc_slot];
  end

  assign rd_pend = read_found ? pend_q[read_slot*LK_BANKS+:LK_BANKS] : {LK_BANKS{1'b0}};
  assign rd_set  = set_q[read_slot*LK_DC_SET_W+:LK_DC_SET_W];
  assign rd_way  = way_q[read_slot*LK_DC_WAY_W+:LK_DC_WAY_W];

  wire lock_take = sb_dc_lock_valid && dc_sb_lock_ready;

  // SLOT UPDATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {SLOTS * ST_W{1'b0}};
      read_q <= {LK_BANKS{1'b0}};
      dc_sb_lock_ready <= 1'b0;
      dc_sb_lock_rsp_valid <= 1'b0;
    end else begin
      dc_sb_lock_ready <= (free_count - lock_take + answer_found) != 0;
      dc_sb_lock_rsp_valid <= answer_found;
      read_q <= read_found ? (rd_grant & rd_pend) : {LK_BANKS{1'b0}};
      read_slot_q <= read_slot;
      res_slot_q <= lookup_slot_q;

      if (lock_take) begin
        state_q[free_slot*ST_W+:ST_W] <= ST_SVC;
        entry_q[free_slot*BW+:BW] <= sb_dc_lock_entry;
        line_q[free_slot*LW+:LW] <= sb_dc_lock_line;
        thread_q[free_slot*LK_TID_W+:LK_TID_W] <= sb_dc_lock_thread;
        sc_q[free_slot] <= sb_dc_lock_sc;
        pend_q[free_slot*LK_BANKS+:LK_BANKS] <= sb_dc_lock_rd_banks;
      end

      if (svc_take) begin
        state_q[svc_slot*ST_W+:ST_W] <= ST_LOOKUP;
        lookup_slot_q <= svc_slot;
      end

      if (res_valid) begin
        status_q[res_slot_q*RSP_W+:RSP_W] <= res_status;
        set_q[res_slot_q*LK_DC_SET_W+:LK_DC_SET_W] <= res_set;
        way_q[res_slot_q*LK_DC_WAY_W+:LK_DC_WAY_W] <= res_way;
        if (res_status == RSP_GRANT && pend_q[res_slot_q*LK_BANKS+:LK_BANKS] != 0) begin
          state_q[res_slot_q*ST_W+:ST_W] <= ST_READ;
        end else begin
          state_q[res_slot_q*ST_W+:ST_W] <= ST_ANSWER;
        end
      end

      if (read_found) begin
        pend_q[read_slot*LK_BANKS+:LK_BANKS] <= pend_q[read_slot*LK_BANKS+:LK_BANKS] & ~rd_grant;
      end

      // a slot answers once its last read data is captured
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (state_q[slot*ST_W+:ST_W] == ST_READ && pend_q[slot*LK_BANKS+:LK_BANKS] == 0 &&
            !(read_q != 0 && read_slot_q == slot[SLOT_W-1:0])) begin
          state_q[slot*ST_W+:ST_W] <= ST_ANSWER;
        end
      end

      if (answer_found) state_q[answer_slot*ST_W+:ST_W] <= ST_FREE;
    end
  end

  // LOCK READ DATA AND ANSWER
  always @(posedge clk) begin
    for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin
      if (read_q[bank]) begin
        data_q[read_slot_q*LINE_DATA_W+bank*LK_XLEN+:LK_XLEN] <=
            bank_rdata[{bank[LK_BANK_W-1:0], way_q[read_slot_q*LK_DC_WAY_W+:LK_DC_WAY_W]}*LK_XLEN+:LK_XLEN];
      end
    end
    if (answer_found) begin
      dc_sb_lock_rsp_entry  <= entry_q[answer_slot*BW+:BW];
      dc_sb_lock_rsp_status <= status_q[answer_slot*RSP_W+:RSP_W];
      dc_sb_lock_rsp_data   <= data_q[answer_slot*LINE_DATA_W+:LINE_DATA_W];
    end
  end

  // WRITE QUEUE
  // Both entries hold locked lines, and they are always different lines, so either may write
  // first. One entry drives the drain source in a cycle, which keeps dc_sbw and the done to
  // one entry per cycle.
  localparam QUEUE = 2;

  reg [QUEUE-1:0] wq_valid_q;
  reg head_q;  // older entry
  reg [QUEUE*BW-1:0] wq_entry_q;
  reg [QUEUE-1:0] wq_thread_q;
  reg [QUEUE*LW-1:0] wq_line_q;
  reg [QUEUE*LK_BANKS-1:0] wq_pend_q;
  reg [QUEUE-1:0] wq_started_q;
  reg [QUEUE*LINE_DATA_W-1:0] wq_data_q;
  reg [QUEUE*WAIT_W-1:0] wq_wait_q;

  // ENTRY SELECT
  reg [QUEUE-1:0] wq_urgent;
  reg [QUEUE-1:0] wq_row_read;
  reg [QUEUE-1:0] wq_can_write;
  reg sel;

  always @(*) begin
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin
      wq_urgent[slot]   = wq_valid_q[slot] && wq_wait_q[slot*WAIT_W+:WAIT_W] >= LK_URGENT_WAIT;
      wq_row_read[slot] = 1'b0;
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (ld_valid[pipe] && ld_row[pipe*ROW_W+:ROW_W] == wq_line_q[slot*LW+:ROW_W])
          wq_row_read[slot] = 1'b1;
      end
      wq_can_write[slot] = wq_valid_q[slot] && (wq_pend_q[slot*LK_BANKS+:LK_BANKS] == 0 ||
          ((wq_pend_q[slot*LK_BANKS+:LK_BANKS] & wr_free) != 0 && !wq_row_read[slot]));
    end
    if (wq_urgent[head_q]) sel = head_q;
    else if (wq_urgent[!head_q]) sel = !head_q;
    else if (wq_can_write[head_q]) sel = head_q;
    else if (wq_can_write[!head_q]) sel = !head_q;
    else sel = head_q;
  end

  wire sel_valid = wq_valid_q[sel];
  wire [BW-1:0] sel_entry = wq_entry_q[sel*BW+:BW];
  wire [LK_BANKS-1:0] sel_pend = wq_pend_q[sel*LK_BANKS+:LK_BANKS];
  wire sel_done = sel_valid && (sel_pend & ~wr_grant) == 0;
  wire wr_take = sb_dc_wr_valid && dc_sb_wr_ready;
  wire tail = head_q ^ wq_valid_q[head_q];

  assign wr_pend = sel_valid ? sel_pend : {LK_BANKS{1'b0}};
  assign wr_urgent = wq_urgent[sel];
  assign wr_set = lock_set[sel_entry*LK_DC_SET_W+:LK_DC_SET_W];
  assign wr_way = lock_way[sel_entry*LK_DC_WAY_W+:LK_DC_WAY_W];
  assign wr_row = wq_line_q[sel*LW+:ROW_W];
  assign wr_data = wq_data_q[sel*LINE_DATA_W+:LINE_DATA_W];

  wire [1:0] wq_count = {1'b0, wq_valid_q[0]} + {1'b0, wq_valid_q[1]};

  // QUEUE UPDATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid_q <= {QUEUE{1'b0}};
      head_q <= 1'b0;
      wq_wait_q <= {QUEUE * WAIT_W{1'b0}};
      dc_sb_wr_ready <= 1'b0;
      dc_sb_wr_done_valid <= 1'b0;
      dc_sb_wr_done_entry <= {BW{1'b0}};
      dc_sbw_valid <= 1'b0;
      dc_sbw_thread <= {LK_TID_W{1'b0}};
      dc_sbw_line <= {LW{1'b0}};
    end else begin
      dc_sb_wr_ready <= (wq_count - sel_done + wr_take) < QUEUE;
      dc_sb_wr_done_valid <= sel_done;
      dc_sb_wr_done_entry <= sel_entry;
      dc_sbw_valid <= sel_valid && !wq_started_q[sel] && (sel_pend & wr_grant) != 0;
      dc_sbw_thread <= wq_thread_q[sel];
      dc_sbw_line <= wq_line_q[sel*LW+:LW];

      // wait counts while no bank is granted
      for (slot = 0; slot < QUEUE; slot = slot + 1) begin
        if (!wq_valid_q[slot] || wq_pend_q[slot*LK_BANKS+:LK_BANKS] == 0 ||
            (slot[0] == sel && (sel_pend & wr_grant) != 0)) begin
          wq_wait_q[slot*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end else if (!wq_urgent[slot]) begin
          wq_wait_q[slot*WAIT_W+:WAIT_W] <= wq_wait_q[slot*WAIT_W+:WAIT_W] + 1'b1;
        end
      end

      if (sel_valid) begin
        wq_pend_q[sel*LK_BANKS+:LK_BANKS] <= sel_pend & ~wr_grant;
        if ((sel_pend & wr_grant) != 0) wq_started_q[sel] <= 1'b1;
      end
      if (sel_done) begin
        wq_valid_q[sel] <= 1'b0;
        if (sel == head_q && (wq_valid_q[!head_q] || wr_take)) head_q <= !head_q;
      end
      if (wr_take) begin
        wq_valid_q[tail] <= 1'b1;
        wq_entry_q[tail*BW+:BW] <= sb_dc_wr_entry;
        wq_thread_q[tail] <= sb_dc_wr_thread;
        wq_line_q[tail*LW+:LW] <= sb_dc_wr_line;
        wq_pend_q[tail*LK_BANKS+:LK_BANKS] <= sb_dc_wr_banks;
        wq_started_q[tail] <= 1'b0;
        wq_data_q[tail*LINE_DATA_W+:LINE_DATA_W] <= sb_dc_wr_data;
        wq_wait_q[tail*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
      end
    end
  end

  // LOCKS HELD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid <= {B{1'b0}};
      lock_set   <= {B * LK_DC_SET_W{1'b0}};
      lock_way   <= {B * LK_DC_WAY_W{1'b0}};
    end else begin
      for (entry = 0; entry < B; entry = entry + 1) begin
        if (sel_done && sel_entry == entry[BW-1:0]) lock_valid[entry] <= 1'b0;
        if (res_valid && res_status == RSP_GRANT && entry_q[res_slot_q*BW+:BW] == entry[BW-1:0]) begin
          lock_valid[entry] <= 1'b1;
          lock_set[entry*LK_DC_SET_W+:LK_DC_SET_W] <= res_set;
          lock_way[entry*LK_DC_WAY_W+:LK_DC_WAY_W] <= res_way;
        end
      end
    end
  end

endmodule
