// Store set training, which puts a violating load and its store into one set.
module lk_mdp_train (
    clk,
    rst_n,

    viol_valid,
    viol_thread,
    viol_load_index,
    viol_store_index,

    mnt_rd_en,
    mnt_rd_row,
    mnt_rd_data,
    mnt_wr_en,
    mnt_wr_row,
    mnt_wr_data,
    train_idle,
    sweep_hold
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = 1 + LK_TID_W + LK_SSID_W;
  localparam ROW_W = 64;
  localparam ROW_ENTRIES = ROW_W / ENTRY_W;
  localparam SLOT_W = $clog2(ROW_ENTRIES);
  localparam ROW_IDX_W = LK_SSIT_IDX_W - SLOT_W;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_PTR_W = 2;
  localparam FIFO_CNT_W = 3;
  localparam REQ_W = LK_TID_W + 2 * LK_SSIT_IDX_W;

  // SEQUENCER STATES
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;  // pops a request and reads the load's row
  localparam [STATE_W-1:0] ST_READ_STORE = 2'd1;
  localparam [STATE_W-1:0] ST_WRITE_LOAD = 2'd2;
  localparam [STATE_W-1:0] ST_WRITE_STORE = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire viol_valid;
  input wire [LK_TID_W-1:0] viol_thread;
  input wire [LK_SSIT_IDX_W-1:0] viol_load_index;
  input wire [LK_SSIT_IDX_W-1:0] viol_store_index;

  output reg mnt_rd_en;
  output reg [ROW_IDX_W-1:0] mnt_rd_row;
  input wire [ROW_W-1:0] mnt_rd_data;
  output reg mnt_wr_en;
  output reg [ROW_IDX_W-1:0] mnt_wr_row;
  output reg [ROW_W-1:0] mnt_wr_data;
  output wire train_idle;
  input wire sweep_hold;

  // REQUEST FIFO
  reg [REQ_W-1:0] fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_head_q;
  reg [FIFO_PTR_W-1:0] fifo_tail_q;
  reg [FIFO_CNT_W-1:0] fifo_count_q;

  reg [STATE_W-1:0] state_q;
  wire fifo_full = fifo_count_q == FIFO_DEPTH;
  wire fifo_push = viol_valid & ~fifo_full;  // a violation that finds the FIFO full is not learnt
  wire fifo_pop = (state_q == ST_IDLE) & (fifo_count_q != {FIFO_CNT_W{1'b0}}) & ~sweep_hold;
  wire [REQ_W-1:0] fifo_head = fifo_q[fifo_head_q];

  always @(posedge clk) begin
    if (fifo_push) fifo_q[fifo_tail_q] <= {viol_thread, viol_load_index, viol_store_index};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_head_q  <= {FIFO_PTR_W{1'b0}};
      fifo_tail_q  <= {FIFO_PTR_W{1'b0}};
      fifo_count_q <= {FIFO_CNT_W{1'b0}};
    end else begin
      if (fifo_push) fifo_tail_q <= fifo_tail_q + 1'b1;
      if (fifo_pop) fifo_head_q <= fifo_head_q + 1'b1;
      if (fifo_push && !fifo_pop) fifo_count_q <= fifo_count_q + 1'b1;
      else if (fifo_pop && !fifo_push) fifo_count_q <= fifo_count_q - 1'b1;
    end
  end

  // REQUEST UNDER WAY
  reg [LK_TID_W-1:0] thread_q;
  reg [LK_SSIT_IDX_W-1:0] load_index_q;
  reg [LK_SSIT_IDX_W-1:0] store_index_q;
  reg [ROW_W-1:0] load_row_q;
  reg [ENTRY_W-1:0] new_entry_q;
  reg [LK_SSID_W-1:0] next_ssid_q;

  wire [ROW_IDX_W-1:0] load_row = load_index_q[LK_SSIT_IDX_W-1:SLOT_W];
  wire [ROW_IDX_W-1:0] store_row = store_index_q[LK_SSIT_IDX_W-1:SLOT_W];
  wire [SLOT_W-1:0] load_slot = load_index_q[SLOT_W-1:0];
  wire [SLOT_W-1:0] store_slot = store_index_q[SLOT_W-1:0];
  wire same_row = load_row == store_row;

  assign train_idle = state_q == ST_IDLE;

  // MERGE
  // The store row is on the read port in ST_WRITE_LOAD and holds through ST_WRITE_STORE.
  wire [ENTRY_W-1:0] load_entry = load_row_q[load_slot*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] store_entry = mnt_rd_data[store_slot*ENTRY_W+:ENTRY_W];
  wire load_in_set = load_entry[ENTRY_W-1] & (load_entry[LK_SSID_W+:LK_TID_W] == thread_q);
  wire store_in_set = store_entry[ENTRY_W-1] & (store_entry[LK_SSID_W+:LK_TID_W] == thread_q);
  wire [LK_SSID_W-1:0] load_ssid = load_entry[LK_SSID_W-1:0];
  wire [LK_SSID_W-1:0] store_ssid = store_entry[LK_SSID_W-1:0];
  wire new_set = ~load_in_set & ~store_in_set;
  reg [LK_SSID_W-1:0] merged_ssid;

  always @(*) begin
    if (load_in_set && store_in_set)
      merged_ssid = (load_ssid < store_ssid) ? load_ssid : store_ssid;
    else if (load_in_set) merged_ssid = load_ssid;
    else if (store_in_set) merged_ssid = store_ssid;
    else merged_ssid = next_ssid_q;
  end

  wire [ENTRY_W-1:0] merged_entry = {1'b1, thread_q, merged_ssid};

  // ROW WRITES
  wire [ROW_ENTRIES-1:0] load_slot_hot = {{(ROW_ENTRIES - 1) {1'b0}}, 1'b1} << load_slot;
  wire [ROW_ENTRIES-1:0] store_slot_hot = {{(ROW_ENTRIES - 1) {1'b0}}, 1'b1} << store_slot;
  reg [ROW_W-1:0] load_row_new;
  reg [ROW_W-1:0] store_row_new;
  integer slot;

  always @(*) begin
    load_row_new  = load_row_q;
    store_row_new = mnt_rd_data;
    for (slot = 0; slot < ROW_ENTRIES; slot = slot + 1) begin
      if (load_slot_hot[slot] || (same_row && store_slot_hot[slot]))
        load_row_new[slot*ENTRY_W+:ENTRY_W] = merged_entry;
      if (store_slot_hot[slot]) store_row_new[slot*ENTRY_W+:ENTRY_W] = new_entry_q;
    end
  end

  always @(*) begin
    mnt_rd_en   = 1'b0;
    mnt_rd_row  = fifo_head[LK_SSIT_IDX_W+SLOT_W+:ROW_IDX_W];
    mnt_wr_en   = 1'b0;
    mnt_wr_row  = load_row;
    mnt_wr_data = load_row_new;
    case (state_q)
      ST_IDLE: mnt_rd_en = fifo_pop;
      ST_READ_STORE: begin
        mnt_rd_en  = 1'b1;
        mnt_rd_row = store_row;
      end
      ST_WRITE_LOAD: mnt_wr_en = 1'b1;
      default: begin
        mnt_wr_en   = 1'b1;
        mnt_wr_row  = store_row;
        mnt_wr_data = store_row_new;
      end
    endcase
  end

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      next_ssid_q <= {LK_SSID_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: if (fifo_pop) state_q <= ST_READ_STORE;
        ST_READ_STORE: state_q <= ST_WRITE_LOAD;
        ST_WRITE_LOAD: begin
          state_q <= same_row ? ST_IDLE : ST_WRITE_STORE;
          if (new_set) next_ssid_q <= next_ssid_q + 1'b1;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) {thread_q, load_index_q, store_index_q} <= fifo_head;
    if (state_q == ST_READ_STORE) load_row_q <= mnt_rd_data;
    if (state_q == ST_WRITE_LOAD) new_entry_q <= merged_entry;
  end

endmodule
