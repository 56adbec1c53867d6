// Register map of the control and counter block.

// PORT WIDTHS
localparam LK_REG_ADDR_W = 12;
localparam LK_REG_DATA_W = 32;

// BYTE ADDRESSES
localparam [LK_REG_ADDR_W-1:0] LK_REG_CONFIG = 12'h000;
localparam [LK_REG_ADDR_W-1:0] LK_REG_CONTROL = 12'h004;
localparam [LK_REG_ADDR_W-1:0] LK_REG_STATUS = 12'h008;
localparam [LK_REG_ADDR_W-1:0] LK_REG_CNT_BASE = 12'h100;  // thread 0, counter 0
localparam LK_REG_CNT_THREAD_STRIDE = 'h40;
localparam LK_REG_CNT_STRIDE = 4;

// CONFIG FIELDS (read-only)
localparam LK_CFG_LQ_LSB = 0;
localparam LK_CFG_LQ_W = 8;
localparam LK_CFG_SQ_LSB = 8;
localparam LK_CFG_SQ_W = 8;
localparam LK_CFG_FLT_LOG2_LSB = 16;
localparam LK_CFG_FLT_LOG2_W = 4;
localparam LK_CFG_THREADS_LSB = 20;
localparam LK_CFG_THREADS_W = 4;

// CONTROL FIELDS
localparam LK_CTRL_MDP_EN = 0;
localparam LK_CTRL_FULL_SEARCH_LSB = 8;  // one bit per thread
localparam LK_CTRL_SSIT_CLEAR_LSB = 16;
localparam LK_CTRL_SSIT_CLEAR_W = 5;  // clear every 2^N cycles, 0 never
localparam LK_CTRL_MDP_EN_RESET = 1'b1;
localparam [LK_CTRL_SSIT_CLEAR_W-1:0] LK_CTRL_SSIT_CLEAR_RESET = 5'd20;

// STATUS FIELDS (read-only)
localparam LK_STAT_FLT_MODE_LSB = 0;  // one bit per thread

// COUNTERS
localparam LK_CNT_W = 32;
localparam LK_CNT_INC_W = 2;  // up to 3 events per cycle
localparam LK_CNT_COUNT = 16;  // per thread
localparam LK_CNT_LOADS = 0;
localparam LK_CNT_STORES = 1;
localparam LK_CNT_REPLAY_BANK = 2;  // eight replay counters in LK_RPL_* order
localparam LK_CNT_REPLAY_TLB = 3;
localparam LK_CNT_REPLAY_MSHR = 4;
localparam LK_CNT_REPLAY_STDATA = 5;
localparam LK_CNT_REPLAY_PARTIAL = 6;
localparam LK_CNT_REPLAY_ATOMIC = 7;
localparam LK_CNT_REPLAY_MISS = 8;
localparam LK_CNT_REPLAY_PROBE = 9;
localparam LK_CNT_VIOLATIONS = 10;
localparam LK_CNT_FLUSHES = 11;
localparam LK_CNT_MISSES = 12;
localparam LK_CNT_FLT_PROBES = 13;
localparam LK_CNT_LQ_SEARCHES = 14;
localparam LK_CNT_NEEDLESS = 15;
