// Fixed widths and encodings shared by every unit.

// CORE AND ADDRESS WIDTHS
localparam LK_THREADS = 2;
localparam LK_TID_W = 1;
localparam LK_XLEN = 64;
localparam LK_VA_W = 48;  // Sv48, canonical above bit 47
localparam LK_PA_W = 40;
localparam LK_PC_W = 48;
localparam LK_ROB_W = 8;
localparam LK_ROB_WINDOW = 128;  // ops in flight per thread
localparam LK_OFFSET_W = 12;
localparam LK_PAGE_OFF_W = 12;
localparam LK_VPN_W = LK_VA_W - LK_PAGE_OFF_W;
localparam LK_PPN_W = LK_PA_W - LK_PAGE_OFF_W;
localparam LK_ASID_W = 16;
localparam LK_SATP_W = 64;
localparam LK_PTE_W = 64;

// LINES, WORDS AND BANKS
localparam LK_LINE_BYTES = 64;
localparam LK_LINE_OFF_W = 6;
localparam LK_LINE_W = LK_PA_W - LK_LINE_OFF_W;
localparam LK_WORD_BYTES = 8;
localparam LK_WORD_OFF_W = 3;
localparam LK_WORDS_PER_LINE = 8;
localparam LK_BANKS = 8;
localparam LK_BANK_W = 3;  // PA[5:3]

// PORT LANES
localparam LK_ALLOC_LANES = 4;
localparam LK_ALLOC_LOADS_MAX = 3;
localparam LK_ALLOC_STORES_MAX = 1;
localparam LK_CMT_LANES = 4;
localparam LK_CMT_LOADS_MAX = 3;
localparam LK_LD_PIPES = 2;

// OP KINDS
localparam LK_KIND_W = 3;
localparam [LK_KIND_W-1:0] LK_KIND_LOAD = 3'd0;
localparam [LK_KIND_W-1:0] LK_KIND_STORE = 3'd1;
localparam [LK_KIND_W-1:0] LK_KIND_FENCE = 3'd2;
localparam [LK_KIND_W-1:0] LK_KIND_LR = 3'd3;
localparam [LK_KIND_W-1:0] LK_KIND_SC = 3'd4;
localparam [LK_KIND_W-1:0] LK_KIND_AMO = 3'd5;

// AMO OPERATIONS
localparam LK_AMO_OP_W = 4;
localparam [LK_AMO_OP_W-1:0] LK_AMO_SWAP = 4'd0;
localparam [LK_AMO_OP_W-1:0] LK_AMO_ADD = 4'd1;
localparam [LK_AMO_OP_W-1:0] LK_AMO_XOR = 4'd2;
localparam [LK_AMO_OP_W-1:0] LK_AMO_AND = 4'd3;
localparam [LK_AMO_OP_W-1:0] LK_AMO_OR = 4'd4;
localparam [LK_AMO_OP_W-1:0] LK_AMO_MIN = 4'd5;
localparam [LK_AMO_OP_W-1:0] LK_AMO_MAX = 4'd6;
localparam [LK_AMO_OP_W-1:0] LK_AMO_MINU = 4'd7;
localparam [LK_AMO_OP_W-1:0] LK_AMO_MAXU = 4'd8;

// ACCESS SIZE (log2 bytes)
localparam LK_SIZE_W = 2;
localparam [LK_SIZE_W-1:0] LK_SIZE_BYTE = 2'd0;
localparam [LK_SIZE_W-1:0] LK_SIZE_HALF = 2'd1;
localparam [LK_SIZE_W-1:0] LK_SIZE_WORD = 2'd2;
localparam [LK_SIZE_W-1:0] LK_SIZE_DOUBLE = 2'd3;

// LOAD WRITEBACK OUTCOMES
localparam LK_OUTCOME_W = 3;
localparam [LK_OUTCOME_W-1:0] LK_OUT_HIT = 3'd0;  // data from the L1
localparam [LK_OUTCOME_W-1:0] LK_OUT_FWD_SQ = 3'd1;
localparam [LK_OUTCOME_W-1:0] LK_OUT_FWD_SB = 3'd2;
localparam [LK_OUTCOME_W-1:0] LK_OUT_REPLAY = 3'd3;
localparam [LK_OUTCOME_W-1:0] LK_OUT_EXCEPT = 3'd4;

// REPLAY REASONS
localparam LK_REASON_W = 3;
localparam LK_REASONS = 8;
localparam [LK_REASON_W-1:0] LK_RPL_BANK = 3'd0;
localparam [LK_REASON_W-1:0] LK_RPL_TLB = 3'd1;
localparam [LK_REASON_W-1:0] LK_RPL_MSHR = 3'd2;
localparam [LK_REASON_W-1:0] LK_RPL_STDATA = 3'd3;
localparam [LK_REASON_W-1:0] LK_RPL_PARTIAL = 3'd4;
localparam [LK_REASON_W-1:0] LK_RPL_ATOMIC = 3'd5;
localparam [LK_REASON_W-1:0] LK_RPL_MISS = 3'd6;  // parked on a line fill
localparam [LK_REASON_W-1:0] LK_RPL_PROBE = 3'd7;  // line search pending

// EXCEPTION CAUSES (RISC-V mcause values)
localparam LK_CAUSE_W = 5;
localparam [LK_CAUSE_W-1:0] LK_CAUSE_LD_MISALIGN = 5'd4;
localparam [LK_CAUSE_W-1:0] LK_CAUSE_LD_ACCESS = 5'd5;
localparam [LK_CAUSE_W-1:0] LK_CAUSE_ST_MISALIGN = 5'd6;
localparam [LK_CAUSE_W-1:0] LK_CAUSE_ST_ACCESS = 5'd7;
localparam [LK_CAUSE_W-1:0] LK_CAUSE_LD_PAGE = 5'd13;
localparam [LK_CAUSE_W-1:0] LK_CAUSE_ST_PAGE = 5'd15;

