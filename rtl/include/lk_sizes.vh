// Sizes derived from LQ_ENTRIES, SQ_ENTRIES and FLT_COUNTERS of the including module.

// INDEX AND COUNT WIDTHS
localparam LK_LQ_IDX_W = $clog2(LQ_ENTRIES);
localparam LK_SQ_IDX_W = $clog2(SQ_ENTRIES);
localparam LK_LQ_CNT_W = $clog2(LQ_ENTRIES + 1);
localparam LK_SQ_CNT_W = $clog2(SQ_ENTRIES + 1);
localparam LK_FLT_IDX_W = $clog2(FLT_COUNTERS);

// RESERVATIONS AND SHARED POOLS
localparam LK_LQ_RSV_RAW = (LQ_ENTRIES * 2) / 9;
localparam LK_SQ_RSV_RAW = (SQ_ENTRIES * 3) / 14;
localparam LK_LQ_RSV = (LK_LQ_RSV_RAW < 1) ? 1 : LK_LQ_RSV_RAW;
localparam LK_SQ_RSV = (LK_SQ_RSV_RAW < 1) ? 1 : LK_SQ_RSV_RAW;
localparam LK_LQ_SHARED = LQ_ENTRIES - LK_THREADS * LK_LQ_RSV;
localparam LK_SQ_SHARED = SQ_ENTRIES - LK_THREADS * LK_SQ_RSV;

// PER-THREAD CAPS
// The miss cap applies while a thread holds more than three MSHRs.
localparam LK_LQ_CAP = LK_LQ_RSV + LK_LQ_SHARED;
localparam LK_SQ_CAP = LK_SQ_RSV + LK_SQ_SHARED;
localparam LK_LQ_MISS_CAP = LK_LQ_RSV + LK_LQ_SHARED / 4;
localparam LK_SQ_MISS_CAP = LK_SQ_RSV + LK_SQ_SHARED / 4;
localparam LK_MISS_CAP_MSHRS = 3;
