// Per-bank arbiter of the L1 data banks.
module lk_dc_arb (
    clk,
    rst_n,
    ld_valid,
    ld_bank,
    ld_set,
    bg_pend,
    bg_set,
    bg_way,
    fill_wdata,
    drain_wdata,
    drain_row,
    drain_urgent,
    drain_free,
    bg_grant,
    ld_served,
    bank_en,
    bank_write,
    bank_addr,
    bank_wdata,
    bank_busy
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = LK_LD_PIPES;
  localparam ROW_W = LK_DC_SET_W - 2;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;
  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;
  localparam WAIT_W = 4;

  // Background sources in priority order: snoop copy, eviction copy, fill, drain write, lock read
  localparam SOURCES = 5;
  localparam SRC_FILL = 2;
  localparam SRC_DRAIN = 3;

  input wire clk;
  input wire rst_n;
  input wire [P-1:0] ld_valid;
  input wire [P*LK_BANK_W-1:0] ld_bank;
  input wire [P*LK_DC_SET_W-1:0] ld_set;
  input wire [SOURCES*LK_BANKS-1:0] bg_pend;
  input wire [SOURCES*LK_DC_SET_W-1:0] bg_set;
  input wire [SOURCES*LK_DC_WAY_W-1:0] bg_way;
  input wire [LINE_DATA_W-1:0] fill_wdata;
  input wire [LINE_DATA_W-1:0] drain_wdata;
  input wire [ROW_W-1:0] drain_row;
  input wire drain_urgent;
  output reg [LK_BANKS-1:0] drain_free;
  output reg [SOURCES*LK_BANKS-1:0] bg_grant;
  output reg [P-1:0] ld_served;
  output reg [WAY_BANKS-1:0] bank_en;
  output reg [LK_BANKS-1:0] bank_write;
  output reg [LK_BANKS*LK_DC_SET_W-1:0] bank_addr;
  output reg [LK_BANKS*LK_XLEN-1:0] bank_wdata;
  output reg [LK_BANKS-1:0] bank_busy;

  reg [SOURCES*WAIT_W-1:0] wait_q;
  reg [SOURCES-1:0] urgent;
  reg [LK_BANKS-1:0] load_blocked;
  reg [P-1:0] want;
  reg drain_row_read;
  reg drain_urgent_granted;
  reg granted;

  integer bank;
  integer source;
  integer pipe;

  // URGENCY
  // The drain keeps a wait count for each of its queue entries and sends the urgency of the
  // entry it shows.
  always @(*) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (source == SRC_DRAIN) urgent[source] = drain_urgent;
      else urgent[source] = wait_q[source*WAIT_W+:WAIT_W] >= LK_URGENT_WAIT;
    end
  end

  // BANKS LEFT TO A DRAIN WRITE
  always @(*) begin
    for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin
      drain_free[bank] = 1'b1;
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        if (ld_valid[pipe] && ld_bank[pipe*LK_BANK_W+:LK_BANK_W] == bank[LK_BANK_W-1:0])
          drain_free[bank] = 1'b0;
      end
      for (source = 0; source < SRC_DRAIN; source = source + 1) begin
        if (bg_pend[source*LK_BANKS+bank]) drain_free[bank] = 1'b0;
      end
    end
  end

  // A drain write waits while a stage 2 load reads the same page-offset row in any bank.
  always @(*) begin
    drain_row_read = 1'b0;
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (ld_valid[pipe] && ld_set[pipe*LK_DC_SET_W+:ROW_W] == drain_row) drain_row_read = 1'b1;
    end
  end

  // BANK GRANTS
  always @(*) begin
    bg_grant = {SOURCES * LK_BANKS{1'b0}};
    load_blocked = {LK_BANKS{1'b0}};
    bank_en = {WAY_BANKS{1'b0}};
    bank_write = {LK_BANKS{1'b0}};
    bank_addr = {LK_BANKS * LK_DC_SET_W{1'b0}};
    bank_wdata = {LK_BANKS * LK_XLEN{1'b0}};
    drain_urgent_granted = 1'b0;
    for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        want[pipe] = ld_valid[pipe] && ld_bank[pipe*LK_BANK_W+:LK_BANK_W] == bank[LK_BANK_W-1:0];
      end
      granted = 1'b0;

      // urgent background first
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (!granted && urgent[source] && bg_pend[source*LK_BANKS+bank]) begin
          granted = 1'b1;
          bg_grant[source*LK_BANKS+bank] = 1'b1;
          load_blocked[bank] = 1'b1;
          if (source == SRC_DRAIN) drain_urgent_granted = 1'b1;
        end
      end

      // loads
      if (!granted && |want) begin
        granted = 1'b1;
        bank_en[bank*LK_DC_WAYS+:LK_DC_WAYS] = {LK_DC_WAYS{1'b1}};
        bank_addr[bank*LK_DC_SET_W+:LK_DC_SET_W] =
            want[0] ? ld_set[0+:LK_DC_SET_W] : ld_set[LK_DC_SET_W+:LK_DC_SET_W];
      end

      // idle cycles
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (!granted && bg_pend[source*LK_BANKS+bank] &&
            !(source == SRC_DRAIN && drain_row_read)) begin
          granted = 1'b1;
          bg_grant[source*LK_BANKS+bank] = 1'b1;
        end
      end

      // macro controls of a background grant
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (bg_grant[source*LK_BANKS+bank]) begin
          bank_en[{bank[LK_BANK_W-1:0], bg_way[source*LK_DC_WAY_W+:LK_DC_WAY_W]}] = 1'b1;
          bank_addr[bank*LK_DC_SET_W+:LK_DC_SET_W] = bg_set[source*LK_DC_SET_W+:LK_DC_SET_W];
          if (source == SRC_FILL) begin
            bank_write[bank] = 1'b1;
            bank_wdata[bank*LK_XLEN+:LK_XLEN] = fill_wdata[bank*LK_XLEN+:LK_XLEN];
          end
          if (source == SRC_DRAIN) begin
            bank_write[bank] = 1'b1;
            bank_wdata[bank*LK_XLEN+:LK_XLEN] = drain_wdata[bank*LK_XLEN+:LK_XLEN];
          end
        end
      end
    end
  end

  // LOADS SERVED
  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      ld_served[pipe] = ld_valid[pipe] && !load_blocked[ld_bank[pipe*LK_BANK_W+:LK_BANK_W]] &&
          !(drain_urgent_granted && ld_set[pipe*LK_DC_SET_W+:ROW_W] == drain_row);
    end
    if (ld_valid[0] && ld_bank[0+:LK_BANK_W] == ld_bank[LK_BANK_W+:LK_BANK_W] &&
        ld_set[0+:LK_DC_SET_W] != ld_set[LK_DC_SET_W+:LK_DC_SET_W]) begin
      ld_served[1] = 1'b0;
    end
  end

  // WAIT COUNTERS AND BANK HINT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= {SOURCES * WAIT_W{1'b0}};
      bank_busy <= {LK_BANKS{1'b0}};
    end else begin
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (source == SRC_DRAIN || ~|bg_pend[source*LK_BANKS+:LK_BANKS] ||
            |bg_grant[source*LK_BANKS+:LK_BANKS]) begin
          wait_q[source*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end else if (!urgent[source]) begin
          wait_q[source*WAIT_W+:WAIT_W] <= wait_q[source*WAIT_W+:WAIT_W] + 1'b1;
        end
      end
      for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin
        bank_busy[bank] <= 1'b0;
        for (pipe = 0; pipe < P; pipe = pipe + 1) begin
          if (ld_valid[pipe] && ld_bank[pipe*LK_BANK_W+:LK_BANK_W] == bank[LK_BANK_W-1:0])
            bank_busy[bank] <= 1'b1;
        end
        for (source = 0; source < SOURCES; source = source + 1) begin
          if (bg_pend[source*LK_BANKS+bank]) bank_busy[bank] <= 1'b1;
        end
      end
    end
  end

endmodule