// PRIVILEGE AND TRANSLATION
localparam LK_PRIV_W = 2;
localparam [LK_PRIV_W-1:0] LK_PRIV_U = 2'd0;
localparam [LK_PRIV_W-1:0] LK_PRIV_S = 2'd1;
localparam [LK_PRIV_W-1:0] LK_PRIV_M = 2'd3;
localparam LK_SATP_MODE_W = 4;
localparam [LK_SATP_MODE_W-1:0] LK_SATP_BARE = 4'd0;
localparam [LK_SATP_MODE_W-1:0] LK_SATP_SV39 = 4'd8;
localparam [LK_SATP_MODE_W-1:0] LK_SATP_SV48 = 4'd9;
localparam LK_PGSIZE_W = 2;
localparam [LK_PGSIZE_W-1:0] LK_PG_4K = 2'd0;
localparam [LK_PGSIZE_W-1:0] LK_PG_2M = 2'd1;
localparam [LK_PGSIZE_W-1:0] LK_PG_1G = 2'd2;
localparam [LK_PGSIZE_W-1:0] LK_PG_512G = 2'd3;
localparam LK_PTW_LEVEL_W = 2;
localparam LK_PTW_FAULT_W = 2;
localparam [LK_PTW_FAULT_W-1:0] LK_PTW_OK = 2'd0;
localparam [LK_PTW_FAULT_W-1:0] LK_PTW_PAGE_FAULT = 2'd1;
localparam [LK_PTW_FAULT_W-1:0] LK_PTW_ACCESS_FAULT = 2'd2;

// DATA TLB
localparam LK_TLB_ENTRIES = 48;
localparam LK_TLB_IDX_W = 6;
localparam LK_TLB_THREAD_MAX = 40;
localparam LK_TLB_PORTS = 3;  // load pipe 0, load pipe 1, store address

// L1 DATA CACHE
localparam LK_DC_WAYS = 4;
localparam LK_DC_WAY_W = 2;
localparam LK_DC_SETS = 256;
localparam LK_DC_SET_W = 8;
localparam LK_DC_TAG_W = LK_PA_W - LK_DC_SET_W - LK_LINE_OFF_W;
localparam LK_MSHRS = 12;
localparam LK_MSHR_IDX_W = 4;
localparam LK_MSHR_QUOTA_SHARED = 6;  // per thread while the sibling is active
localparam LK_WBUFS = 2;
localparam LK_REFILL_W = 256;
localparam LK_REFILL_BEATS = 2;
localparam LK_BEAT_W = 1;
localparam LK_URGENT_WAIT = 8;  // cycles before a background bank request wins

// MESI STATES
localparam LK_MESI_W = 2;
localparam [LK_MESI_W-1:0] LK_MESI_I = 2'd0;
localparam [LK_MESI_W-1:0] LK_MESI_S = 2'd1;
localparam [LK_MESI_W-1:0] LK_MESI_E = 2'd2;
localparam [LK_MESI_W-1:0] LK_MESI_M = 2'd3;

// L2 CHANNELS
localparam LK_L2_ID_W = 4;  // MSHR index, or LK_MSHRS + writeback buffer
localparam LK_L2_REQ_W = 2;
localparam [LK_L2_REQ_W-1:0] LK_L2_GETS = 2'd0;
localparam [LK_L2_REQ_W-1:0] LK_L2_GETM = 2'd1;
localparam [LK_L2_REQ_W-1:0] LK_L2_UPGRADE = 2'd2;
localparam [LK_L2_REQ_W-1:0] LK_L2_PUTM = 2'd3;
localparam LK_L2_RSP_W = 2;
localparam [LK_L2_RSP_W-1:0] LK_L2_DATA = 2'd0;
localparam [LK_L2_RSP_W-1:0] LK_L2_UPGRADEACK = 2'd1;
localparam [LK_L2_RSP_W-1:0] LK_L2_PUTACK = 2'd2;
localparam LK_SNP_W = 1;
localparam [LK_SNP_W-1:0] LK_SNP_INV = 1'd0;
localparam [LK_SNP_W-1:0] LK_SNP_SHARED = 1'd1;
// GrantAck rides the snoop response channel, which the L2 never holds, so it
// cannot wait behind a request for a busy line.
localparam LK_SNPRSP_W = 2;
localparam [LK_SNPRSP_W-1:0] LK_SNPRSP_ACK = 2'd0;
localparam [LK_SNPRSP_W-1:0] LK_SNPRSP_ACKDATA = 2'd1;
localparam [LK_SNPRSP_W-1:0] LK_SNPRSP_GRANTACK = 2'd2;

// STORE BUFFER AND ATOMICS
localparam LK_SB_ENTRIES = 16;
localparam LK_SB_IDX_W = 4;
localparam LK_SB_THREAD_MAX = 12;
localparam LK_LR_HOLD_CYCLES = 64;

// REPLAY QUEUE
localparam LK_RPL_ENTRIES = 16;
localparam LK_RPL_IDX_W = 4;
localparam LK_RPL_SHARED_MAX = 8;  // per thread while the sibling is active
localparam LK_RPL_WAIT_MAX = 4;  // store data, partial overlap and atomic waits

// DISAMBIGUATION AND PREDICTION
localparam LK_FLT_HASHES = 2;
localparam LK_FLT_CNT_W = 3;
localparam LK_PROBE_QUEUE = 8;
localparam LK_SSIT_ENTRIES = 1024;
localparam LK_SSIT_IDX_W = 10;
localparam LK_LFST_ENTRIES = 64;
localparam LK_SSID_W = 6;
