// Directed forwarding cases against a byte-level model of the forwarding rules.
module tb;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam int N = SQ_ENTRIES;
  localparam int IW = LK_SQ_IDX_W;
  localparam int B = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // LOAD PORTS
  logic [1:0] fwd_ld_valid_s2;
  logic [1:0] fwd_ld_thread_s2;
  logic [15:0] fwd_ld_rob_s2;
  logic [17:0] fwd_ld_word_s2;
  logic [15:0] fwd_ld_mask_s2;
  logic [55:0] fwd_ld_frame_s3;
  wire [1:0] fwd_valid_s4;
  wire [5:0] fwd_outcome_s4;
  wire [5:0] fwd_reason_s4;
  wire [2*IW-1:0] fwd_sq_s4;
  wire [15:0] fwd_rob_s4;
  wire [1:0] fwd_committed_s4;
  wire [127:0] fwd_word_s4;

  // SQ IMAGE
  bit s_valid[N];
  bit s_thread[N];
  bit [2:0] s_kind[N];
  bit [7:0] s_rob[N];
  bit s_committed[N];
  bit s_offv[N];
  bit [11:0] s_offset[N];
  bit [1:0] s_size[N];
  bit s_pav0[N];
  bit s_pav1[N];
  bit [27:0] s_frame0[N];
  bit [27:0] s_frame1[N];
  bit s_datav[N];
  bit [63:0] s_data[N];
  int s_seq[N];

  // STORE BUFFER IMAGE
  bit b_valid[B];
  bit b_thread[B];
  bit [33:0] b_line[B];
  bit [63:0] b_mask[B];
  bit [511:0] b_data[B];
  bit b_atomic[B];
  bit [7:0] b_rob[B];
  int b_seq[B];

  logic [N-1:0] sq_fwd_valid;
  logic [N-1:0] sq_fwd_thread;
  logic [N*3-1:0] sq_fwd_kind;
  logic [N*8-1:0] sq_fwd_rob;
  logic [N-1:0] sq_fwd_committed;
  logic [N-1:0] sq_fwd_offv;
  logic [N*9-1:0] sq_fwd_word;
  logic [N*3-1:0] sq_fwd_lane;
  logic [N*8-1:0] sq_fwd_mask0;
  logic [N*8-1:0] sq_fwd_mask1;
  logic [N-1:0] sq_fwd_pav0;
  logic [N-1:0] sq_fwd_pav1;
  logic [N*28-1:0] sq_fwd_frame0;
  logic [N*28-1:0] sq_fwd_frame1;
  logic [N-1:0] sq_fwd_datav;
  logic [N*64-1:0] sq_fwd_data;
  logic [N*N-1:0] sq_fwd_younger;
  logic [B-1:0] sb_fwd_valid;
  logic [B-1:0] sb_fwd_thread;
  logic [B*34-1:0] sb_fwd_line;
  logic [B*64-1:0] sb_fwd_mask;
  logic [B*512-1:0] sb_fwd_data;
  logic [B-1:0] sb_fwd_atomic;
  logic [B*8-1:0] sb_fwd_rob;
  logic [B*B-1:0] sb_fwd_younger;

  function automatic void masks_of(bit [11:0] offset, bit [1:0] size, output bit [7:0] mask0,
                                   output bit [7:0] mask1);
    int position;
    mask0 = '0;
    mask1 = '0;
    for (int k = 0; k < (1 << size); k++) begin
      position = int'(offset[2:0]) + k;
      if (position < 8) mask0[position] = 1'b1;
      else mask1[position-8] = 1'b1;
    end
  endfunction

  always_comb begin
    for (int i = 0; i < N; i++) begin
      bit [7:0] mask0;
      bit [7:0] mask1;
      masks_of(s_offset[i], s_size[i], mask0, mask1);
      sq_fwd_valid[i] = s_valid[i];
      sq_fwd_thread[i] = s_thread[i];
      sq_fwd_kind[i*3+:3] = s_kind[i];
      sq_fwd_rob[i*8+:8] = s_rob[i];
      sq_fwd_committed[i] = s_committed[i];
      sq_fwd_offv[i] = s_offv[i];
      sq_fwd_word[i*9+:9] = s_offset[i][11:3];
      sq_fwd_lane[i*3+:3] = s_offset[i][2:0];
      sq_fwd_mask0[i*8+:8] = mask0;
      sq_fwd_mask1[i*8+:8] = mask1;
      sq_fwd_pav0[i] = s_pav0[i];
      sq_fwd_pav1[i] = s_pav1[i];
      sq_fwd_frame0[i*28+:28] = s_frame0[i];
      sq_fwd_frame1[i*28+:28] = s_frame1[i];
      sq_fwd_datav[i] = s_datav[i];
      sq_fwd_data[i*64+:64] = s_data[i];
      for (int j = 0; j < N; j++) sq_fwd_younger[i*N+j] = s_seq[i] > s_seq[j];
    end
    for (int e = 0; e < B; e++) begin
      sb_fwd_valid[e] = b_valid[e];
      sb_fwd_thread[e] = b_thread[e];
      sb_fwd_line[e*34+:34] = b_line[e];
      sb_fwd_mask[e*64+:64] = b_mask[e];
      sb_fwd_data[e*512+:512] = b_data[e];
      sb_fwd_atomic[e] = b_atomic[e];
      sb_fwd_rob[e*8+:8] = b_rob[e];
      for (int f = 0; f < B; f++) sb_fwd_younger[e*B+f] = b_seq[e] > b_seq[f];
    end
  end

  lk_fwd #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fwd_ld_valid_s2 (fwd_ld_valid_s2),
      .fwd_ld_thread_s2(fwd_ld_thread_s2),
      .fwd_ld_rob_s2   (fwd_ld_rob_s2),
      .fwd_ld_word_s2  (fwd_ld_word_s2),
      .fwd_ld_mask_s2  (fwd_ld_mask_s2),
      .fwd_ld_frame_s3 (fwd_ld_frame_s3),
      .sq_fwd_valid    (sq_fwd_valid),
      .sq_fwd_thread   (sq_fwd_thread),
      .sq_fwd_kind     (sq_fwd_kind),
      .sq_fwd_rob      (sq_fwd_rob),
      .sq_fwd_committed(sq_fwd_committed),
      .sq_fwd_offv     (sq_fwd_offv),
      .sq_fwd_word     (sq_fwd_word),
      .sq_fwd_lane     (sq_fwd_lane),
      .sq_fwd_mask0    (sq_fwd_mask0),
      .sq_fwd_mask1    (sq_fwd_mask1),
      .sq_fwd_pav0     (sq_fwd_pav0),
      .sq_fwd_pav1     (sq_fwd_pav1),
      .sq_fwd_frame0   (sq_fwd_frame0),
      .sq_fwd_frame1   (sq_fwd_frame1),
      .sq_fwd_datav    (sq_fwd_datav),
      .sq_fwd_data     (sq_fwd_data),
      .sq_fwd_younger  (sq_fwd_younger),
      .sb_fwd_valid    (sb_fwd_valid),
      .sb_fwd_thread   (sb_fwd_thread),
      .sb_fwd_line     (sb_fwd_line),
      .sb_fwd_mask     (sb_fwd_mask),
      .sb_fwd_data     (sb_fwd_data),
      .sb_fwd_atomic   (sb_fwd_atomic),
      .sb_fwd_rob      (sb_fwd_rob),
      .sb_fwd_younger  (sb_fwd_younger),
      .fwd_valid_s4    (fwd_valid_s4),
      .fwd_outcome_s4  (fwd_outcome_s4),
      .fwd_reason_s4   (fwd_reason_s4),
      .fwd_sq_s4       (fwd_sq_s4),
      .fwd_rob_s4      (fwd_rob_s4),
      .fwd_committed_s4(fwd_committed_s4),
      .fwd_word_s4     (fwd_word_s4)
  );

  // WRITE-BACK ALIGN
  logic [127:0] align_window;
  logic [2:0] align_addr;
  logic [1:0] align_size;
  logic align_signed;
  wire [63:0] align_value;

  lk_fwd_extract u_align (
      .window     (align_window),
      .addr       (align_addr),
      .size       (align_size),
      .signed_load(align_signed),
      .value      (align_value)
  );

  task automatic align(bit [127:0] window, bit [2:0] addr, bit [1:0] size, bit sign,
                       output bit [63:0] value);
    align_window = window;
    align_addr   = addr;
    align_size   = size;
    align_signed = sign;
    #1;
    value = align_value;
  endtask

  // REFERENCE
  typedef struct {
    int outcome;
    int reason;
    int sq;
    bit [7:0] rob;
    bit [63:0] word;
    bit committed;  // the deciding SQ store had committed
  } result_t;

  function automatic bit older(bit [7:0] first, bit [7:0] second);
    bit [7:0] distance;
    distance = second - first;
    return distance != 0 && distance < 128;
  endfunction

  // One access: the doubleword at page offset word*8 in frame, bytes in mask.
  function automatic result_t reference(bit thread, bit [7:0] rob, bit [8:0] word, bit [7:0] mask,
                                        bit [27:0] frame);
    result_t result;
    int decider;
    bit decider_half;
    result  = '{LK_OUT_HIT, 0, 0, 8'd0, 64'd0, 1'b0};
    decider = -1;
    for (int i = 0; i < N; i++) begin
      bit [7:0] mask0;
      bit [7:0] mask1;
      bit half;
      bit hit;
      if (!s_valid[i] || !s_offv[i] || s_thread[i] != thread || s_kind[i] == LK_KIND_FENCE)
        continue;
      if (!s_committed[i] && !older(s_rob[i], rob)) continue;
      masks_of(s_offset[i], s_size[i], mask0, mask1);
      hit = 0;
      if (s_offset[i][11:3] == word && (mask0 & mask)) begin
        half = 0;
        hit  = s_pav0[i] && s_frame0[i] == frame;
      end else if (9'(s_offset[i][11:3] + 9'd1) == word && (mask1 & mask)) begin
        half = 1;
        hit  = s_pav1[i] && s_frame1[i] == frame;
      end
      if (hit && (decider < 0 || s_seq[i] > s_seq[decider])) begin
        decider = i;
        decider_half = half;
      end
    end
    if (decider >= 0) begin
      bit [7:0] mask0;
      bit [7:0] mask1;
      bit [7:0] covered;
      masks_of(s_offset[decider], s_size[decider], mask0, mask1);
      covered = decider_half ? mask1 : mask0;
      result.sq = decider;
      result.rob = s_rob[decider];
      result.committed = s_committed[decider];
      if (s_kind[decider] != LK_KIND_STORE) begin
        result.outcome = LK_OUT_REPLAY;
        result.reason  = LK_RPL_ATOMIC;
      end else if ((covered & mask) != mask) begin
        result.outcome = LK_OUT_REPLAY;
        result.reason  = LK_RPL_PARTIAL;
      end else if (!s_datav[decider]) begin
        result.outcome = LK_OUT_REPLAY;
        result.reason  = LK_RPL_STDATA;
      end else begin
        result.outcome = LK_OUT_FWD_SQ;
        for (int k = 0; k < 8; k++) begin
          int lane;
          lane = (int'(s_offset[decider][2:0]) + k) % 8;
          if (mask[lane]) result.word[8*lane+:8] = s_data[decider][8*k+:8];
        end
      end
      return result;
    end
    for (int e = 0; e < B; e++) begin
      if (!b_valid[e] || b_thread[e] != thread) continue;
      if (b_line[e] != {frame, word[8:3]}) continue;
      if (!(b_mask[e][8*word[2:0]+:8] & mask)) continue;
      if (decider < 0 || b_seq[e] > b_seq[decider]) decider = e;
    end
    if (decider >= 0) begin
      result.rob = b_rob[decider];
      if (b_atomic[decider]) begin
        result.outcome = LK_OUT_REPLAY;
        result.reason  = LK_RPL_ATOMIC;
      end else if ((b_mask[decider][8*word[2:0]+:8] & mask) != mask) begin
        result.outcome = LK_OUT_REPLAY;
        result.reason  = LK_RPL_PARTIAL;
      end else begin
        result.outcome = LK_OUT_FWD_SB;
        for (int lane = 0; lane < 8; lane++)
        if (mask[lane]) result.word[8*lane+:8] = b_data[decider][64*word[2:0]+8*lane+:8];
      end
    end
    return result;
  endfunction

  function automatic bit [63:0] extend(bit [127:0] window, bit [2:0] addr, bit [1:0] size,
                                       bit sign);
    bit [127:0] shifted;
    bit [63:0] value;
    int bytes;
    shifted = window >> (8 * addr);
    bytes   = 1 << size;
    value   = shifted[63:0];
    if (bytes < 8) begin
      value = value & ((64'd1 << (8 * bytes)) - 1);
      if (sign && value[8*bytes-1]) value = value | ~((64'd1 << (8 * bytes)) - 1);
    end
    return value;
  endfunction

  // DRIVER AND CHECKS
  int errors;
  int checks;
  int outcome_seen[8];

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic idle();
    fwd_ld_valid_s2 = '0;
    fwd_ld_thread_s2 = '0;
    fwd_ld_rob_s2 = '0;
    fwd_ld_word_s2 = '0;
    fwd_ld_mask_s2 = '0;
  endtask

  task automatic drive(int pipe, bit thread, bit [7:0] rob, bit [8:0] word, bit [7:0] mask);
    fwd_ld_valid_s2[pipe] = 1'b1;
    fwd_ld_thread_s2[pipe] = thread;
    fwd_ld_rob_s2[pipe*8+:8] = rob;
    fwd_ld_word_s2[pipe*9+:9] = word;
    fwd_ld_mask_s2[pipe*8+:8] = mask;
  endtask

  task automatic compare(int pipe, result_t expected, string name);
    int outcome;
    outcome = fwd_outcome_s4[pipe*3+:3];
    checks++;
    outcome_seen[outcome]++;
    if (fwd_valid_s4[pipe] !== 1'b1) fail($sformatf("%s: no stage 4 result", name));
    if (outcome != expected.outcome || fwd_reason_s4[pipe*3+:3] != expected.reason ||
        fwd_rob_s4[pipe*8+:8] !== expected.rob || fwd_word_s4[pipe*64+:64] !== expected.word ||
        (expected.outcome != LK_OUT_FWD_SB && fwd_sq_s4[pipe*IW+:IW] != expected.sq) ||
        (expected.outcome == LK_OUT_FWD_SB && fwd_sq_s4[pipe*IW+:IW] != 0) ||
        (expected.outcome == LK_OUT_FWD_SQ && fwd_committed_s4[pipe] !== expected.committed))
      fail($sformatf(
           "%s: outcome %0d reason %0d sq %0d rob %h word %h, expected %0d %0d %0d %h %h",
           name,
           outcome,
           fwd_reason_s4[pipe*3+:3],
           fwd_sq_s4[pipe*IW+:IW],
           fwd_rob_s4[pipe*8+:8],
           fwd_word_s4[pipe*64+:64],
           expected.outcome,
           expected.reason,
           expected.sq,
           expected.rob,
           expected.word
           ));
  endtask

  function automatic bit [7:0] load_mask(bit [11:0] offset, bit [1:0] size, bit half);
    bit [7:0] mask0;
    bit [7:0] mask1;
    masks_of(offset, size, mask0, mask1);
    return half ? mask1 : mask0;
  endfunction

  // Whole load on one pipe, with its value as the write-back aligns it
  task automatic load(int pipe, bit thread, bit [7:0] rob, bit [11:0] offset, bit [1:0] size,
                      bit sign, bit [27:0] frame, string name, output result_t expected,
                      output bit [63:0] value);
    bit [7:0] mask;
    mask = load_mask(offset, size, 0);
    expected = reference(thread, rob, offset[11:3], mask, frame);
    @(negedge clk);
    idle();
    drive(pipe, thread, rob, offset[11:3], mask);
    @(negedge clk);
    idle();
    fwd_ld_frame_s3[pipe*28+:28] = frame;
    @(negedge clk);
    compare(pipe, expected, name);
    align({64'd0, fwd_word_s4[pipe*64+:64]}, offset[2:0], size, sign, value);
    if (expected.outcome == LK_OUT_FWD_SQ || expected.outcome == LK_OUT_FWD_SB) begin
      if (value !== extend({64'd0, expected.word}, offset[2:0], size, sign))
        fail($sformatf(
             "%s: value %h expected %h",
             name,
             value,
             extend(
                 {64'd0, expected.word}, offset[2:0], size, sign
             )
             ));
    end else if (value !== 64'd0) begin
      fail($sformatf("%s: value %h without forwarding", name, value));
    end
  endtask

  // Split load in two consecutive slots, merged with the given L1 doublewords
  task automatic split_load(int pipe, bit thread, bit [7:0] rob, bit [11:0] offset, bit [1:0] size,
                            bit sign, bit [27:0] frame0, bit [27:0] frame1, bit [63:0] cache0,
                            bit [63:0] cache1, string name, output result_t expected0,
                            output result_t expected1, output bit [63:0] value);
    bit [7:0] mask0;
    bit [7:0] mask1;
    bit [8:0] word1;
    bit [63:0] half_word[2];
    bit [63:0] expected_bytes[2];
    masks_of(offset, size, mask0, mask1);
    word1 = offset[11:3] + 9'd1;
    expected0 = reference(thread, rob, offset[11:3], mask0, frame0);
    expected1 = reference(thread, rob, word1, mask1, frame1);
    @(negedge clk);
    idle();
    drive(pipe, thread, rob, offset[11:3], mask0);
    @(negedge clk);
    idle();
    drive(pipe, thread, rob, word1, mask1);
    fwd_ld_frame_s3[pipe*28+:28] = frame0;
    @(negedge clk);
    idle();
    fwd_ld_frame_s3[pipe*28+:28] = frame1;
    compare(pipe, expected0, {name, " half 0"});
    half_word[0] = (expected0.outcome == LK_OUT_FWD_SQ || expected0.outcome == LK_OUT_FWD_SB) ?
        fwd_word_s4[pipe*64+:64] : cache0;
    @(negedge clk);
    compare(pipe, expected1, {name, " half 1"});
    half_word[1] = (expected1.outcome == LK_OUT_FWD_SQ || expected1.outcome == LK_OUT_FWD_SB) ?
        fwd_word_s4[pipe*64+:64] : cache1;
    align({half_word[1], half_word[0]}, offset[2:0], size, sign, value);
    expected_bytes[0] = (expected0.outcome == LK_OUT_FWD_SQ || expected0.outcome == LK_OUT_FWD_SB) ?
        expected0.word : cache0;
    expected_bytes[1] = (expected1.outcome == LK_OUT_FWD_SQ || expected1.outcome == LK_OUT_FWD_SB) ?
        expected1.word : cache1;
    if (value !== extend({expected_bytes[1], expected_bytes[0]}, offset[2:0], size, sign))
      fail($sformatf(
           "%s: merged value %h expected %h",
           name,
           value,
           extend(
               {expected_bytes[1], expected_bytes[0]}, offset[2:0], size, sign
           )
           ));
  endtask

  // IMAGE SETUP
  int seq_counter;

  // Case entries are given for the default size and folded into smaller queues.
  function automatic int slot(int entry);
    return entry % N;
  endfunction

  task automatic clear_images();
    for (int i = 0; i < N; i++) begin
      s_valid[i] = 0;
      s_committed[i] = 0;
      s_offv[i] = 0;
      s_pav0[i] = 0;
      s_pav1[i] = 0;
      s_datav[i] = 0;
      s_seq[i] = 0;
    end
    for (int e = 0; e < B; e++) begin
      b_valid[e] = 0;
      b_atomic[e] = 0;
      b_seq[e] = 0;
    end
  endtask

  task automatic add_store(int entry, bit thread, bit [2:0] kind, bit [7:0] rob, bit [11:0] offset,
                           bit [1:0] size, bit [27:0] frame0, bit [27:0] frame1, bit datav,
                           bit [63:0] data);
    entry = slot(entry);
    s_valid[entry] = 1;
    s_thread[entry] = thread;
    s_kind[entry] = kind;
    s_rob[entry] = rob;
    s_offv[entry] = 1;
    s_offset[entry] = offset;
    s_size[entry] = size;
    s_pav0[entry] = 1;
    s_pav1[entry] = 1;
    s_frame0[entry] = frame0;
    s_frame1[entry] = frame1;
    s_datav[entry] = datav;
    s_data[entry] = data;
    s_seq[entry] = ++seq_counter;
  endtask

  task automatic add_line(int entry, bit thread, bit [33:0] line, bit [63:0] mask, bit [511:0] data,
                          bit atomic, bit [7:0] rob);
    b_valid[entry] = 1;
    b_thread[entry] = thread;
    b_line[entry] = line;
    b_mask[entry] = mask;
    b_data[entry] = data;
    b_atomic[entry] = atomic;
    b_rob[entry] = rob;
    b_seq[entry] = ++seq_counter;
  endtask

  function automatic void expect_outcome(result_t got, int outcome, int reason, string name);
    if (got.outcome != outcome || got.reason != reason)
      $error(
          "%s: reference gives %0d/%0d, the case needs %0d/%0d",
          name,
          got.outcome,
          got.reason,
          outcome,
          reason
      );
  endfunction

  // CASES
  localparam bit [27:0] FRAME_A = 28'h0123456;
  localparam bit [27:0] FRAME_B = 28'h0abcdef;

  result_t r0;
  result_t r1;
  bit [63:0] value;

  task automatic sizes_and_alignments();
    int forwards;
    int partials;
    forwards = 0;
    partials = 0;
    for (int store_size = 0; store_size < 4; store_size++) begin
      for (int store_offset = 0; store_offset + (1 << store_size) <= 8; store_offset++) begin
        for (int load_size = 0; load_size < 4; load_size++) begin
          for (int load_offset = 0; load_offset + (1 << load_size) <= 8; load_offset++) begin
            clear_images();
            add_store(5, 0, LK_KIND_STORE, 8'h40, 12'h238 + 12'(store_offset), 2'(store_size),
                      FRAME_A, FRAME_A, 1, {$urandom, $urandom});
            load(load_offset % 2, 0, 8'h41, 12'h238 + 12'(load_offset), 2'(load_size), 1'($urandom),
                 FRAME_A, $sformatf(
                 "store %0d@%0d load %0d@%0d",
                 1 << store_size,
                 store_offset,
                 1 << load_size,
                 load_offset
                 ), r0, value);
            if (r0.outcome == LK_OUT_FWD_SQ) forwards++;
            if (r0.reason == LK_RPL_PARTIAL) partials++;
            if (load_offset >= store_offset &&
                load_offset + (1 << load_size) <= store_offset + (1 << store_size))
              expect_outcome(r0, LK_OUT_FWD_SQ, 0, "cover");
          end
        end
      end
    end
    if (forwards == 0 || partials == 0) fail("sizes and alignments: no forward or no partial");
  endtask

  task automatic sign_extension();
    bit [63:0] expected[8];
    string names[8];
    expected = '{
        64'hffffffffffffff80,
        64'h80,
        64'hffffffffffff8180,
        64'h8180,
        64'hffffffff83828180,
        64'h83828180,
        64'h8786858483828180,
        64'h8786858483828180
    };
    clear_images();
    add_store(9, 1, LK_KIND_STORE, 8'h10, 12'h100, 2'd3, FRAME_A, FRAME_A, 1, 64'h8786858483828180);
    for (int size = 0; size < 4; size++) begin
      for (int sign = 1; sign >= 0; sign--) begin
        load(0, 1, 8'h11, 12'h100, 2'(size), 1'(sign), FRAME_A, "sign extension", r0, value);
        if (value !== expected[2*size+(1-sign)])
          fail($sformatf("sign extension size %0d signed %0d: %h", size, sign, value));
      end
    end
    // Sub-word in the middle of the doubleword
    load(1, 1, 8'h11, 12'h105, 2'd0, 1'b1, FRAME_A, "signed byte 5", r0, value);
    if (value !== 64'hffffffffffffff85) fail($sformatf("signed byte 5: %h", value));
    load(1, 1, 8'h11, 12'h106, 2'd1, 1'b0, FRAME_A, "unsigned half 6", r0, value);
    if (value !== 64'h8786) fail($sformatf("unsigned half 6: %h", value));
  endtask

  task automatic youngest_of_several();
    clear_images();
    add_store(3, 0, LK_KIND_STORE, 8'h10, 12'h400, 2'd3, FRAME_A, FRAME_A, 1, 64'h1111111111111111);
    add_store(17, 0, LK_KIND_STORE, 8'h20, 12'h400, 2'd3, FRAME_A, FRAME_A, 1,
              64'h2222222222222222);
    add_store(1, 0, LK_KIND_STORE, 8'h30, 12'h400, 2'd3, FRAME_A, FRAME_A, 1, 64'h3333333333333333);
    load(0, 0, 8'h25, 12'h400, 2'd3, 0, FRAME_A, "youngest older of three", r0, value);
    if (value !== 64'h2222222222222222 || r0.sq != slot(17)) fail("youngest older of three");
    load(1, 0, 8'h35, 12'h400, 2'd3, 0, FRAME_A, "youngest of three", r0, value);
    if (value !== 64'h3333333333333333) fail("youngest of three");
    load(0, 0, 8'h15, 12'h404, 2'd2, 0, FRAME_A, "only the oldest is older", r0, value);
    if (value !== 64'h11111111) fail("only the oldest is older");
    load(0, 0, 8'h05, 12'h400, 2'd3, 0, FRAME_A, "all younger", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "all younger");

    // ROB ids across the wrap
    clear_images();
    add_store(30, 1, LK_KIND_STORE, 8'hf0, 12'h080, 2'd2, FRAME_B, FRAME_B, 1, 64'haaaaaaaa);
    add_store(31, 1, LK_KIND_STORE, 8'hfa, 12'h080, 2'd2, FRAME_B, FRAME_B, 1, 64'hbbbbbbbb);
    add_store(2, 1, LK_KIND_STORE, 8'h05, 12'h080, 2'd2, FRAME_B, FRAME_B, 1, 64'hcccccccc);
    load(1, 1, 8'h08, 12'h080, 2'd2, 0, FRAME_B, "youngest across the wrap", r0, value);
    if (value !== 64'hcccccccc) fail("youngest across the wrap");
    load(1, 1, 8'hfc, 12'h080, 2'd2, 0, FRAME_B, "older across the wrap", r0, value);
    if (value !== 64'hbbbbbbbb) fail("older across the wrap");

    // The youngest decides even when it covers less than an older store
    clear_images();
    add_store(7, 0, LK_KIND_STORE, 8'h50, 12'h200, 2'd3, FRAME_A, FRAME_A, 1, 64'h1);
    add_store(8, 0, LK_KIND_STORE, 8'h52, 12'h202, 2'd0, FRAME_A, FRAME_A, 1, 64'h2);
    load(0, 0, 8'h60, 12'h200, 2'd2, 0, FRAME_A, "youngest partial over older full", r0, value);
    expect_outcome(r0, LK_OUT_REPLAY, LK_RPL_PARTIAL, "youngest partial over older full");
    if (r0.rob != 8'h52) fail("partial names the youngest store");
    load(0, 0, 8'h60, 12'h204, 2'd2, 0, FRAME_A, "youngest does not overlap", r0, value);
    expect_outcome(r0, LK_OUT_FWD_SQ, 0, "youngest does not overlap");

    // A younger candidate in another frame is not confirmed, the older one forwards
    s_frame0[slot(8)] = FRAME_B;
    load(1, 0, 8'h60, 12'h200, 2'd2, 0, FRAME_A, "younger unconfirmed", r0, value);
    expect_outcome(r0, LK_OUT_FWD_SQ, 0, "younger unconfirmed");
    // PA still pending
    s_frame0[slot(8)] = FRAME_A;
    s_pav0[slot(8)]   = 0;
    load(1, 0, 8'h60, 12'h200, 2'd2, 0, FRAME_A, "younger PA pending", r0, value);
    expect_outcome(r0, LK_OUT_FWD_SQ, 0, "younger PA pending");
    s_pav0[slot(7)] = 0;
    load(1, 0, 8'h60, 12'h200, 2'd2, 0, FRAME_A, "all PA pending", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "all PA pending");
  endtask

  task automatic data_and_atomics();
    clear_images();
    add_store(11, 0, LK_KIND_STORE, 8'h70, 12'h318, 2'd3, FRAME_A, FRAME_A, 0, 64'h0);
    load(0, 0, 8'h71, 12'h31c, 2'd1, 0, FRAME_A, "no data", r0, value);
    expect_outcome(r0, LK_OUT_REPLAY, LK_RPL_STDATA, "no data");
    s_offset[slot(11)] = 12'h31c;
    s_size[slot(11)]   = 2'd0;
    load(0, 0, 8'h71, 12'h31c, 2'd1, 0, FRAME_A, "partial without data", r0, value);
    expect_outcome(r0, LK_OUT_REPLAY, LK_RPL_PARTIAL, "partial without data");
    for (int kind = LK_KIND_LR; kind <= LK_KIND_AMO; kind++) begin
      clear_images();
      add_store(12, 1, 3'(kind), 8'h70, 12'h320, 2'd3, FRAME_A, FRAME_A, 1, 64'h5);
      load(1, 1, 8'h71, 12'h324, 2'd2, 0, FRAME_A, "atomic in the SQ", r0, value);
      expect_outcome(r0, LK_OUT_REPLAY, LK_RPL_ATOMIC, "atomic in the SQ");
      if (r0.rob != 8'h70) fail("atomic names its ROB id");
    end
    clear_images();
    add_store(12, 1, LK_KIND_FENCE, 8'h70, 12'h320, 2'd3, FRAME_A, FRAME_A, 1, 64'h5);
    s_offv[slot(12)] = 0;
    load(1, 1, 8'h71, 12'h324, 2'd2, 0, FRAME_A, "fence", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "fence");
  endtask

  task automatic store_buffer();
    bit [511:0] line_data;
    line_data = {16{32'hdeadbeef}};
    for (int k = 0; k < 64; k++) line_data[8*k+:8] = 8'(k + 8'h40);

    // Fallback and youngest line entry
    clear_images();
    add_line(4, 0, {FRAME_A, 6'h05}, 64'h0000_00ff_ff00_0000, line_data, 0, 8'h20);
    add_line(9, 0, {FRAME_A, 6'h05}, 64'h0000_000f_0000_0000, {512{1'b1}}, 0, 8'h28);
    load(0, 0, 8'h40, 12'h158, 2'd3, 0, FRAME_A, "store buffer forward", r0, value);
    if (value !== 64'h5f5e5d5c5b5a5958) fail($sformatf("store buffer forward %h", value));
    load(0, 0, 8'h40, 12'h160, 2'd2, 0, FRAME_A, "store buffer youngest", r0, value);
    if (value !== 64'hffffffff || r0.rob != 8'h28) fail("store buffer youngest");
    load(1, 0, 8'h40, 12'h162, 2'd2, 0, FRAME_A, "store buffer partial", r0, value);
    expect_outcome(r0, LK_OUT_REPLAY, LK_RPL_PARTIAL, "store buffer partial");
    load(1, 0, 8'h40, 12'h160, 2'd2, 0, FRAME_B, "store buffer other frame", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "store buffer other frame");
    b_atomic[9] = 1;
    load(1, 0, 8'h40, 12'h160, 2'd2, 0, FRAME_A, "store buffer atomic", r0, value);
    expect_outcome(r0, LK_OUT_REPLAY, LK_RPL_ATOMIC, "store buffer atomic");

    // SQ overlap shadows the store buffer
    add_store(20, 0, LK_KIND_STORE, 8'h30, 12'h15a, 2'd0, FRAME_A, FRAME_A, 1, 64'h77);
    load(0, 0, 8'h40, 12'h158, 2'd3, 0, FRAME_A, "SQ partial over store buffer", r0, value);
    expect_outcome(r0, LK_OUT_REPLAY, LK_RPL_PARTIAL, "SQ partial over store buffer");
    load(0, 0, 8'h40, 12'h15a, 2'd0, 0, FRAME_A, "SQ byte over store buffer", r0, value);
    if (value !== 64'h77 || r0.outcome != LK_OUT_FWD_SQ) fail("SQ byte over store buffer");
    s_frame0[slot(20)] = FRAME_B;
    load(0, 0, 8'h40, 12'h15a, 2'd0, 0, FRAME_A, "unconfirmed SQ, store buffer decides", r0, value);
    if (value !== 64'h5a || r0.outcome != LK_OUT_FWD_SB)
      fail("unconfirmed SQ, store buffer decides");
  endtask

  // The store buffer changes between the load's stage 2 and stage 3. Stage 2 picks the
  // candidates and stage 3 only confirms them, so none of these may forward.
  task automatic store_buffer_changes();
    bit [511:0] data;
    for (int k = 0; k < 64; k++) data[8*k+:8] = 8'(k);
    for (int change = 0; change < 5; change++) begin
      result_t expected;
      clear_images();
      case (change)
        0: add_line(6, 0, {FRAME_A, 6'h21}, {64{1'b1}}, data, 0, 8'h11);
        1: add_line(6, 1, {FRAME_A, 6'h21}, {64{1'b1}}, data, 0, 8'h11);
        2: add_line(6, 0, {FRAME_A, 6'h22}, {64{1'b1}}, data, 0, 8'h11);
        3: add_line(6, 0, {FRAME_A, 6'h21}, 64'h0f00_0000_0000_0000, data, 0, 8'h11);
        default: add_line(6, 0, {FRAME_A, 6'h21}, {64{1'b1}}, data, 0, 8'h11);
      endcase
      if (change == 0) b_valid[6] = 0;
      expected = '{LK_OUT_HIT, 0, 0, 8'd0, 64'd0, 1'b0};
      @(negedge clk);
      idle();
      drive(0, 0, 8'h40, 9'(12'h878 >> 3), 8'hf0);
      @(negedge clk);
      idle();
      fwd_ld_frame_s3[27:0] = FRAME_A;
      case (change)
        0: b_valid[6] = 1;
        1: b_thread[6] = 0;
        2: b_line[6] = {FRAME_A, 6'h21};
        3: b_mask[6] = {64{1'b1}};
        default: b_mask[6] = 64'h0fff_ffff_ffff_ffff;
      endcase
      @(negedge clk);
      compare(0, expected, $sformatf("store buffer change %0d between stages 2 and 3", change));
    end
    // An entry that drains between the stages is not confirmed either
    clear_images();
    add_line(6, 0, {FRAME_A, 6'h21}, {64{1'b1}}, data, 0, 8'h11);
    @(negedge clk);
    idle();
    drive(1, 0, 8'h40, 9'(12'h878 >> 3), 8'hf0);
    @(negedge clk);
    idle();
    fwd_ld_frame_s3[55:28] = FRAME_A;
    b_valid[6] = 0;
    @(negedge clk);
    compare(1, '{LK_OUT_HIT, 0, 0, 8'd0, 64'd0, 1'b0}, "store buffer entry drained between stages");
  endtask

  task automatic cross_thread();
    clear_images();
    add_store(6, 1, LK_KIND_STORE, 8'h10, 12'h500, 2'd3, FRAME_A, FRAME_A, 1, 64'h99);
    add_line(2, 1, {FRAME_A, 6'h14}, {64{1'b1}}, {512{1'b1}}, 0, 8'h08);
    load(0, 0, 8'h20, 12'h500, 2'd3, 0, FRAME_A, "other thread store", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "other thread store");
    load(1, 1, 8'h20, 12'h500, 2'd3, 0, FRAME_A, "own thread store", r0, value);
    expect_outcome(r0, LK_OUT_FWD_SQ, 0, "own thread store");
    s_valid[slot(6)] = 0;
    load(0, 0, 8'h20, 12'h508, 2'd3, 0, FRAME_A, "other thread line", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "other thread line");
    load(0, 1, 8'h20, 12'h508, 2'd3, 0, FRAME_A, "own thread line", r0, value);
    expect_outcome(r0, LK_OUT_FWD_SB, 0, "own thread line");
  endtask

  task automatic page_crossing();
    // Load at 0xffc of page A, 8 bytes: half 1 lies in page B and forwards
    clear_images();
    add_store(14, 0, LK_KIND_STORE, 8'h60, 12'h000, 2'd2, FRAME_B, FRAME_B, 1, 64'hd4c3b2a1);
    split_load(0, 0, 8'h61, 12'hffc, 2'd3, 1'b0, FRAME_A, FRAME_B, 64'h1111_2222_3333_4444,
               64'h5555_6666_7777_8888, "page-crossing load, half 1 forwarded", r0, r1, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "page-crossing half 0");
    expect_outcome(r1, LK_OUT_FWD_SQ, 0, "page-crossing half 1");
    if (value !== 64'hd4c3b2a1_11112222) fail($sformatf("page-crossing merge %h", value));

    // The same load with half 0 forwarded from the store buffer and half 1 from the L1
    clear_images();
    add_line(3, 0, {FRAME_A, 6'h3f}, 64'hff00_0000_0000_0000, {
             8'h9a, 8'h9b, 8'h9c, 8'h9d, 8'h9e, 8'h9f, 8'ha0, 8'ha1, {448{1'b0}}}, 0, 8'h50);
    split_load(1, 0, 8'h61, 12'hffc, 2'd3, 1'b0, FRAME_A, FRAME_B, 64'h0, 64'h5555_6666_7777_8888,
               "page-crossing load, half 0 from the store buffer", r0, r1, value);
    expect_outcome(r0, LK_OUT_FWD_SB, 0, "store buffer half 0");
    if (value !== 64'h7777_8888_9a9b_9c9d) fail($sformatf("store buffer half merge %h", value));

    // A page-crossing store forwards its second frame to a load in the next page
    clear_images();
    add_store(15, 1, LK_KIND_STORE, 8'h30, 12'hffe, 2'd2, FRAME_A, FRAME_B, 1, 64'h44332211);
    load(0, 1, 8'h31, 12'h000, 2'd1, 0, FRAME_B, "page-crossing store, half 1", r0, value);
    if (value !== 64'h4433) fail($sformatf("page-crossing store half 1 %h", value));
    load(0, 1, 8'h31, 12'hffe, 2'd1, 0, FRAME_A, "page-crossing store, half 0", r0, value);
    if (value !== 64'h2211) fail($sformatf("page-crossing store half 0 %h", value));
    load(0, 1, 8'h31, 12'h000, 2'd1, 0, FRAME_A, "page-crossing store, wrong frame", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "page-crossing store, wrong frame");
    s_pav1[slot(15)] = 0;
    load(0, 1, 8'h31, 12'h000, 2'd1, 0, FRAME_B, "page-crossing store, half 1 pending", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "page-crossing store, half 1 pending");
    // Split load whose two halves both forward from one split store
    s_pav1[slot(15)] = 1;
    split_load(1, 1, 8'h31, 12'hffe, 2'd2, 1'b1, FRAME_A, FRAME_B, 64'h0, 64'h0,
               "split load from a split store", r0, r1, value);
    if (value !== 64'h44332211) fail($sformatf("split load from a split store %h", value));
  endtask

  // A store's S1 in cycle L+d writes the offset (visible from L+d+1) and its S2 in L+d+1
  // writes the PA (visible from L+d+2). The load's stage 2 is in cycle L.
  task automatic resolve_race();
    for (int d = -3; d <= 3; d++) begin
      int s1_cycle;
      int now;
      bit [63:0] got;
      int outcome;
      clear_images();
      add_store(21, 0, LK_KIND_STORE, 8'h80, 12'h6a0, 2'd3, FRAME_A, FRAME_A, 1, 64'h1234);
      s_offv[slot(21)] = 0;
      s_pav0[slot(21)] = 0;
      s_offset[slot(21)] = 12'h000;
      s1_cycle = d;
      now = -4;
      while (now <= 3) begin
        @(negedge clk);
        idle();
        // State visible in cycle now
        if (now >= s1_cycle + 1) begin
          s_offv[slot(21)]   = 1;
          s_offset[slot(21)] = 12'h6a0;
        end
        if (now >= s1_cycle + 2) s_pav0[slot(21)] = 1;
        if (now == 0) drive(0, 0, 8'h81, 9'(12'h6a0 >> 3), 8'hff);
        if (now == 1) fwd_ld_frame_s3[27:0] = FRAME_A;
        if (now == 2) begin
          outcome = fwd_outcome_s4[2:0];
          got = fwd_word_s4[63:0];
          if (d <= -1) begin
            if (outcome != LK_OUT_FWD_SQ || got !== 64'h1234)
              fail($sformatf("store resolving at %0d: outcome %0d value %h", d, outcome, got));
          end else if (outcome != LK_OUT_HIT) begin
            fail($sformatf("store resolving at %0d: outcome %0d, expected the L1", d, outcome));
          end
          checks++;
        end
        now++;
      end
    end
  endtask

  // A committed store is older than the load even when the core has reused its ROB id
  task automatic committed_stores();
    clear_images();
    add_store(4, 0, LK_KIND_STORE, 8'h70, 12'h7c0, 2'd3, FRAME_A, FRAME_A, 1, 64'h0101);
    s_committed[slot(4)] = 1;
    load(0, 0, 8'h10, 12'h7c0, 2'd3, 0, FRAME_A, "committed store, ROB id looks younger", r0,
         value);
    if (r0.outcome != LK_OUT_FWD_SQ || value !== 64'h0101)
      fail("committed store, ROB id looks younger");
    load(0, 0, 8'h70, 12'h7c0, 2'd3, 0, FRAME_A, "committed store, same ROB id", r0, value);
    if (r0.outcome != LK_OUT_FWD_SQ) fail("committed store, same ROB id");
    s_committed[slot(4)] = 0;
    load(0, 0, 8'h10, 12'h7c0, 2'd3, 0, FRAME_A, "uncommitted store, younger ROB id", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "uncommitted store, younger ROB id");
    // An uncommitted store allocated after the committed one decides over it
    s_committed[slot(4)] = 1;
    add_store(5, 0, LK_KIND_STORE, 8'h08, 12'h7c0, 2'd2, FRAME_A, FRAME_A, 1, 64'h0202);
    load(1, 0, 8'h10, 12'h7c0, 2'd2, 0, FRAME_A, "uncommitted younger over committed", r0, value);
    if (value !== 64'h0202 || r0.sq != slot(5)) fail("uncommitted younger over committed");
    load(1, 0, 8'h10, 12'h7c4, 2'd2, 0, FRAME_A, "committed under a younger store", r0, value);
    if (value !== 64'h0 || r0.sq != slot(4)) fail("committed under a younger store");
    load(1, 1, 8'h10, 12'h7c0, 2'd3, 0, FRAME_A, "committed store of the other thread", r0, value);
    expect_outcome(r0, LK_OUT_HIT, 0, "committed store of the other thread");
  endtask

  // Both pipes in one cycle, one per thread
  task automatic both_pipes();
    result_t expected[2];
    clear_images();
    add_store(0, 0, LK_KIND_STORE, 8'h10, 12'h700, 2'd3, FRAME_A, FRAME_A, 1, 64'haaaa);
    add_store(N - 1, 1, LK_KIND_STORE, 8'h10, 12'h700, 2'd3, FRAME_A, FRAME_A, 0, 64'hbbbb);
    expected[0] = reference(0, 8'h11, 9'(12'h700 >> 3), 8'hff, FRAME_A);
    expected[1] = reference(1, 8'h11, 9'(12'h700 >> 3), 8'hff, FRAME_A);
    @(negedge clk);
    idle();
    drive(0, 0, 8'h11, 9'(12'h700 >> 3), 8'hff);
    drive(1, 1, 8'h11, 9'(12'h700 >> 3), 8'hff);
    @(negedge clk);
    idle();
    fwd_ld_frame_s3 = {FRAME_A, FRAME_A};
    @(negedge clk);
    compare(0, expected[0], "pipe 0 of two");
    compare(1, expected[1], "pipe 1 of two");
    if (expected[0].outcome != LK_OUT_FWD_SQ || expected[1].reason != LK_RPL_STDATA ||
        expected[1].sq != N - 1)
      fail("both pipes: reference");
  endtask

  // Random images, every access checked against the reference
  task automatic random_images(int rounds);
    for (int round = 0; round < rounds; round++) begin
      clear_images();
      for (int k = 0; k < 12; k++) begin
        int entry;
        bit [2:0] kind;
        entry = $urandom_range(N - 1);
        kind  = $urandom_range(9) < 8 ? LK_KIND_STORE : 3'($urandom_range(2, 5));
        add_store(entry, 1'($urandom), kind, 8'($urandom_range(0, 40)), {
                  3'd5, 6'($urandom_range(3)), 3'($urandom)}, 2'($urandom), $urandom_range(1
                  ) ? FRAME_A : FRAME_B, $urandom_range(1) ? FRAME_A : FRAME_B, 1'($urandom_range(3
                  ) != 0), {$urandom, $urandom});
        s_pav0[entry] = $urandom_range(4) != 0;
        s_pav1[entry] = $urandom_range(4) != 0;
        s_committed[entry] = $urandom_range(5) == 0;
      end
      for (int k = 0; k < 4; k++) begin
        bit [511:0] data;
        for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
        add_line($urandom_range(B - 1), 1'($urandom), {
                 $urandom_range(1) ? FRAME_A : FRAME_B, 6'h28 + 6'($urandom_range(3))}, {
                 $urandom, $urandom}, data, $urandom_range(7) == 0, 8'($urandom));
      end
      for (int k = 0; k < 8; k++) begin
        bit [ 1:0] size;
        bit [11:0] offset;
        size = $urandom;
        offset = {3'd5, 6'($urandom_range(3)), 3'($urandom)};
        offset[2:0] = offset[2:0] & ~((3'd1 << size) - 3'd1);
        load($urandom_range(1), 1'($urandom), 8'($urandom_range(0, 60)), offset, size, 1'($urandom),
             $urandom_range(1) ? FRAME_A : FRAME_B, "random image", r0, value);
      end
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    seq_counter = 0;
    idle();
    fwd_ld_frame_s3 = '0;
    clear_images();
    repeat (3) @(posedge clk);
    #1 rst_n = 1;

    sizes_and_alignments();
    sign_extension();
    youngest_of_several();
    data_and_atomics();
    store_buffer();
    cross_thread();
    store_buffer_changes();
    page_crossing();
    resolve_race();
    committed_stores();
    both_pipes();

    // Reset, then a forward in the first cycle after it
    @(negedge clk);
    rst_n = 0;
    @(negedge clk);
    if (fwd_valid_s4 !== 2'b00) fail("stage 4 valid during reset");
    rst_n = 1;
    cross_thread();

    random_images(200);

    for (int k = 0; k < 8; k++) $display("outcome %0d: %0d", k, outcome_seen[k]);
    if (outcome_seen[LK_OUT_HIT] == 0 || outcome_seen[LK_OUT_FWD_SQ] == 0 ||
        outcome_seen[LK_OUT_FWD_SB] == 0 || outcome_seen[LK_OUT_REPLAY] == 0)
      fail("an outcome was never produced");
    $display("%0d accesses checked", checks);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog");
  end

endmodule
