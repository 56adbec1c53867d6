module f_flush_isolation_agu #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic reset_request,
    input logic flush_now,
    input logic flush_thread,
    input logic [1:0] kill_valid,
    input logic own_upper,
    input logic own_rei,
    input logic rei_valid,
    input logic rei_thread,
    input logic [7:0] rei_rob,
    input logic [2:0] rei_lq,
    input logic rei_epoch,
    input logic [47:0] rei_va,
    input logic [1:0] rei_size,
    input logic rei_signed,
    input logic rei_split,
    input logic ld_valid,
    input logic ld_thread,
    input logic [2:0] ld_lq,
    input logic [63:0] ld_base,
    input logic [11:0] ld_offset,
    input logic [1:0] ld_size,
    input logic ld_signed,
    input logic [1:0] ld_ready,
    input logic [7:0] lq_epoch,
    input logic [63:0] lq_rob,
    input logic [15:0] kill_rob,
    input logic [39:0] tlb_pa_s2,
    input logic tlb_hit_s2,
    input logic tlb_miss_s2,
    input logic tlb_fault_s2,
    input logic [4:0] tlb_cause_s2,
    input logic dc_ld_hit_s3,
    input logic dis_probe_replay_s3,
    input logic [2:0] dis_probe_slot_s3
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  // FLUSH UNDER TEST
  // Both copies see the same inputs, except that in one cycle the first copy also takes a kill
  // of the flushed thread. The other thread's stages are compared in the next cycle.
  wire rst_n;
  wire flush;
  wire check_q;
  wire other_q;

  f_flush_once u_once (
      .*,
      .check(check_q),
      .other(other_q)
  );

  wire [1:0] kill_a = kill_valid | (flush ? 2'b01 << flush_thread : 2'b00);
  wire [1:0] kill_b = kill_valid & ~(flush ? 2'b01 << flush_thread : 2'b00);

  // COPIES
  // The first copy takes the flush, the second does not.
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    lk_agu_ld_pipe #(
        .LQ_ENTRIES  (LQ_ENTRIES),
        .SQ_ENTRIES  (SQ_ENTRIES),
        .FLT_COUNTERS(FLT_COUNTERS)
    ) u (
        .clk                 (clk),
        .rst_n               (rst_n),
        .own_upper           (own_upper),
        .own_rei             (own_rei),
        .rei_valid           (rei_valid),
        .rei_thread          (rei_thread),
        .rei_rob             (rei_rob),
        .rei_lq              (rei_lq),
        .rei_epoch           (rei_epoch),
        .rei_va              (rei_va),
        .rei_size            (rei_size),
        .rei_signed          (rei_signed),
        .rei_split           (rei_split),
        .ld_valid            (ld_valid),
        .ld_thread           (ld_thread),
        .ld_lq               (ld_lq),
        .ld_base             (ld_base),
        .ld_offset           (ld_offset),
        .ld_size             (ld_size),
        .ld_signed           (ld_signed),
        .ld_ready            (ld_ready),
        .lq_epoch            (lq_epoch),
        .lq_rob              (lq_rob),
        .kill_valid          (copy ? kill_b : kill_a),
        .kill_rob            (kill_rob),
        .s1_split_lower      (),
        .s1_early            (),
        .s1_quota            (),
        .count_early         (),
        .count_quota         (),
        .dc_ld_valid_s1      (),
        .dc_ld_index_s1      (),
        .tlb_lookup_valid_s2 (),
        .tlb_lookup_thread_s2(),
        .tlb_lookup_va_s2    (),
        .tlb_pa_s2           (tlb_pa_s2),
        .tlb_hit_s2          (tlb_hit_s2),
        .tlb_miss_s2         (tlb_miss_s2),
        .tlb_fault_s2        (tlb_fault_s2),
        .tlb_cause_s2        (tlb_cause_s2),
        .fwd_ld_valid_s2     (),
        .fwd_ld_thread_s2    (),
        .fwd_ld_rob_s2       (),
        .fwd_ld_word_s2      (),
        .fwd_ld_mask_s2      (),
        .fwd_ld_frame_s3     (),
        .dc_ld_valid_s2      (),
        .dc_ld_thread_s2     (),
        .dc_ld_pa_s2         (),
        .dc_ld_xlat_s2       (),
        .dc_ld_hit_s3        (dc_ld_hit_s3),
        .agu_s2_valid        (),
        .agu_s2_lq           (),
        .agu_s2_epoch        (),
        .agu_s2_half         (),
        .agu_s2_word         (),
        .agu_s2_mask         (),
        .agu_s2_va           (),
        .agu_s2_size         (),
        .agu_s2_signed       (),
        .agu_s2_split        (),
        .agu_flt_valid_s3    (),
        .agu_flt_thread_s3   (),
        .agu_flt_lq_s3       (),
        .agu_flt_epoch_s3    (),
        .agu_flt_half_s3     (),
        .agu_flt_line_s3     (),
        .dis_probe_replay_s3 (dis_probe_replay_s3),
        .dis_probe_slot_s3   (dis_probe_slot_s3),
        .valid_s4            (),
        .thread_s4           (),
        .rob_s4              (),
        .lq_s4               (),
        .epoch_s4            (),
        .va_s4               (),
        .addr_s4             (),
        .size_s4             (),
        .signed_s4           (),
        .split_s4            (),
        .half_s4             (),
        .hit_s4              (),
        .miss_s4             (),
        .fault_s4            (),
        .cause_s4            (),
        .probe_s4            (),
        .probe_slot_s4       ()
    );
  end

  // OTHER THREAD COMPARED
  // Every stage that holds a load of the other thread in either copy must match, as must its
  // per-thread counts.
  logic s2_same;
  logic s3_same;
  logic s4_same;
  logic counts_same;

  always_comb begin
    s2_same = !((g_copy[0].u.valid_s2 && g_copy[0].u.thread_s2 == other_q) || (g_copy[1].u.valid_s2 && g_copy[1].u.thread_s2 == other_q)) ||
        (g_copy[0].u.valid_s2 == g_copy[1].u.valid_s2 &&
        g_copy[0].u.thread_s2 == g_copy[1].u.thread_s2 &&
        g_copy[0].u.rob_s2 == g_copy[1].u.rob_s2 &&
        g_copy[0].u.lq_s2 == g_copy[1].u.lq_s2 &&
        g_copy[0].u.epoch_s2 == g_copy[1].u.epoch_s2 &&
        g_copy[0].u.va_s2 == g_copy[1].u.va_s2 &&
        g_copy[0].u.addr_s2 == g_copy[1].u.addr_s2 &&
        g_copy[0].u.size_s2 == g_copy[1].u.size_s2 &&
        g_copy[0].u.signed_s2 == g_copy[1].u.signed_s2 &&
        g_copy[0].u.split_s2 == g_copy[1].u.split_s2 &&
        g_copy[0].u.half_s2 == g_copy[1].u.half_s2 &&
        g_copy[0].u.mask_s2 == g_copy[1].u.mask_s2);
    s3_same = !((g_copy[0].u.valid_s3 && g_copy[0].u.thread_s3 == other_q) || (g_copy[1].u.valid_s3 && g_copy[1].u.thread_s3 == other_q)) ||
        (g_copy[0].u.valid_s3 == g_copy[1].u.valid_s3 &&
        g_copy[0].u.thread_s3 == g_copy[1].u.thread_s3 &&
        g_copy[0].u.rob_s3 == g_copy[1].u.rob_s3 &&
        g_copy[0].u.lq_s3 == g_copy[1].u.lq_s3 &&
        g_copy[0].u.epoch_s3 == g_copy[1].u.epoch_s3 &&
        g_copy[0].u.va_s3 == g_copy[1].u.va_s3 &&
        g_copy[0].u.addr_s3 == g_copy[1].u.addr_s3 &&
        g_copy[0].u.size_s3 == g_copy[1].u.size_s3 &&
        g_copy[0].u.signed_s3 == g_copy[1].u.signed_s3 &&
        g_copy[0].u.split_s3 == g_copy[1].u.split_s3 &&
        g_copy[0].u.half_s3 == g_copy[1].u.half_s3 &&
        g_copy[0].u.hit_s3 == g_copy[1].u.hit_s3 &&
        g_copy[0].u.miss_s3 == g_copy[1].u.miss_s3 &&
        g_copy[0].u.fault_s3 == g_copy[1].u.fault_s3 &&
        g_copy[0].u.cause_s3 == g_copy[1].u.cause_s3 &&
        g_copy[0].u.line_s3 == g_copy[1].u.line_s3);
    s4_same = !((g_copy[0].u.valid_s4 && g_copy[0].u.thread_s4 == other_q) || (g_copy[1].u.valid_s4 && g_copy[1].u.thread_s4 == other_q)) ||
        (g_copy[0].u.valid_s4 == g_copy[1].u.valid_s4 &&
        g_copy[0].u.thread_s4 == g_copy[1].u.thread_s4 &&
        g_copy[0].u.rob_s4 == g_copy[1].u.rob_s4 &&
        g_copy[0].u.lq_s4 == g_copy[1].u.lq_s4 &&
        g_copy[0].u.epoch_s4 == g_copy[1].u.epoch_s4 &&
        g_copy[0].u.va_s4 == g_copy[1].u.va_s4 &&
        g_copy[0].u.addr_s4 == g_copy[1].u.addr_s4 &&
        g_copy[0].u.size_s4 == g_copy[1].u.size_s4 &&
        g_copy[0].u.signed_s4 == g_copy[1].u.signed_s4 &&
        g_copy[0].u.split_s4 == g_copy[1].u.split_s4 &&
        g_copy[0].u.half_s4 == g_copy[1].u.half_s4 &&
        g_copy[0].u.hit_s4 == g_copy[1].u.hit_s4 &&
        g_copy[0].u.miss_s4 == g_copy[1].u.miss_s4 &&
        g_copy[0].u.fault_s4 == g_copy[1].u.fault_s4 &&
        g_copy[0].u.cause_s4 == g_copy[1].u.cause_s4 &&
        g_copy[0].u.probe_s4 == g_copy[1].u.probe_s4 &&
        g_copy[0].u.probe_slot_s4 == g_copy[1].u.probe_slot_s4);
    counts_same = g_copy[0].u.count_early[other_q*2+:2] == g_copy[1].u.count_early[other_q*2+:2] &&
        g_copy[0].u.count_quota[other_q*2+:2] == g_copy[1].u.count_quota[other_q*2+:2];
    if (check_q && rst_n) assert (s2_same && s3_same && s4_same && counts_same);
  end

endmodule
