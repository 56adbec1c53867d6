// Control register and per-thread event counters behind the register port.
module lk_regs #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    reg_valid,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_rdata,
    reg_event_inc,
    reg_mdp_enable,
    reg_full_search,
    reg_ssit_clear_log2,
    dis_flt_mode
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COUNTERS = LK_THREADS * LK_CNT_COUNT;
  localparam EVENT_W = COUNTERS * LK_CNT_INC_W;

  input wire clk;
  input wire rst_n;
  input wire reg_valid;
  input wire reg_write;
  input wire [LK_REG_ADDR_W-1:0] reg_addr;
  input wire [LK_REG_DATA_W-1:0] reg_wdata;
  output wire [LK_REG_DATA_W-1:0] reg_rdata;
  input wire [EVENT_W-1:0] reg_event_inc;  // counter k of thread t at (t * LK_CNT_COUNT + k)
  output wire reg_mdp_enable;
  output wire [LK_THREADS-1:0] reg_full_search;
  output wire [LK_CTRL_SSIT_CLEAR_W-1:0] reg_ssit_clear_log2;
  input wire [LK_THREADS-1:0] dis_flt_mode;  // register in the disambiguation unit

  // DECODE
  wire read_access = reg_valid && !reg_write;
  wire write_access = reg_valid && reg_write;
  wire config_hit = (reg_addr == LK_REG_CONFIG);
  wire control_hit = (reg_addr == LK_REG_CONTROL);
  wire status_hit = (reg_addr == LK_REG_STATUS);
  wire [COUNTERS-1:0] counter_hit;

  genvar counter;

  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_hit
      assign counter_hit[counter] = (reg_addr == LK_REG_CNT_BASE + counter * LK_REG_CNT_STRIDE);
    end
  endgenerate

  // CONFIG VALUE
  wire [LK_REG_DATA_W-1:0] config_value;

  generate
    if (LQ_ENTRIES >= (1 << LK_CFG_LQ_W) || SQ_ENTRIES >= (1 << LK_CFG_SQ_W)) begin : g_too_large
      // CONFIG field overflow stops elaboration
      lk_regs_config_field_overflow u_overflow ();
    end
  endgenerate

  assign config_value[LK_CFG_LQ_LSB+:LK_CFG_LQ_W] = LQ_ENTRIES[LK_CFG_LQ_W-1:0];
  assign config_value[LK_CFG_SQ_LSB+:LK_CFG_SQ_W] = SQ_ENTRIES[LK_CFG_SQ_W-1:0];
  assign config_value[LK_CFG_FLT_LOG2_LSB+:LK_CFG_FLT_LOG2_W] = LK_FLT_IDX_W[LK_CFG_FLT_LOG2_W-1:0];
  assign config_value[LK_CFG_THREADS_LSB+:LK_CFG_THREADS_W] = LK_THREADS[LK_CFG_THREADS_W-1:0];
  assign config_value[LK_REG_DATA_W-1:LK_CFG_THREADS_LSB+LK_CFG_THREADS_W] = 0;

  // CONTROL REGISTER
  reg mdp_enable_q;
  reg [LK_THREADS-1:0] full_search_q;
  reg [LK_CTRL_SSIT_CLEAR_W-1:0] ssit_clear_log2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdp_enable_q <= LK_CTRL_MDP_EN_RESET;
      full_search_q <= {LK_THREADS{1'b0}};
      ssit_clear_log2_q <= LK_CTRL_SSIT_CLEAR_RESET;
    end else if (write_access && control_hit) begin
      mdp_enable_q <= reg_wdata[LK_CTRL_MDP_EN];
      full_search_q <= reg_wdata[LK_CTRL_FULL_SEARCH_LSB+:LK_THREADS];
      ssit_clear_log2_q <= reg_wdata[LK_CTRL_SSIT_CLEAR_LSB+:LK_CTRL_SSIT_CLEAR_W];
    end
  end

  reg [LK_REG_DATA_W-1:0] control_value;

  always @(*) begin
    control_value = {LK_REG_DATA_W{1'b0}};
    control_value[LK_CTRL_MDP_EN] = mdp_enable_q;
    control_value[LK_CTRL_FULL_SEARCH_LSB+:LK_THREADS] = full_search_q;
    control_value[LK_CTRL_SSIT_CLEAR_LSB+:LK_CTRL_SSIT_CLEAR_W] = ssit_clear_log2_q;
  end

  assign reg_mdp_enable = mdp_enable_q;
  assign reg_full_search = full_search_q;
  assign reg_ssit_clear_log2 = ssit_clear_log2_q;

  // STATUS VALUE
  reg [LK_REG_DATA_W-1:0] status_value;

  always @(*) begin
    status_value = {LK_REG_DATA_W{1'b0}};
    status_value[LK_STAT_FLT_MODE_LSB+:LK_THREADS] = dis_flt_mode;
  end

  // EVENT STAGE
  // Events are registered before the adders, because they arrive from every unit of the block.
  reg [EVENT_W-1:0] event_inc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) event_inc_q <= {EVENT_W{1'b0}};
    else event_inc_q <= reg_event_inc;
  end

  // COUNTERS
  // A write in the cycle of an event loads the written value plus the increment, so that no
  // event is lost. The carry out of the low byte is registered and added to the high part in the
  // next cycle, so that the late address decode only steers a byte adder.
  localparam LOW_W = 8;
  localparam HIGH_W = LK_CNT_W - LOW_W;

  wire [COUNTERS*LK_CNT_W-1:0] counter_value;

  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg [LOW_W-1:0] low_q;
      reg [HIGH_W-1:0] high_q;
      reg carry_q;
      wire write_hit = write_access && counter_hit[counter];
      wire [LK_CNT_INC_W-1:0] count_inc = event_inc_q[counter*LK_CNT_INC_W+:LK_CNT_INC_W];
      wire [LOW_W-1:0] low_base = write_hit ? reg_wdata[LOW_W-1:0] : low_q;
      wire [LOW_W:0] low_sum = {1'b0, low_base} + {{LOW_W + 1 - LK_CNT_INC_W{1'b0}}, count_inc};
      wire [HIGH_W-1:0] high_value = high_q + {{HIGH_W - 1{1'b0}}, carry_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q   <= {LOW_W{1'b0}};
          high_q  <= {HIGH_W{1'b0}};
          carry_q <= 1'b0;
        end else begin
          low_q   <= low_sum[LOW_W-1:0];
          carry_q <= low_sum[LOW_W];
          if (write_hit) high_q <= reg_wdata[LK_CNT_W-1:LOW_W];
          else high_q <= high_value;
        end
      end

      assign counter_value[counter*LK_CNT_W+:LK_CNT_W] = {high_value, low_q};
    end
  endgenerate

  // READ DATA
  // The addressed value is registered in every cycle and a separate flop marks a read, so that
  // reg_write reaches the read data only through that flop. Between reads the data holds.
  reg [LK_REG_DATA_W-1:0] read_value;
  reg [LK_REG_DATA_W-1:0] value_q;
  reg [LK_REG_DATA_W-1:0] shown_q;
  reg read_q;

  // The counters fill an aligned block of words, so the read takes its counter straight from the
  // address bits. A compare per counter made the read decode too deep for the late address.
  localparam INDEX_W = $clog2(COUNTERS);
  localparam BLOCK_LSB = INDEX_W + 2;

  generate
    if (COUNTERS != (1 << INDEX_W) || LK_REG_CNT_STRIDE != 4
        || LK_REG_CNT_BASE[BLOCK_LSB-1:0] != 0) begin : g_counter_block
      // counter block not aligned words stops elaboration
      lk_regs_counter_block_unaligned u_unaligned ();
    end
  endgenerate

  wire [INDEX_W-1:0] read_index = reg_addr[BLOCK_LSB-1:2];
  wire counter_read_hit = reg_addr[LK_REG_ADDR_W-1:BLOCK_LSB]
      == LK_REG_CNT_BASE[LK_REG_ADDR_W-1:BLOCK_LSB] && reg_addr[1:0] == 2'b00;
  wire [LK_CNT_W-1:0] counter_read = counter_value[read_index*LK_CNT_W+:LK_CNT_W];

  always @(*) begin
    read_value = {LK_REG_DATA_W{1'b0}};
    if (config_hit) read_value = config_value;
    if (control_hit) read_value = control_value;
    if (status_hit) read_value = status_value;
    if (counter_read_hit) read_value = counter_read;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= {LK_REG_DATA_W{1'b0}};
      shown_q <= {LK_REG_DATA_W{1'b0}};
      read_q  <= 1'b0;
    end else begin
      value_q <= read_value;
      shown_q <= reg_rdata;
      read_q  <= read_access;
    end
  end

  assign reg_rdata = read_q ? value_q : shown_q;

endmodule
