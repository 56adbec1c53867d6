module tb;
  import agu_ref_pkg::*;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter RANDOM_CYCLES = 3000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam IW = LK_LQ_IDX_W;
  localparam JW = LK_SQ_IDX_W;
  localparam WATCHDOG = 400000;
  localparam PROBE_SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam LQ_PER_THREAD = LQ_ENTRIES / 2;
  localparam SQ_PER_THREAD = SQ_ENTRIES / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [1:0] ld_valid;
  logic [1:0] ld_thread;
  logic [2*IW-1:0] ld_lq;
  logic [127:0] ld_base;
  logic [23:0] ld_offset;
  logic [3:0] ld_size;
  logic [1:0] ld_signed;
  wire [3:0] ld_ready;
  logic sta_valid;
  logic sta_thread;
  logic [JW-1:0] sta_sq;
  logic [63:0] sta_base;
  logic [11:0] sta_offset;
  logic [1:0] sta_size;
  wire [1:0] sta_ready;
  logic std_valid;
  logic std_thread;
  wire [1:0] std_ready;
  wire [1:0] wb_valid;
  wire [1:0] wb_thread;
  wire [2*IW-1:0] wb_lq;
  wire [15:0] wb_rob;
  wire [127:0] wb_data;
  wire [5:0] wb_outcome;
  wire [2*JW-1:0] wb_fwd_sq;
  wire [5:0] wb_reason;
  wire [9:0] wb_cause;
  wire [127:0] wb_tval;
  wire stc_valid;
  wire stc_thread;
  wire [JW-1:0] stc_sq;
  wire [7:0] stc_rob;
  wire stc_except;
  wire [4:0] stc_cause;
  wire [63:0] stc_tval;
  logic [1:0] kill_valid;
  logic [15:0] kill_rob;
  logic [1:0] rpl_rei_valid;
  logic [1:0] rpl_rei_thread;
  logic [15:0] rpl_rei_rob;
  logic [2*IW-1:0] rpl_rei_lq;
  logic [1:0] rpl_rei_epoch;
  logic [95:0] rpl_rei_va;
  logic [3:0] rpl_rei_size;
  logic [1:0] rpl_rei_signed;
  logic [1:0] rpl_rei_split;
  wire [1:0] agu_rei_ready;
  logic [9:0] rpl_credit;
  wire [1:0] ins_valid_s4;
  wire [1:0] ins_thread_s4;
  wire [15:0] ins_rob_s4;
  wire [2*IW-1:0] ins_lq_s4;
  wire [1:0] ins_epoch_s4;
  wire [5:0] ins_reason_s4;
  wire [15:0] ins_event_s4;
  wire [95:0] ins_va_s4;
  wire [3:0] ins_size_s4;
  wire [1:0] ins_signed_s4;
  wire [1:0] ins_split_s4;
  logic [1:0] thr_active;
  logic [7:0] dc_mshr_count;
  logic [LQ_ENTRIES-1:0] lq_epoch;
  logic [LQ_ENTRIES*8-1:0] lq_rob;
  logic lq_rei_valid;
  logic lq_rei_thread;
  logic [IW-1:0] lq_rei_lq;
  logic lq_rei_epoch;
  logic [7:0] lq_rei_rob;
  logic [47:0] lq_rei_va;
  logic [1:0] lq_rei_size;
  logic lq_rei_signed;
  logic lq_rei_split;
  wire agu_lq_rei_ready;
  wire [1:0] agu_s2_valid;
  wire [2*IW-1:0] agu_s2_lq;
  wire [1:0] agu_s2_epoch;
  wire [1:0] agu_s2_half;
  wire [73:0] agu_s2_word;
  wire [15:0] agu_s2_mask;
  wire [95:0] agu_s2_va;
  wire [3:0] agu_s2_size;
  wire [1:0] agu_s2_signed;
  wire [1:0] agu_s2_split;
  wire [1:0] agu_s4_valid;
  wire [2*IW-1:0] agu_s4_lq;
  wire [1:0] agu_s4_epoch;
  wire [1:0] agu_s4_half;
  wire [1:0] agu_s4_exec;
  wire [1:0] agu_s4_fwd_sq;
  wire [15:0] agu_s4_fwd_rob;
  wire [1:0] agu_s4_fwd_sb;
  wire [3:0] agu_snap_valid;
  wire [4*IW-1:0] agu_snap_lq;
  wire [3:0] agu_snap_half;
  logic [SQ_ENTRIES*3-1:0] sq_fwd_kind;
  logic [SQ_ENTRIES*8-1:0] sq_fwd_rob;
  wire sta_s1_valid;
  wire [JW-1:0] sta_s1_sq;
  wire [47:0] sta_s1_va;
  wire [1:0] sta_s1_size;
  wire sta_s2_valid;
  wire [JW-1:0] sta_s2_sq;
  wire sta_s2_half;
  wire sta_s2_miss;
  wire sta_s2_fault;
  wire [27:0] sta_s2_frame;
  logic sq_rei_valid;
  logic sq_rei_thread;
  logic [JW-1:0] sq_rei_sq;
  logic [47:0] sq_rei_va;
  logic [1:0] sq_rei_size;
  wire sq_rei_ready;
  logic [1:0] sq_std_ready;
  wire agu_std_valid;
  wire [2:0] tlb_lookup_valid_s2;
  wire [2:0] tlb_lookup_thread_s2;
  wire [191:0] tlb_lookup_va_s2;
  wire [2:0] tlb_lookup_read_s2;
  wire [2:0] tlb_lookup_write_s2;
  logic [119:0] tlb_pa_s2;
  logic [2:0] tlb_hit_s2;
  logic [2:0] tlb_miss_s2;
  logic [2:0] tlb_fault_s2;
  logic [14:0] tlb_cause_s2;
  wire [1:0] fwd_ld_valid_s2;
  wire [1:0] fwd_ld_thread_s2;
  wire [15:0] fwd_ld_rob_s2;
  wire [17:0] fwd_ld_word_s2;
  wire [15:0] fwd_ld_mask_s2;
  wire [55:0] fwd_ld_frame_s3;
  logic [1:0] fwd_valid_s4;
  logic [5:0] fwd_outcome_s4;
  logic [5:0] fwd_reason_s4;
  logic [2*JW-1:0] fwd_sq_s4;
  logic [15:0] fwd_rob_s4;
  logic [1:0] fwd_committed_s4;
  logic [127:0] fwd_word_s4;
  wire [1:0] dc_ld_valid_s1;
  wire [17:0] dc_ld_index_s1;
  wire [1:0] dc_ld_valid_s2;
  wire [1:0] dc_ld_thread_s2;
  wire [79:0] dc_ld_pa_s2;
  wire [1:0] dc_ld_xlat_s2;
  logic [1:0] dc_ld_hit_s3;
  logic [1:0] dc_ld_replay_s4;
  logic [5:0] dc_ld_reason_s4;
  logic [7:0] dc_ld_mshr_s4;
  logic [127:0] dc_ld_word_s4;
  wire [1:0] agu_flt_valid_s3;
  wire [1:0] agu_flt_thread_s3;
  wire [2*IW-1:0] agu_flt_lq_s3;
  wire [1:0] agu_flt_epoch_s3;
  wire [1:0] agu_flt_half_s3;
  wire [67:0] agu_flt_line_s3;
  logic [1:0] dis_probe_replay_s3;
  logic [2*PROBE_SLOT_W-1:0] dis_probe_slot_s3;
  wire agu_sta_valid_s3;
  wire agu_sta_thread_s3;
  wire [7:0] agu_sta_rob_s3;
  wire [JW-1:0] agu_sta_sq_s3;
  wire agu_sta_half_s3;
  wire [36:0] agu_sta_word_s3;
  wire [7:0] agu_sta_mask_s3;

  lk_agu #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ld_valid            (ld_valid),
      .ld_thread           (ld_thread),
      .ld_lq               (ld_lq),
      .ld_base             (ld_base),
      .ld_offset           (ld_offset),
      .ld_size             (ld_size),
      .ld_signed           (ld_signed),
      .ld_ready            (ld_ready),
      .sta_valid           (sta_valid),
      .sta_thread          (sta_thread),
      .sta_sq              (sta_sq),
      .sta_base            (sta_base),
      .sta_offset          (sta_offset),
      .sta_size            (sta_size),
      .sta_ready           (sta_ready),
      .std_valid           (std_valid),
      .std_thread          (std_thread),
      .std_ready           (std_ready),
      .wb_valid            (wb_valid),
      .wb_thread           (wb_thread),
      .wb_lq               (wb_lq),
      .wb_rob              (wb_rob),
      .wb_data             (wb_data),
      .wb_outcome          (wb_outcome),
      .wb_fwd_sq           (wb_fwd_sq),
      .wb_reason           (wb_reason),
      .wb_cause            (wb_cause),
      .wb_tval             (wb_tval),
      .stc_valid           (stc_valid),
      .stc_thread          (stc_thread),
      .stc_sq              (stc_sq),
      .stc_rob             (stc_rob),
      .stc_except          (stc_except),
      .stc_cause           (stc_cause),
      .stc_tval            (stc_tval),
      .kill_valid          (kill_valid),
      .kill_rob            (kill_rob),
      .rpl_rei_valid       (rpl_rei_valid),
      .rpl_rei_thread      (rpl_rei_thread),
      .rpl_rei_rob         (rpl_rei_rob),
      .rpl_rei_lq          (rpl_rei_lq),
      .rpl_rei_epoch       (rpl_rei_epoch),
      .rpl_rei_va          (rpl_rei_va),
      .rpl_rei_size        (rpl_rei_size),
      .rpl_rei_signed      (rpl_rei_signed),
      .rpl_rei_split       (rpl_rei_split),
      .agu_rei_ready       (agu_rei_ready),
      .rpl_credit          (rpl_credit),
      .ins_valid_s4        (ins_valid_s4),
      .ins_thread_s4       (ins_thread_s4),
      .ins_rob_s4          (ins_rob_s4),
      .ins_lq_s4           (ins_lq_s4),
      .ins_epoch_s4        (ins_epoch_s4),
      .ins_reason_s4       (ins_reason_s4),
      .ins_event_s4        (ins_event_s4),
      .ins_va_s4           (ins_va_s4),
      .ins_size_s4         (ins_size_s4),
      .ins_signed_s4       (ins_signed_s4),
      .ins_split_s4        (ins_split_s4),
      .thr_active          (thr_active),
      .dc_mshr_count       (dc_mshr_count),
      .lq_epoch            (lq_epoch),
      .lq_rob              (lq_rob),
      .lq_rei_valid        (lq_rei_valid),
      .lq_rei_thread       (lq_rei_thread),
      .lq_rei_lq           (lq_rei_lq),
      .lq_rei_epoch        (lq_rei_epoch),
      .lq_rei_rob          (lq_rei_rob),
      .lq_rei_va           (lq_rei_va),
      .lq_rei_size         (lq_rei_size),
      .lq_rei_signed       (lq_rei_signed),
      .lq_rei_split        (lq_rei_split),
      .agu_lq_rei_ready    (agu_lq_rei_ready),
      .agu_s2_valid        (agu_s2_valid),
      .agu_s2_lq           (agu_s2_lq),
      .agu_s2_epoch        (agu_s2_epoch),
      .agu_s2_half         (agu_s2_half),
      .agu_s2_word         (agu_s2_word),
      .agu_s2_mask         (agu_s2_mask),
      .agu_s2_va           (agu_s2_va),
      .agu_s2_size         (agu_s2_size),
      .agu_s2_signed       (agu_s2_signed),
      .agu_s2_split        (agu_s2_split),
      .agu_s4_valid        (agu_s4_valid),
      .agu_s4_lq           (agu_s4_lq),
      .agu_s4_epoch        (agu_s4_epoch),
      .agu_s4_half         (agu_s4_half),
      .agu_s4_exec         (agu_s4_exec),
      .agu_s4_fwd_sq       (agu_s4_fwd_sq),
      .agu_s4_fwd_rob      (agu_s4_fwd_rob),
      .agu_s4_fwd_sb       (agu_s4_fwd_sb),
      .agu_snap_valid      (agu_snap_valid),
      .agu_snap_lq         (agu_snap_lq),
      .agu_snap_half       (agu_snap_half),
      .sq_fwd_kind         (sq_fwd_kind),
      .sq_fwd_rob          (sq_fwd_rob),
      .sta_s1_valid        (sta_s1_valid),
      .sta_s1_sq           (sta_s1_sq),
      .sta_s1_va           (sta_s1_va),
      .sta_s1_size         (sta_s1_size),
      .sta_s2_valid        (sta_s2_valid),
      .sta_s2_sq           (sta_s2_sq),
      .sta_s2_half         (sta_s2_half),
      .sta_s2_miss         (sta_s2_miss),
      .sta_s2_fault        (sta_s2_fault),
      .sta_s2_frame        (sta_s2_frame),
      .sq_rei_valid        (sq_rei_valid),
      .sq_rei_thread       (sq_rei_thread),
      .sq_rei_sq           (sq_rei_sq),
      .sq_rei_va           (sq_rei_va),
      .sq_rei_size         (sq_rei_size),
      .sq_rei_ready        (sq_rei_ready),
      .sq_std_ready        (sq_std_ready),
      .agu_std_valid       (agu_std_valid),
      .tlb_lookup_valid_s2 (tlb_lookup_valid_s2),
      .tlb_lookup_thread_s2(tlb_lookup_thread_s2),
      .tlb_lookup_va_s2    (tlb_lookup_va_s2),
      .tlb_lookup_read_s2  (tlb_lookup_read_s2),
      .tlb_lookup_write_s2 (tlb_lookup_write_s2),
      .tlb_pa_s2           (tlb_pa_s2),
      .tlb_hit_s2          (tlb_hit_s2),
      .tlb_miss_s2         (tlb_miss_s2),
      .tlb_fault_s2        (tlb_fault_s2),
      .tlb_cause_s2        (tlb_cause_s2),
      .fwd_ld_valid_s2     (fwd_ld_valid_s2),
      .fwd_ld_thread_s2    (fwd_ld_thread_s2),
      .fwd_ld_rob_s2       (fwd_ld_rob_s2),
      .fwd_ld_word_s2      (fwd_ld_word_s2),
      .fwd_ld_mask_s2      (fwd_ld_mask_s2),
      .fwd_ld_frame_s3     (fwd_ld_frame_s3),
      .fwd_valid_s4        (fwd_valid_s4),
      .fwd_outcome_s4      (fwd_outcome_s4),
      .fwd_reason_s4       (fwd_reason_s4),
      .fwd_sq_s4           (fwd_sq_s4),
      .fwd_rob_s4          (fwd_rob_s4),
      .fwd_committed_s4    (fwd_committed_s4),
      .fwd_word_s4         (fwd_word_s4),
      .dc_ld_valid_s1      (dc_ld_valid_s1),
      .dc_ld_index_s1      (dc_ld_index_s1),
      .dc_ld_valid_s2      (dc_ld_valid_s2),
      .dc_ld_thread_s2     (dc_ld_thread_s2),
      .dc_ld_pa_s2         (dc_ld_pa_s2),
      .dc_ld_xlat_s2       (dc_ld_xlat_s2),
      .dc_ld_hit_s3        (dc_ld_hit_s3),
      .dc_ld_replay_s4     (dc_ld_replay_s4),
      .dc_ld_reason_s4     (dc_ld_reason_s4),
      .dc_ld_mshr_s4       (dc_ld_mshr_s4),
      .dc_ld_word_s4       (dc_ld_word_s4),
      .agu_flt_valid_s3    (agu_flt_valid_s3),
      .agu_flt_thread_s3   (agu_flt_thread_s3),
      .agu_flt_lq_s3       (agu_flt_lq_s3),
      .agu_flt_epoch_s3    (agu_flt_epoch_s3),
      .agu_flt_half_s3     (agu_flt_half_s3),
      .agu_flt_line_s3     (agu_flt_line_s3),
      .dis_probe_replay_s3 (dis_probe_replay_s3),
      .dis_probe_slot_s3   (dis_probe_slot_s3),
      .agu_sta_valid_s3    (agu_sta_valid_s3),
      .agu_sta_thread_s3   (agu_sta_thread_s3),
      .agu_sta_rob_s3      (agu_sta_rob_s3),
      .agu_sta_sq_s3       (agu_sta_sq_s3),
      .agu_sta_half_s3     (agu_sta_half_s3),
      .agu_sta_word_s3     (agu_sta_word_s3),
      .agu_sta_mask_s3     (agu_sta_mask_s3)
  );

  `include "agu_env.svh"
  `include "agu_score.svh"
  `include "agu_stim.svh"

endmodule
