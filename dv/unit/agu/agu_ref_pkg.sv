package agu_ref_pkg;

  // ENCODINGS
  localparam int OUT_HIT = 0;
  localparam int OUT_FWD_SQ = 1;
  localparam int OUT_FWD_SB = 2;
  localparam int OUT_REPLAY = 3;
  localparam int OUT_EXCEPT = 4;

  localparam int RPL_BANK = 0;
  localparam int RPL_TLB = 1;
  localparam int RPL_MSHR = 2;
  localparam int RPL_STDATA = 3;
  localparam int RPL_PARTIAL = 4;
  localparam int RPL_ATOMIC = 5;
  localparam int RPL_MISS = 6;
  localparam int RPL_PROBE = 7;

  localparam int KIND_LOAD = 0;
  localparam int KIND_STORE = 1;
  localparam int KIND_LR = 3;
  localparam int KIND_SC = 4;
  localparam int KIND_AMO = 5;

  // TLB page kinds
  localparam int PAGE_MISS = 1;
  localparam int PAGE_FAULT = 2;
  localparam int PAGE_ACCESS = 3;

  // Forwarding entry kinds
  localparam int FWD_SQ = 0;
  localparam int FWD_SB = 1;
  localparam int FWD_WAIT = 2;

  typedef struct {
    int kind;
    int reason;
    int sq;
    logic [7:0] rob;
    logic [7:0] mask;
    logic [63:0] data;
    bit committed;  // FWD_SQ from a store the core has committed
  } fwd_entry_t;

  typedef struct {
    int kind;  // 0 hit, 1 miss, 2 fault
    int cause;
    logic [39:0] pa;
  } xlat_t;

  typedef struct {
    bit except;
    int cause;
    bit replay;
    int reason;
    logic [7:0] event_id;
    bit fwd_sq;
    bit fwd_sb;
    int sq;
    logic [7:0] fwd_rob;
    bit fwd_committed;
    logic [63:0] word;
    bit hit;  // translated
    logic [39:0] pa;
  } half_t;

  // ENVIRONMENT TABLES
  // Each table is changed only while no access is in a pipe. An entry holds
  // until its end cycle, which stands for the walk, fill or store data that
  // ends the wait, so that every replay finishes.
  int page_tab[logic [36:0]];  // {thread, VPN}
  int probe_tab[logic [34:0]];  // {thread, line} -> slot
  fwd_entry_t fwd_tab[logic [37:0]];  // {thread, PA[39:3]}
  int dc_tab[logic [36:0]];  // PA[39:3] -> replay reason
  longint page_end[logic [36:0]];
  longint probe_end[logic [34:0]];
  longint fwd_end[logic [37:0]];
  longint dc_end[logic [36:0]];

  function automatic void clear_tables();
    page_tab.delete();
    probe_tab.delete();
    fwd_tab.delete();
    dc_tab.delete();
    page_end.delete();
    probe_end.delete();
    fwd_end.delete();
    dc_end.delete();
  endfunction

  function automatic bit page_held(logic [36:0] key, longint when);
    return page_tab.exists(key) && when < page_end[key];
  endfunction

  function automatic bit probe_held(logic [34:0] key, longint when);
    return probe_tab.exists(key) && when < probe_end[key];
  endfunction

  function automatic bit fwd_held(logic [37:0] key, longint when);
    return fwd_tab.exists(key) && when < fwd_end[key];
  endfunction

  function automatic bit dc_held(logic [36:0] key, longint when);
    return dc_tab.exists(key) && when < dc_end[key];
  endfunction

  function automatic logic [27:0] frame_of(int thread, logic [35:0] vpn);
    logic [31:0] mixed;
    mixed = vpn[31:0] * 32'h0001_9d3b + 32'(thread) * 32'h0357_1000 + {28'h0, vpn[35:32]};
    return mixed[27:0];
  endfunction

  function automatic logic [63:0] mem_word(logic [36:0] word);
    logic [63:0] mixed;
    mixed = {27'h0, word} * 64'h9e37_79b9_7f4a_7c15;
    return mixed ^ {mixed[31:0], mixed[63:32]};
  endfunction

  function automatic logic [63:0] byte_mask(logic [7:0] mask);
    logic [63:0] value;
    for (int k = 0; k < 8; k++) value[k*8+:8] = mask[k] ? 8'hff : 8'h00;
    return value;
  endfunction

  // DATA TLB, from the TLB note's outcome rules with Sv48 always on
  function automatic xlat_t tlb_eval(int thread, logic [63:0] va, bit write, longint when);
    xlat_t result;
    logic [36:0] key;
    result.kind = 0;
    result.cause = 0;
    result.pa = {frame_of(thread, va[47:12]), va[11:0]};
    key = {1'(thread), va[47:12]};
    if (!(&va[63:47]) && |va[63:47]) begin
      result.kind  = 2;
      result.cause = write ? 15 : 13;
    end else if (page_held(key, when)) begin
      case (page_tab[key])
        PAGE_MISS: result.kind = 1;
        PAGE_FAULT: begin
          result.kind  = 2;
          result.cause = write ? 15 : 13;
        end
        default: begin
          result.kind  = 2;
          result.cause = write ? 7 : 5;
        end
      endcase
    end
    return result;
  endfunction

  // ONE LOAD HALF
  // The TLB answers in the half's stage 2 cycle and the rest in stage 3.
  function automatic half_t eval_half(int thread, logic [63:0] va, logic [7:0] mask, longint when);
    half_t half;
    xlat_t xlat;
    logic [37:0] fkey;
    logic [34:0] pkey;
    half = '{default: 0};
    xlat = tlb_eval(thread, va, 1'b0, when);
    if (xlat.kind == 2) begin
      half.except = 1;
      half.cause  = xlat.cause;
      return half;
    end
    if (xlat.kind == 1) begin
      half.replay = 1;
      half.reason = RPL_TLB;
      return half;
    end
    half.hit = 1;
    half.pa = xlat.pa;
    pkey = {1'(thread), xlat.pa[39:6]};
    fkey = {1'(thread), xlat.pa[39:3]};
    if (probe_held(pkey, when + 1)) begin
      half.replay   = 1;
      half.reason   = RPL_PROBE;
      half.event_id = 8'(probe_tab[pkey]);
      return half;
    end
    if (fwd_held(fkey, when + 1) && (fwd_tab[fkey].mask & mask) != 0) begin
      fwd_entry_t entry;
      entry = fwd_tab[fkey];
      if (entry.kind == FWD_WAIT || (entry.mask & mask) != mask) begin
        half.replay   = 1;
        half.reason   = (entry.kind == FWD_WAIT) ? entry.reason : RPL_PARTIAL;
        half.event_id = entry.rob;
        return half;
      end
      half.fwd_sq = entry.kind == FWD_SQ;
      half.fwd_sb = entry.kind == FWD_SB;
      half.sq = half.fwd_sq ? entry.sq : 0;
      half.fwd_rob = entry.rob;
      half.fwd_committed = half.fwd_sq && entry.committed;
      half.word = entry.data & byte_mask(mask);
      return half;
    end
    if (dc_held(xlat.pa[39:3], when + 1)) begin
      half.replay = 1;
      half.reason = dc_tab[xlat.pa[39:3]];
      if (half.reason == RPL_MISS) half.event_id = 8'(xlat.pa[9:6]);
      return half;
    end
    half.word = mem_word(xlat.pa[39:3]);
    return half;
  endfunction

  function automatic logic [63:0] extract(logic [127:0] window, int addr, int size, bit sign);
    logic [63:0] value;
    int bytes;
    bytes = 1 << size;
    value = 0;
    for (int k = 0; k < bytes; k++) value[k*8+:8] = window[(addr+k)*8+:8];
    if (sign && bytes < 8 && value[bytes*8-1]) for (int k = bytes * 8; k < 64; k++) value[k] = 1'b1;
    return value;
  endfunction

  function automatic bit crosses(logic [63:0] va, int size);
    return int'(va[2:0]) + (1 << size) > 8;
  endfunction

  function automatic logic [15:0] window_mask(logic [63:0] va, int size);
    logic [15:0] ones;
    ones = 16'((1 << (1 << size)) - 1);
    return ones << va[2:0];
  endfunction

  function automatic logic [63:0] upper_va(logic [63:0] va);
    return {va[63:3], 3'b000} + 64'd8;
  endfunction

  typedef struct {
    int outcome;
    logic [63:0] data;
    int fwd_sq;
    int reason;
    logic [7:0] event_id;
    int cause;
    logic [63:0] tval;
  } load_t;

  // WHOLE LOAD, by the priority of the interface and the unit note
  function automatic load_t combine(bit split, logic [63:0] va, int size, bit sign, half_t lower,
                                    half_t upper);
    load_t load;
    half_t last;
    load = '{default: 0};
    last = split ? upper : lower;
    if (split && lower.except) begin
      load.outcome = OUT_EXCEPT;
      load.cause = lower.cause;
      load.tval = va;
    end else if (split && lower.replay) begin
      load.outcome  = OUT_REPLAY;
      load.reason   = lower.reason;
      load.event_id = lower.event_id;
    end else if (last.except) begin
      load.outcome = OUT_EXCEPT;
      load.cause = last.cause;
      load.tval = split ? upper_va(va) : va;
    end else if (last.replay) begin
      load.outcome  = OUT_REPLAY;
      load.reason   = last.reason;
      load.event_id = last.event_id;
    end else begin
      logic [127:0] window;
      window = split ? {upper.word, lower.word} : {64'h0, lower.word};
      load.data = extract(window, int'(va[2:0]), size, sign);
      if (split && lower.fwd_sq) begin
        load.outcome = OUT_FWD_SQ;
        load.fwd_sq  = lower.sq;
      end else if (last.fwd_sq) begin
        load.outcome = OUT_FWD_SQ;
        load.fwd_sq  = last.sq;
      end else if ((split && lower.fwd_sb) || last.fwd_sb) load.outcome = OUT_FWD_SB;
      else load.outcome = OUT_HIT;
    end
    return load;
  endfunction

endpackage
