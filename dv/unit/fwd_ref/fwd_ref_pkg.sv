// Store-to-load forwarding reference over a byte-level image of the SQ and the store buffer.
package fwd_ref_pkg;

  // ENCODINGS
  localparam int OUT_HIT = 0;
  localparam int OUT_FWD_SQ = 1;
  localparam int OUT_FWD_SB = 2;
  localparam int OUT_REPLAY = 3;
  localparam int RPL_NONE = 0;
  localparam int RPL_STDATA = 3;
  localparam int RPL_PARTIAL = 4;
  localparam int RPL_ATOMIC = 5;
  localparam int KIND_STORE = 1;
  localparam int KIND_FENCE = 2;
  localparam int KIND_LR = 3;
  localparam int KIND_SC = 4;
  localparam int KIND_AMO = 5;

  // A store is older than a load when the ROB distance from the load back to it is 1 to 127.
  function automatic bit rob_older(bit [7:0] store_rob, bit [7:0] load_rob);
    bit [7:0] distance;
    distance = load_rob - store_rob;
    return distance != 8'd0 && !distance[7];
  endfunction

  // SQ ENTRY
  // Byte k of the store lies at page offset (offset + k) mod 4096. Bytes past the first
  // doubleword form the second half, which has its own frame and PA-valid bit.
  class sq_store;
    bit        valid;
    bit        has_fields;  // allocated, or freed and not yet allocated again
    bit        committed;
    longint    seq;  // allocation order, which is program order within a thread
    int        thread;
    bit [ 7:0] rob;
    int        kind;
    bit        offv;
    bit [11:0] offset;
    int        size;
    bit        pav                                                            [2];
    bit [27:0] frame                                                          [2];
    bit        datav;
    bit [63:0] data;

    function sq_store copy();
      sq_store c;
      c = new;
      c.valid = valid;
      c.has_fields = has_fields;
      c.committed = committed;
      c.seq = seq;
      c.thread = thread;
      c.rob = rob;
      c.kind = kind;
      c.offv = offv;
      c.offset = offset;
      c.size = size;
      c.pav = pav;
      c.frame = frame;
      c.datav = datav;
      c.data = data;
      return c;
    endfunction

    function int half_of(int k);
      return (offset[2:0] + k) >= 8;
    endfunction

    function bit [11:0] byte_offset(int k);
      return offset + 12'(k);
    endfunction

    // Store byte at a page offset, or -1
    function int byte_at(bit [11:0] page_offset);
      for (int k = 0; k < size; k++) if (byte_offset(k) == page_offset) return k;
      return -1;
    endfunction

    function bit [7:0] mask(int h);
      bit [7:0] m;
      m = '0;
      for (int k = 0; k < size; k++) if (half_of(k) == h) m[(offset[2:0]+k)%8] = 1'b1;
      return m;
    endfunction
  endclass

  // STORE BUFFER ENTRY
  class sb_line;
    bit        valid;
    int        thread;
    bit [33:0] line;
    bit [63:0] mask;
    bit [ 7:0] data                                   [64];
    bit        atomic;
    bit        open;  // takes more stores of its line
    bit [ 7:0] rob;
    int        age;  // larger is younger

    function sb_line copy();
      sb_line c;
      c = new;
      c.valid = valid;
      c.thread = thread;
      c.line = line;
      c.mask = mask;
      c.data = data;
      c.atomic = atomic;
      c.open = open;
      c.rob = rob;
      c.age = age;
      return c;
    endfunction
  endclass

  // One cycle's view of both structures
  class image;
    sq_store sq[];
    sb_line  sb[];

    function new(int sq_entries, int sb_entries);
      sq = new[sq_entries];
      sb = new[sb_entries];
      foreach (sq[i]) sq[i] = new;
      foreach (sb[i]) sb[i] = new;
    endfunction

    function image copy();
      image c;
      c = new(0, 0);
      c.sq = new[sq.size()];
      c.sb = new[sb.size()];
      foreach (sq[i]) c.sq[i] = sq[i].copy();
      foreach (sb[i]) c.sb[i] = sb[i].copy();
      return c;
    endfunction
  endclass

  // ACCESS AND RESULT
  typedef struct {
    bit        valid;
    int        thread;
    bit [7:0]  rob;
    bit [8:0]  word;
    bit [7:0]  mask;
    bit [2:0]  addr;
    int        size_log2;
    bit        sign;
    bit [27:0] frame;
    int        half;         // 0 or 1 of a split load, 0 otherwise
    bit        split;
    int        load_id;
    bit        after_reset;  // presented in the first cycle after a reset
  } access_t;

  typedef struct {
    bit        valid;
    int        outcome;
    int        reason;
    int        sq_index;
    bit [7:0]  rob;
    bit [63:0] word;
    bit [63:0] data;
    // for coverage
    int        candidates;
    int        sb_index;
    bit        deciding_half;
    bit        pending_ignored;
    bit        other_thread_overlap;
    bit        fence_overlap;
    bit        committed_by_flag;  // deciding store is older only through its committed bit
    bit        committed;  // deciding SQ store is committed at stage 3
  } result_t;

  // Load value from a 16-byte window, as the write-back extracts it
  function automatic bit [63:0] extract(bit [127:0] window, bit [2:0] addr, int size_log2,
                                        bit sign);
    bit [63:0] value;
    int bytes;
    bytes = 1 << size_log2;
    value = window >> (8 * addr);
    if (bytes < 8) begin
      value &= (64'd1 << (8 * bytes)) - 1;
      if (sign && value[8*bytes-1]) value |= ~((64'd1 << (8 * bytes)) - 1);
    end
    return value;
  endfunction

  // REFERENCE
  // Candidates come from the stage 2 view, frames, data and PA-valid bits from the stage 3 view.
  function automatic result_t lookup(access_t a, image s2, image s3);
    result_t r;
    int best;
    int best_half;
    int hit_half[];
    bit [11:0] page_offset;
    bit any_byte;
    bit covered;

    r.valid = 1;
    r.outcome = OUT_HIT;
    r.reason = RPL_NONE;
    r.sq_index = 0;
    r.rob = '0;
    r.word = '0;
    r.candidates = 0;
    r.sb_index = -1;
    r.deciding_half = 0;
    r.pending_ignored = 0;
    r.other_thread_overlap = 0;
    r.fence_overlap = 0;
    r.committed_by_flag = 0;
    r.committed = 0;

    // store queue
    best = -1;
    best_half = 0;
    hit_half = new[s2.sq.size()];
    foreach (s2.sq[i]) begin
      sq_store e;
      e = s2.sq[i];
      hit_half[i] = -1;
      if (!e.valid || !e.offv) continue;
      if (e.kind == KIND_FENCE) begin
        for (int b = 0; b < 8; b++)
        if (a.mask[b] && e.byte_at({a.word, 3'(b)}) >= 0) r.fence_overlap = 1;
        continue;
      end
      any_byte = 0;
      for (int b = 0; b < 8; b++) begin
        int k;
        if (!a.mask[b]) continue;
        page_offset = {a.word, 3'(b)};
        k = e.byte_at(page_offset);
        if (k >= 0) begin
          any_byte = 1;
          hit_half[i] = e.half_of(k);
        end
      end
      if (!any_byte) continue;
      if (e.thread != a.thread) begin
        r.other_thread_overlap = 1;
        continue;
      end
      if (!e.committed && !rob_older(e.rob, a.rob)) continue;
      r.candidates++;
      if (!s3.sq[i].pav[hit_half[i]] || s3.sq[i].frame[hit_half[i]] != a.frame) begin
        if (!s3.sq[i].pav[hit_half[i]]) r.pending_ignored = 1;
        continue;
      end
      if (best < 0 || e.seq > s2.sq[best].seq) begin
        best = i;
        best_half = hit_half[i];
      end
    end

    if (best >= 0) begin
      sq_store e2;
      sq_store e3;
      e2 = s2.sq[best];
      e3 = s3.sq[best];
      r.sq_index = best;
      r.rob = e3.rob;
      r.committed_by_flag = e2.committed && !rob_older(e2.rob, a.rob);
      r.committed = e3.committed;
      r.deciding_half = best_half;
      covered = 1;
      for (int b = 0; b < 8; b++) if (a.mask[b] && e2.byte_at({a.word, 3'(b)}) < 0) covered = 0;
      if (e3.kind == KIND_LR || e3.kind == KIND_SC || e3.kind == KIND_AMO) begin
        r.outcome = OUT_REPLAY;
        r.reason  = RPL_ATOMIC;
      end else if (!covered) begin
        r.outcome = OUT_REPLAY;
        r.reason  = RPL_PARTIAL;
      end else if (!e3.datav) begin
        r.outcome = OUT_REPLAY;
        r.reason  = RPL_STDATA;
      end else begin
        r.outcome = OUT_FWD_SQ;
        for (int b = 0; b < 8; b++)
        if (a.mask[b]) r.word[8*b+:8] = e3.data[8*e3.byte_at({a.word, 3'(b)})+:8];
      end
    end else begin

      // store buffer, only without a confirmed SQ store
      foreach (s2.sb[i]) begin
        sb_line c2;
        sb_line c3;
        c2 = s2.sb[i];
        c3 = s3.sb[i];
        if (!c2.valid || c2.thread != a.thread || c2.line[5:0] != a.word[8:3]) continue;
        if ((c2.mask[8*a.word[2:0]+:8] & a.mask) == 0) continue;
        if (!c3.valid || c3.thread != a.thread || c3.line != {a.frame, a.word[8:3]}) continue;
        if ((c3.mask[8*a.word[2:0]+:8] & a.mask) == 0) continue;
        if (best < 0 || c3.age > s3.sb[best].age) best = i;
      end
      if (best >= 0) begin
        sb_line c3;
        c3 = s3.sb[best];
        r.sb_index = best;
        r.rob = c3.rob;
        if (c3.atomic) begin
          r.outcome = OUT_REPLAY;
          r.reason  = RPL_ATOMIC;
        end else if ((c3.mask[8*a.word[2:0]+:8] & a.mask) != a.mask) begin
          r.outcome = OUT_REPLAY;
          r.reason  = RPL_PARTIAL;
        end else begin
          r.outcome = OUT_FWD_SB;
          for (int b = 0; b < 8; b++) if (a.mask[b]) r.word[8*b+:8] = c3.data[8*a.word[2:0]+b];
        end
      end
    end

    r.data = extract({64'd0, r.word}, a.addr, a.size_log2, a.sign);
    return r;
  endfunction

endpackage
