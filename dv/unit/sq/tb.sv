// Random store queue traffic against a model of the queue rules.
module tb;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter CYCLES = 12000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam int N = SQ_ENTRIES;
  localparam int IW = LK_SQ_IDX_W;
  // Larger id steps at small sizes, so that a stalled committed store can fall more than
  // 128 ids behind the thread's newest op.
  localparam int ROB_STEP = (400 / LK_SQ_CAP < 8) ? 8 : 400 / LK_SQ_CAP;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [3:0] alloc_valid;
  logic [3:0] alloc_thread;
  logic [11:0] alloc_kind;
  logic [15:0] alloc_amo_op;
  logic [3:0] alloc_aq;
  logic [31:0] alloc_rob;
  logic [3:0] alloc_sq_we;
  logic [4*IW-1:0] alloc_sq;
  logic sta_s1_valid;
  logic [IW-1:0] sta_s1_sq;
  logic [47:0] sta_s1_va;
  logic [1:0] sta_s1_size;
  logic sta_s2_valid;
  logic [IW-1:0] sta_s2_sq;
  logic sta_s2_half;
  logic sta_s2_miss;
  logic sta_s2_fault;
  logic [27:0] sta_s2_frame;
  logic [1:0] walk_done;
  wire sq_rei_valid;
  logic sq_rei_ready;
  wire sq_rei_thread;
  wire [IW-1:0] sq_rei_sq;
  wire [47:0] sq_rei_va;
  wire [1:0] sq_rei_size;
  logic std_valid;
  logic std_thread;
  logic [IW-1:0] std_sq;
  logic [63:0] std_data;
  wire [1:0] sq_std_ready;
  wire sq_wake_std_valid;
  wire sq_wake_std_thread;
  wire [7:0] sq_wake_std_rob;
  logic [3:0] cmt_valid;
  logic [3:0] cmt_thread;
  logic [31:0] cmt_rob;
  logic [11:0] cmt_kind;
  wire sq_rel_valid;
  logic [1:0] sq_rel_ready;
  logic [1:0] sq_rel_pair_ready;
  wire sq_rel_thread;
  wire [2:0] sq_rel_kind;
  wire [3:0] sq_rel_amo_op;
  wire sq_rel_aq;
  wire [7:0] sq_rel_rob;
  wire [1:0] sq_rel_size;
  wire [36:0] sq_rel_word0;
  wire [7:0] sq_rel_mask0;
  wire [36:0] sq_rel_word1;
  wire [7:0] sq_rel_mask1;
  wire [63:0] sq_rel_data;
  logic [1:0] kill_valid;
  logic [15:0] kill_rob;
  logic [1:0] port_kill_valid;
  logic [7:0] port_kill_rob;
  logic [1:0] port_viol_kill;
  logic [7:0] port_viol_rob;
  wire [N-1:0] sq_free;
  logic sb_drain_valid;
  logic sb_drain_thread;
  logic [7:0] sb_drain_rob;
  wire sq_wake_drain_valid;
  wire sq_wake_drain_thread;
  wire [7:0] sq_wake_drain_rob;
  wire [1:0] sq_order_busy;
  wire [N-1:0] sq_fwd_valid;
  wire [N-1:0] sq_fwd_thread;
  wire [N*3-1:0] sq_fwd_kind;
  wire [N*8-1:0] sq_fwd_rob;
  wire [N-1:0] sq_fwd_committed;
  wire [N-1:0] sq_fwd_offv;
  wire [N*9-1:0] sq_fwd_word;
  wire [N*3-1:0] sq_fwd_lane;
  wire [N*8-1:0] sq_fwd_mask0;
  wire [N*8-1:0] sq_fwd_mask1;
  wire [N-1:0] sq_fwd_pav0;
  wire [N-1:0] sq_fwd_pav1;
  wire [N*28-1:0] sq_fwd_frame0;
  wire [N*28-1:0] sq_fwd_frame1;
  wire [N-1:0] sq_fwd_datav;
  wire [N*64-1:0] sq_fwd_data;
  wire [N*N-1:0] sq_fwd_younger;

  // The bench's kill of each thread reaches the queue over both kill sources.
  kill_split u_kill_split (
      .clk       (clk),
      .kill_valid(kill_valid),
      .kill_rob  (kill_rob),
      .core_valid(port_kill_valid),
      .core_rob  (port_kill_rob),
      .viol_kill (port_viol_kill),
      .viol_rob  (port_viol_rob)
  );

  lk_sq #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_thread        (alloc_thread),
      .alloc_kind          (alloc_kind),
      .alloc_amo_op        (alloc_amo_op),
      .alloc_aq            (alloc_aq),
      .alloc_rob           (alloc_rob),
      .alloc_sq_we         (alloc_sq_we),
      .alloc_sq            (alloc_sq),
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
      .walk_done           (walk_done),
      .sq_rei_valid        (sq_rei_valid),
      .sq_rei_ready        (sq_rei_ready),
      .sq_rei_thread       (sq_rei_thread),
      .sq_rei_sq           (sq_rei_sq),
      .sq_rei_va           (sq_rei_va),
      .sq_rei_size         (sq_rei_size),
      .std_valid           (std_valid),
      .std_thread          (std_thread),
      .std_sq              (std_sq),
      .std_data            (std_data),
      .sq_std_ready        (sq_std_ready),
      .sq_wake_std_valid   (sq_wake_std_valid),
      .sq_wake_std_thread  (sq_wake_std_thread),
      .sq_wake_std_rob     (sq_wake_std_rob),
      .cmt_valid           (cmt_valid),
      .cmt_thread          (cmt_thread),
      .cmt_rob             (cmt_rob),
      .cmt_kind            (cmt_kind),
      .sq_rel_valid        (sq_rel_valid),
      .sq_rel_ready        (sq_rel_ready),
      .sq_rel_pair_ready   (sq_rel_pair_ready),
      .sq_rel_thread       (sq_rel_thread),
      .sq_rel_kind         (sq_rel_kind),
      .sq_rel_amo_op       (sq_rel_amo_op),
      .sq_rel_aq           (sq_rel_aq),
      .sq_rel_rob          (sq_rel_rob),
      .sq_rel_size         (sq_rel_size),
      .sq_rel_word0        (sq_rel_word0),
      .sq_rel_mask0        (sq_rel_mask0),
      .sq_rel_word1        (sq_rel_word1),
      .sq_rel_mask1        (sq_rel_mask1),
      .sq_rel_data         (sq_rel_data),
      .kill_valid          (port_kill_valid),
      .kill_rob            (port_kill_rob),
      .viol_kill           (port_viol_kill),
      .viol_rob            (port_viol_rob),
      .sq_free             (sq_free),
      .sb_drain_valid      (sb_drain_valid),
      .sb_drain_thread     (sb_drain_thread),
      .sb_drain_rob        (sb_drain_rob),
      .sq_wake_drain_valid (sq_wake_drain_valid),
      .sq_wake_drain_thread(sq_wake_drain_thread),
      .sq_wake_drain_rob   (sq_wake_drain_rob),
      .sq_order_busy       (sq_order_busy),
      .sq_fwd_valid        (sq_fwd_valid),
      .sq_fwd_thread       (sq_fwd_thread),
      .sq_fwd_kind         (sq_fwd_kind),
      .sq_fwd_rob          (sq_fwd_rob),
      .sq_fwd_committed    (sq_fwd_committed),
      .sq_fwd_offv         (sq_fwd_offv),
      .sq_fwd_word         (sq_fwd_word),
      .sq_fwd_lane         (sq_fwd_lane),
      .sq_fwd_mask0        (sq_fwd_mask0),
      .sq_fwd_mask1        (sq_fwd_mask1),
      .sq_fwd_pav0         (sq_fwd_pav0),
      .sq_fwd_pav1         (sq_fwd_pav1),
      .sq_fwd_frame0       (sq_fwd_frame0),
      .sq_fwd_frame1       (sq_fwd_frame1),
      .sq_fwd_datav        (sq_fwd_datav),
      .sq_fwd_data         (sq_fwd_data),
      .sq_fwd_younger      (sq_fwd_younger)
  );

  // MODEL STATE
  bit m_valid[N];
  bit m_linger[N];
  bit m_thread[N];
  bit [2:0] m_kind[N];
  bit [3:0] m_op[N];
  bit m_aq[N];
  bit [7:0] m_rob[N];
  longint m_seq[N];
  bit m_committed[N];
  bit m_offv[N];
  bit [47:0] m_va[N];
  bit [1:0] m_size[N];
  bit [7:0] m_mask0[N];
  bit [7:0] m_mask1[N];
  bit m_pav0[N];
  bit m_pav1[N];
  bit [27:0] m_frame0[N];
  bit [27:0] m_frame1[N];
  bit m_walk[N];
  bit m_rei[N];
  bit m_pass[N];
  bit m_exc[N];
  bit m_datav[N];
  bit [63:0] m_data[N];
  int order[2][$];
  longint seq_counter;
  bit last_thread;

  // Stimulus side: what the core and the store-address pipe have done.
  bit t_free[N];
  bit t_issued[N];
  bit t_in_pipe[N];
  bit t_std_done[N];
  bit [7:0] next_rob[2];
  int reissue_pending[$];
  bit [27:0] pending_frame1[N];
  bit page_cross_seen[N];
  typedef struct {
    int cycle;
    int entry;
    bit half;
  } s2_event_t;
  s2_event_t s2_schedule[$];

  // Registered expectations
  bit [N-1:0] e_free;
  bit e_stdw_valid;
  bit e_stdw_thread;
  bit [7:0] e_stdw_rob;
  bit e_drain_valid;
  bit e_drain_thread;
  bit [7:0] e_drain_rob;
  bit e_rei_valid;
  bit e_rei_thread;
  int e_rei_sq;
  bit [47:0] e_rei_va;
  bit [1:0] e_rei_size;
  bit [7:0] e_rei_rob;
  bit e_std_ready;

  int cycle;
  int errors;
  int releases;
  int page_cross_releases;
  int rollbacks;
  int reissues;
  int alloc_kills;
  bit stop_traffic;
  bit first_after_reset;
  int first_allocs;
  int committed_in_range;
  int both_killed;
  int allocs_after_kill;
  bit [1:0] kill_valid_last;
  int isolated_releases;
  int pair_waits;

  // HELPERS
  function automatic bit at_or_after(bit [7:0] rob, bit [7:0] base);
    bit [7:0] distance;
    distance = rob - base;
    return !distance[7];
  endfunction

  function automatic void masks_of(bit [47:0] va, bit [1:0] size, output bit [7:0] mask0,
                                   output bit [7:0] mask1);
    int position;
    mask0 = '0;
    mask1 = '0;
    for (int k = 0; k < (1 << size); k++) begin
      position = int'(va[2:0]) + k;
      if (position < 8) mask0[position] = 1'b1;
      else mask1[position-8] = 1'b1;
    end
  endfunction

  function automatic bit [63:0] in_place(bit [63:0] raw, bit [2:0] lane);
    bit [63:0] result;
    for (int k = 0; k < 8; k++) result[8*((int'(lane)+k)%8)+:8] = raw[8*k+:8];
    return result;
  endfunction

  function automatic bit head_ready(int t);
    int e;
    if (order[t].size() == 0) return 1'b0;
    e = order[t][0];
    if (!m_committed[e] || m_exc[e]) return 1'b0;
    if (m_kind[e] == LK_KIND_FENCE) return 1'b1;
    if (!(m_offv[e] && m_pav0[e] && m_pav1[e])) return 1'b0;
    return (m_kind[e] == LK_KIND_LR) || m_datav[e];
  endfunction

  // A store whose halves fall in two lines needs two store buffer entries.
  function automatic bit head_two_lines(int t);
    int e;
    if (order[t].size() == 0) return 1'b0;
    e = order[t][0];
    return m_offv[e] && m_mask1[e] != 0 && (m_va[e][5:3] == 3'd7 || m_frame0[e] != m_frame1[e]);
  endfunction

  // A thread is offered only while the store buffer has room for its head.
  function automatic bit offer_ok(int t);
    return head_ready(t) && sq_rel_ready[t] && (!head_two_lines(t) || sq_rel_pair_ready[t]);
  endfunction

  function automatic bit release_thread_model();
    if (offer_ok(0) && offer_ok(1)) return !last_thread;
    return offer_ok(1);
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic model_reset();
    for (int i = 0; i < N; i++) begin
      m_valid[i] = 0;
      m_linger[i] = 0;
      m_committed[i] = 0;
      m_rei[i] = 0;
      m_walk[i] = 0;
      t_free[i] = 1;
      t_issued[i] = 0;
      t_in_pipe[i] = 0;
      t_std_done[i] = 0;
    end
    order[0].delete();
    order[1].delete();
    reissue_pending.delete();
    s2_schedule.delete();
    last_thread = 0;
    e_free = '0;
    e_stdw_valid = 0;
    e_drain_valid = 0;
    e_rei_valid = 0;
    e_std_ready = 0;
  endtask

  // INPUT DEFAULTS
  task automatic idle_inputs();
    alloc_valid = '0;
    alloc_thread = '0;
    alloc_kind = '0;
    alloc_amo_op = '0;
    alloc_aq = '0;
    alloc_rob = '0;
    alloc_sq_we = '0;
    alloc_sq = '0;
    sta_s1_valid = 0;
    sta_s1_sq = '0;
    sta_s1_va = '0;
    sta_s1_size = '0;
    sta_s2_valid = 0;
    sta_s2_sq = '0;
    sta_s2_half = 0;
    sta_s2_miss = 0;
    sta_s2_fault = 0;
    sta_s2_frame = '0;
    walk_done = '0;
    sq_rei_ready = 0;
    std_valid = 0;
    std_thread = 0;
    std_sq = '0;
    std_data = '0;
    cmt_valid = '0;
    cmt_thread = '0;
    cmt_rob = '0;
    cmt_kind = '0;
    sq_rel_ready = '0;
    sq_rel_pair_ready = '0;
    kill_valid = '0;
    kill_rob = '0;
    sb_drain_valid = 0;
    sb_drain_thread = 0;
    sb_drain_rob = '0;
  endtask

  // CHECKS OF THE OUTPUTS
  task automatic check_outputs();
    bit expected_valid;
    bit thread;
    int e;
    bit [7:0] mask0;
    bit [7:0] mask1;
    bit [1:0] busy;

    // Release port
    expected_valid = offer_ok(0) || offer_ok(1);
    if (sq_rel_valid !== expected_valid)
      fail($sformatf("sq_rel_valid %0b expected %0b", sq_rel_valid, expected_valid));
    if (expected_valid && sq_rel_valid === 1'b1) begin
      thread = release_thread_model();
      e = order[thread][0];
      // The entry index left the port, so the released entry is read inside the queue.
      if (sq_rel_thread !== thread || dut.release_onehot !== (N'(1) << e) || sq_rel_rob !== m_rob[e] ||
          sq_rel_kind !== m_kind[e])
        fail($sformatf(
             "release t%0b entries %h rob %0h expected t%0b sq%0d rob %0h",
             sq_rel_thread,
             dut.release_onehot,
             sq_rel_rob,
             thread,
             e,
             m_rob[e]
             ));
      else if (sq_rel_aq !== m_aq[e] || (m_kind[e] == LK_KIND_AMO && sq_rel_amo_op !== m_op[e]))
        fail("release aq or AMO op");
      else if (m_kind[e] == LK_KIND_FENCE) begin
        if (sq_rel_mask0 !== 8'h00 || sq_rel_mask1 !== 8'h00 || sq_rel_data !== 64'd0)
          fail("fence release carries a mask or data");
      end else begin
        masks_of(m_va[e], m_size[e], mask0, mask1);
        if (sq_rel_mask0 !== mask0 || sq_rel_mask1 !== mask1 || sq_rel_size !== m_size[e])
          fail($sformatf(
               "release masks %h %h expected %h %h", sq_rel_mask0, sq_rel_mask1, mask0, mask1));
        if (sq_rel_word0 !== {m_frame0[e], m_va[e][11:3]}) fail("release word0");
        if (mask1 != 0 && sq_rel_word1 !== {m_frame1[e], 9'(m_va[e][11:3] + 9'd1)})
          fail($sformatf(
               "release word1 %h expected %h", sq_rel_word1, {m_frame1[e], 9'(m_va[e][11:3] + 9'd1)}
               ));
        if (m_kind[e] == LK_KIND_LR && sq_rel_data !== 64'd0) fail("LR release carries data");
        if (m_kind[e] != LK_KIND_LR && sq_rel_data !== in_place(m_data[e], m_va[e][2:0]))
          fail($sformatf(
               "release data %h expected %h", sq_rel_data, in_place(m_data[e], m_va[e][2:0])));
      end
    end

    // Registered outputs
    if (sq_free !== e_free) fail($sformatf("sq_free %h expected %h", sq_free, e_free));
    if (sq_std_ready !== {2{e_std_ready}}) fail("sq_std_ready");
    if (sq_wake_std_valid !== e_stdw_valid ||
        (e_stdw_valid && (sq_wake_std_thread !== e_stdw_thread || sq_wake_std_rob !== e_stdw_rob)))
      fail("store-data wake");
    if (sq_wake_drain_valid !== e_drain_valid ||
        (e_drain_valid && (sq_wake_drain_thread !== e_drain_thread || sq_wake_drain_rob !== e_drain_rob)))
      fail("drain wake");
    if (sq_rei_valid !== e_rei_valid)
      fail($sformatf("sq_rei_valid %0b expected %0b", sq_rei_valid, e_rei_valid));
    else if (e_rei_valid && (sq_rei_thread !== e_rei_thread || sq_rei_sq !== e_rei_sq[IW-1:0] ||
                             sq_rei_va !== e_rei_va || sq_rei_size !== e_rei_size))
      fail($sformatf("re-issue sq%0d expected sq%0d", sq_rei_sq, e_rei_sq));

    // Entry export
    busy = '0;
    for (int i = 0; i < N; i++) begin
      bit present;
      present = m_valid[i] || m_linger[i];
      if (sq_fwd_valid[i] !== present) begin
        fail($sformatf("sq_fwd_valid[%0d] %0b expected %0b", i, sq_fwd_valid[i], present));
        continue;
      end
      if (!present) continue;
      if (m_kind[i] == LK_KIND_FENCE || (m_aq[i] && m_kind[i] >= LK_KIND_LR))
        busy[m_thread[i]] = 1'b1;
      if (sq_fwd_thread[i] !== m_thread[i] || sq_fwd_kind[i*3+:3] !== m_kind[i] ||
          sq_fwd_rob[i*8+:8] !== m_rob[i])
        fail($sformatf("export fields of entry %0d", i));
      if (sq_fwd_offv[i] !== m_offv[i]) fail($sformatf("export offv of entry %0d", i));
      if (sq_fwd_committed[i] !== m_committed[i])
        fail($sformatf("export committed of entry %0d", i));
      if (!m_offv[i] && (sq_fwd_pav0[i] !== 1'b0 || sq_fwd_pav1[i] !== 1'b0))
        fail($sformatf("export PA valid of entry %0d before its S1", i));
      if (m_offv[i]) begin
        masks_of(m_va[i], m_size[i], mask0, mask1);
        if (sq_fwd_word[i*9+:9] !== m_va[i][11:3] || sq_fwd_lane[i*3+:3] !== m_va[i][2:0] ||
            sq_fwd_mask0[i*8+:8] !== mask0 || sq_fwd_mask1[i*8+:8] !== mask1)
          fail($sformatf("export offset or masks of entry %0d", i));
        if (sq_fwd_pav0[i] !== m_pav0[i] || sq_fwd_pav1[i] !== m_pav1[i])
          fail($sformatf(
               "export PA valid of entry %0d: %0b%0b expected %0b%0b",
               i,
               sq_fwd_pav1[i],
               sq_fwd_pav0[i],
               m_pav1[i],
               m_pav0[i]
               ));
        if (m_pav0[i] && sq_fwd_frame0[i*28+:28] !== m_frame0[i]) fail("export frame0");
        if (m_pav1[i] && mask1 != 0 && sq_fwd_frame1[i*28+:28] !== m_frame1[i])
          fail("export frame1");
      end
      if (sq_fwd_datav[i] !== m_datav[i]) fail($sformatf("export data valid of entry %0d", i));
      if (m_datav[i] && sq_fwd_data[i*64+:64] !== m_data[i]) fail("export data");
      for (int j = 0; j < N; j++) begin
        if (j != i && (m_valid[j] || m_linger[j]) &&
            sq_fwd_younger[i*N+j] !== (m_seq[i] > m_seq[j]))
          fail($sformatf("age of %0d against %0d", i, j));
      end
    end
    if (sq_order_busy !== busy)
      fail($sformatf("sq_order_busy %b expected %b", sq_order_busy, busy));
  endtask

  // STIMULUS
  int lane_alloc;
  int lane_commit;
  int alloc_entry;
  bit alloc_thread_pick;
  bit alloc_killed_now;
  int commit_entry;
  int commit_thread_pick;
  int s1_entry;
  bit s1_split;
  bit s1_blocked;
  int s2_entry;
  bit s2_half_now;
  int std_entry;
  bit release_fire;
  bit release_thread_now;
  bit [N-1:0] kill_now;

  function automatic int count_of(int t);
    return order[t].size();
  endfunction

  // The thread's uncommitted ops and the next id stay within the core's 128-id window.
  function automatic bit window_room(int t);
    for (int k = 0; k < order[t].size(); k++) begin
      if (!m_committed[order[t][k]])
        return int'(8'(next_rob[t] - m_rob[order[t][k]])) < 127 - ROB_STEP;
    end
    return 1'b1;
  endfunction

  task automatic drive_cycle();
    int candidates[$];
    int t;
    int e;
    bit [7:0] rob;

    kill_valid_last = kill_valid;
    idle_inputs();
    alloc_entry = -1;
    commit_entry = -1;
    s1_entry = -1;
    s2_entry = -1;
    std_entry = -1;
    alloc_killed_now = 0;
    kill_now = '0;

    // Kills, one per thread, both threads in one cycle now and then
    for (int th = 0; th < 2; th++) begin
      if (!stop_traffic && ($urandom_range(999) < 15 || cycle % 997 == 500)) begin
        candidates.delete();
        for (int k = 0; k < order[th].size(); k++)
        if (!m_committed[order[th][k]]) candidates.push_back(order[th][k]);
        kill_valid[th] = 1;
        if (candidates.size() == 0 || $urandom_range(9) == 0) kill_rob[th*8+:8] = next_rob[th];
        else kill_rob[th*8+:8] = m_rob[candidates[$urandom_range(candidates.size()-1)]];
      end

      // A faulted store at the front of the uncommitted part is flushed by the core.
      if (!kill_valid[th]) begin
        for (int k = 0; k < order[th].size(); k++) begin
          e = order[th][k];
          if (!m_committed[e]) begin
            if (m_exc[e] && $urandom_range(3) == 0) begin
              kill_valid[th] = 1;
              kill_rob[th*8+:8] = m_rob[e];
            end
            break;
          end
        end
      end
    end
    if (kill_valid == 2'b11) both_killed++;

    for (int i = 0; i < N; i++)
      kill_now[i] = kill_valid[m_thread[i]] && m_valid[i] && !m_committed[i] &&
          at_or_after(m_rob[i], kill_rob[m_thread[i]*8+:8]);

    // Allocation, with load lanes around it
    for (int lane = 0; lane < 4; lane++) begin
      if ($urandom_range(3) == 0) begin
        alloc_valid[lane] = 1;
        alloc_thread[lane] = $urandom_range(1);
        alloc_kind[lane*3+:3] = LK_KIND_LOAD;
        alloc_rob[lane*8+:8] = $urandom;
        alloc_sq[lane*IW+:IW] = $urandom;
      end
    end
    if (!stop_traffic && (first_after_reset || $urandom_range(99) < 55)) begin
      alloc_thread_pick = $urandom_range(1);
      if (kill_valid != 0 && $urandom_range(3) == 0) alloc_thread_pick = kill_valid[1];
      for (int i = 0; i < N; i++) begin
        if (t_free[i]) begin
          alloc_entry = i;
          break;
        end
      end
      if (alloc_entry >= 0 && count_of(
              alloc_thread_pick
          ) < LK_SQ_CAP && window_room(
              alloc_thread_pick
          )) begin
        bit [2:0] kind;
        int roll;
        lane_alloc = $urandom_range(3);
        roll = $urandom_range(99);
        kind = roll < 70 ? LK_KIND_STORE : roll < 76 ? LK_KIND_FENCE : roll < 84 ? LK_KIND_LR :
            roll < 92 ? LK_KIND_SC : LK_KIND_AMO;
        alloc_valid[lane_alloc] = 1;
        alloc_sq_we[lane_alloc] = 1;
        alloc_thread[lane_alloc] = alloc_thread_pick;
        alloc_kind[lane_alloc*3+:3] = kind;
        alloc_amo_op[lane_alloc*4+:4] = $urandom_range(8);
        alloc_aq[lane_alloc] = $urandom_range(3) == 0;
        alloc_rob[lane_alloc*8+:8] = next_rob[alloc_thread_pick];
        alloc_sq[lane_alloc*IW+:IW] = alloc_entry[IW-1:0];
        alloc_killed_now = kill_valid[alloc_thread_pick] &&
            at_or_after(next_rob[alloc_thread_pick], kill_rob[alloc_thread_pick*8+:8]);
        // The ring rolls back a kill in the next cycle, where this push must meet it.
        if (kill_valid_last[alloc_thread_pick] && !alloc_killed_now) allocs_after_kill++;
      end else begin
        alloc_entry = -1;
      end
    end

    // Commit of one store-kind op
    if ($urandom_range(99) < 60) begin
      commit_thread_pick = $urandom_range(1);
      for (int k = 0; k < order[commit_thread_pick].size(); k++) begin
        e = order[commit_thread_pick][k];
        if (!m_committed[e]) begin
          if (!kill_now[e] && (m_kind[e] == LK_KIND_FENCE ||
              (t_issued[e] && !t_in_pipe[e] && m_offv[e] && m_pav0[e] && m_pav1[e] && !m_exc[e] &&
               !m_walk[e] && !m_rei[e] && (stop_traffic ? (m_kind[e] == LK_KIND_LR || t_std_done[e]) : 1'b1))))
            commit_entry = e;
          break;
        end
      end
      if (commit_entry >= 0) begin
        lane_commit = $urandom_range(3);
        cmt_valid[lane_commit] = 1;
        cmt_thread[lane_commit] = commit_thread_pick[0];
        cmt_rob[lane_commit*8+:8] = m_rob[commit_entry];
        cmt_kind[lane_commit*3+:3] = m_kind[commit_entry];
      end
    end
    for (int lane = 0; lane < 4; lane++) begin
      if (!cmt_valid[lane] && $urandom_range(3) == 0) begin
        cmt_valid[lane] = 1;
        cmt_kind[lane*3+:3] = LK_KIND_LOAD;
        cmt_thread[lane] = $urandom_range(1);
        cmt_rob[lane*8+:8] = $urandom;
      end
    end

    // Store-address pipe, S2 from the schedule
    foreach (s2_schedule[k]) begin
      if (s2_schedule[k].cycle == cycle) begin
        s2_entry = s2_schedule[k].entry;
        s2_half_now = s2_schedule[k].half;
        s2_schedule.delete(k);
        break;
      end
    end
    if (s2_entry >= 0) begin
      int roll;
      roll = $urandom_range(99);
      sta_s2_valid = 1;
      sta_s2_sq = s2_entry[IW-1:0];
      sta_s2_half = s2_half_now;
      sta_s2_miss = roll < 10;
      sta_s2_fault = roll >= 10 && roll < 11;
      sta_s2_frame = s2_half_now ? pending_frame1[s2_entry] : 28'($urandom);
      if (!s2_half_now)
        pending_frame1[s2_entry] = page_cross_seen[s2_entry] ? sta_s2_frame + 28'($urandom_range(
            1, 1000
        )) : sta_s2_frame;
    end

    // S1: re-issued stores first, then new stores. A split S1 holds the next slot.
    s1_blocked = 0;
    foreach (s2_schedule[k])
      if (s2_schedule[k].cycle == cycle + 1 && s2_schedule[k].half) s1_blocked = 1;
    if (!s1_blocked) begin
      if (reissue_pending.size() > 0) begin
        s1_entry = reissue_pending.pop_front();
        sta_s1_va = m_va[s1_entry];
        sta_s1_size = m_size[s1_entry];
      end else if (!stop_traffic || 1) begin
        candidates.delete();
        for (int i = 0; i < N; i++)
        if (m_valid[i] && !t_issued[i] && m_kind[i] != LK_KIND_FENCE) candidates.push_back(i);
        if (candidates.size() > 0 && $urandom_range(99) < 60) begin
          bit [11:0] offset;
          s1_entry = candidates[$urandom_range(candidates.size()-1)];
          if (m_kind[s1_entry] == LK_KIND_STORE) begin
            sta_s1_size = $urandom_range(3);
            offset = $urandom_range(9) < 3 ? 12'hff8 + 12'($urandom_range(7)) : 12'($urandom);
          end else begin
            sta_s1_size = $urandom_range(2, 3);
            offset = 12'($urandom) & (sta_s1_size == 2'd3 ? 12'hff8 : 12'hffc);
          end
          sta_s1_va = {36'($urandom) << 0, offset};
          sta_s1_va[47:12] = {$urandom, 4'($urandom)};
          sta_s1_va[11:0] = offset;
        end
      end
      if (s1_entry >= 0) begin
        bit [7:0] mask0;
        bit [7:0] mask1;
        sta_s1_valid = 1;
        sta_s1_sq = s1_entry[IW-1:0];
        masks_of(sta_s1_va, sta_s1_size, mask0, mask1);
        s1_split = mask1 != 0;
        page_cross_seen[s1_entry] = s1_split && sta_s1_va[11:3] == 9'h1ff;
      end
    end

    // Walks finish now and then
    walk_done[0] = $urandom_range(99) < 5;
    walk_done[1] = $urandom_range(99) < 5;
    sq_rei_ready = $urandom_range(99) < 60;

    // Store data
    if (e_std_ready && $urandom_range(99) < 50) begin
      candidates.delete();
      for (int i = 0; i < N; i++)
      if (m_valid[i] && !t_std_done[i] &&
            (m_kind[i] == LK_KIND_STORE || m_kind[i] == LK_KIND_SC || m_kind[i] == LK_KIND_AMO))
        candidates.push_back(i);
      if (candidates.size() > 0) begin
        std_entry = candidates[$urandom_range(candidates.size()-1)];
        std_valid = 1;
        std_thread = m_thread[std_entry];
        std_sq = std_entry[IW-1:0];
        std_data = {$urandom, $urandom};
      end
    end

    // Store buffer side
    // Long stalls of each thread's ready, at different times, let committed stores fall
    // more than 128 ids behind and let the other thread release meanwhile.
    for (int th = 0; th < 2; th++) begin
      if (stop_traffic) sq_rel_ready[th] = 1'b1;
      else if (((cycle + 700 * th) % 1500) < 400) sq_rel_ready[th] = 1'b0;
      else sq_rel_ready[th] = $urandom_range(99) < 70;
      sq_rel_pair_ready[th] = sq_rel_ready[th] && (stop_traffic || $urandom_range(99) < 60);
    end
    for (int th = 0; th < 2; th++) begin
      if (head_ready(th) && !sq_rel_ready[th] && offer_ok(1 - th)) isolated_releases++;
      if (head_ready(th) && head_two_lines(th) && sq_rel_ready[th] && !sq_rel_pair_ready[th])
        pair_waits++;
    end
    if ($urandom_range(99) < 10) begin
      sb_drain_valid = 1;
      sb_drain_thread = $urandom_range(1);
      sb_drain_rob = $urandom;
    end
  endtask

  // MODEL UPDATE AT THE CLOCK EDGE
  task automatic update_model();
    bit [N-1:0] next_free;
    bit [N-1:0] rei_request;
    bit rei_killed;
    bit rei_load;
    int oldest;
    int killed_count[2];

    next_free = '0;
    release_fire = offer_ok(0) || offer_ok(1);
    release_thread_now = release_thread_model();

    // Linger lasts one cycle
    for (int i = 0; i < N; i++) m_linger[i] = 0;

    // Re-issue register, judged on this cycle's state. The oldest waiter is chosen before the
    // kill, a killed choice loads nothing, and a killed register stays empty for the cycle.
    rei_request = '0;
    for (int i = 0; i < N; i++)
      rei_request[i] = m_rei[i] && m_valid[i] && !m_pass[i];
    oldest = -1;
    for (int i = 0; i < N; i++)
      if (rei_request[i] && (oldest < 0 || m_seq[i] < m_seq[oldest])) oldest = i;
    rei_killed = e_rei_valid && kill_valid[e_rei_thread] &&
        at_or_after(e_rei_rob, kill_rob[e_rei_thread*8+:8]);
    if (e_rei_valid && sq_rei_ready && !rei_killed) begin
      reissue_pending.push_back(e_rei_sq);
      reissues++;
    end
    rei_load = oldest >= 0 && !kill_now[oldest] && (!e_rei_valid || sq_rei_ready);
    if (rei_load) begin
      e_rei_valid = 1;
      e_rei_thread = m_thread[oldest];
      e_rei_sq = oldest;
      e_rei_va = m_va[oldest];
      e_rei_size = m_size[oldest];
      e_rei_rob = m_rob[oldest];
      m_rei[oldest] = 0;
    end else if (sq_rei_ready || rei_killed) begin
      e_rei_valid = 0;
    end

    // Store data and its wake
    e_stdw_valid = 0;
    if (std_entry >= 0) begin
      t_std_done[std_entry] = 1;
      if (m_valid[std_entry] && !kill_now[std_entry]) begin
        m_datav[std_entry] = 1;
        m_data[std_entry] = std_data;
        e_stdw_valid = 1;
        e_stdw_thread = m_thread[std_entry];
        e_stdw_rob = m_rob[std_entry];
      end
    end

    // Drain pass-through
    e_drain_valid = sb_drain_valid;
    e_drain_thread = sb_drain_thread;
    e_drain_rob = sb_drain_rob;

    // Address state
    if (s1_entry >= 0) begin
      bit [7:0] mask0;
      bit [7:0] mask1;
      masks_of(sta_s1_va, sta_s1_size, mask0, mask1);
      m_offv[s1_entry] = 1;
      m_va[s1_entry] = sta_s1_va;
      m_size[s1_entry] = sta_s1_size;
      m_pav0[s1_entry] = 0;
      m_pav1[s1_entry] = mask1 == 0;
      m_walk[s1_entry] = 0;
      m_rei[s1_entry] = 0;
      m_pass[s1_entry] = 1;
      t_issued[s1_entry] = 1;
      t_in_pipe[s1_entry] = 1;
      s2_schedule.push_back('{cycle + 1, s1_entry, 1'b0});
      if (mask1 != 0) begin
        s2_schedule.push_back('{cycle + 2, s1_entry, 1'b1});
      end
    end
    if (s2_entry >= 0) begin
      bit last_half;
      last_half = s2_half_now || (m_mask1[s2_entry] == 0);
      if (sta_s2_fault) m_exc[s2_entry] = 1;
      else if (sta_s2_miss) begin
        m_rei[s2_entry]  = 0;
        m_walk[s2_entry] = 1;
      end else if (s2_half_now) begin
        m_pav1[s2_entry]   = 1;
        m_frame1[s2_entry] = sta_s2_frame;
      end else begin
        m_pav0[s2_entry]   = 1;
        m_frame0[s2_entry] = sta_s2_frame;
      end
      if (last_half) begin
        t_in_pipe[s2_entry] = 0;
        m_pass[s2_entry] = 0;
      end
    end
    if (walk_done != 0) begin
      for (int i = 0; i < N; i++) begin
        if (!(i == s2_entry && sta_s2_miss && !sta_s2_fault) && m_walk[i] &&
            walk_done[m_thread[i]]) begin
          m_walk[i] = 0;
          m_rei[i]  = 1;
        end
      end
    end

    // Commit
    if (commit_entry >= 0) m_committed[commit_entry] = 1;

    // Release
    if (release_fire) begin
      int e;
      e = order[release_thread_now].pop_front();
      m_valid[e] = 0;
      m_linger[e] = 1;
      next_free[e] = 1;
      last_thread = release_thread_now;
      releases++;
      if (page_cross_seen[e] && m_frame0[e] != m_frame1[e]) page_cross_releases++;
    end

    // Flush: the killed entries are the youngest of the ring
    killed_count[0] = 0;
    killed_count[1] = 0;
    for (int i = 0; i < N; i++) begin
      if (kill_now[i]) begin
        m_valid[i]   = 0;
        next_free[i] = 1;
        killed_count[m_thread[i]]++;
        foreach (s2_schedule[k]) if (s2_schedule[k].entry == i) s2_schedule[k].cycle = -1;
        foreach (reissue_pending[k]) if (reissue_pending[k] == i) reissue_pending[k] = -1;
      end
    end
    for (int th = 0; th < 2; th++) begin
      for (int k = 0; k < killed_count[th]; k++) begin
        int e;
        e = order[th].pop_back();
        if (!kill_now[e]) fail($sformatf("flush kills entry %0d that is not at the ring tail", e));
        rollbacks++;
      end
    end
    begin
      int keep[$];
      foreach (reissue_pending[k]) if (reissue_pending[k] >= 0) keep.push_back(reissue_pending[k]);
      reissue_pending = keep;
    end
    for (int th = 0; th < 2; th++) begin
      if (kill_valid[th]) begin
        next_rob[th] = kill_rob[th*8+:8];
        for (int i = 0; i < N; i++)
        if (m_valid[i] && m_committed[i] && m_thread[i] == th && at_or_after(
                m_rob[i], kill_rob[th*8+:8]
            ))
          committed_in_range++;
      end
    end

    // Allocation
    if (alloc_entry >= 0) begin
      t_free[alloc_entry] = 0;
      if (alloc_killed_now) begin
        next_free[alloc_entry] = 1;
        alloc_kills++;
      end else begin
        int e;
        e = alloc_entry;
        m_valid[e] = 1;
        m_thread[e] = alloc_thread_pick;
        m_kind[e] = alloc_kind[lane_alloc*3+:3];
        m_op[e] = alloc_amo_op[lane_alloc*4+:4];
        m_aq[e] = alloc_aq[lane_alloc];
        m_rob[e] = alloc_rob[lane_alloc*8+:8];
        m_seq[e] = seq_counter++;
        m_committed[e] = 0;
        m_offv[e] = 0;
        m_pav0[e] = 0;
        m_pav1[e] = 0;
        m_walk[e] = 0;
        m_rei[e] = 0;
        m_pass[e] = 0;
        m_exc[e] = 0;
        m_datav[e] = 0;
        t_issued[e] = 0;
        t_in_pipe[e] = 0;
        t_std_done[e] = 0;
        page_cross_seen[e] = 0;
        order[alloc_thread_pick].push_back(e);
        next_rob[alloc_thread_pick] = next_rob[alloc_thread_pick] + 8'($urandom_range(1, ROB_STEP));
      end
    end
    for (int i = 0; i < N; i++) if (m_valid[i]) m_mask0[i] = 0;
    for (int i = 0; i < N; i++) begin
      bit [7:0] mask0;
      bit [7:0] mask1;
      if (m_offv[i]) begin
        masks_of(m_va[i], m_size[i], mask0, mask1);
        m_mask0[i] = mask0;
        m_mask1[i] = mask1;
      end else begin
        m_mask1[i] = 0;
      end
    end

    // Frees reach the allocator in the cycle they are reported
    for (int i = 0; i < N; i++) if (e_free[i]) t_free[i] = 1;
    e_free = next_free;
    e_std_ready = 1;
  endtask

  // MAIN LOOP
  task automatic run(int cycles);
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      cycle++;
      drive_cycle();
      if (first_after_reset && alloc_entry >= 0) first_allocs++;
      first_after_reset = 0;
      #1;
      check_outputs();
      @(posedge clk);
      update_model();
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    seq_counter = 0;
    next_rob[0] = 8'($urandom);
    next_rob[1] = 8'($urandom);
    stop_traffic = 0;
    idle_inputs();
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    first_after_reset = 1;

    run(CYCLES / 2);

    // Reset in mid-traffic, then traffic again from the first cycle after it
    @(negedge clk);
    rst_n = 0;
    idle_inputs();
    repeat (2) @(posedge clk);
    model_reset();
    #1 rst_n = 1;
    first_after_reset = 1;
    run(CYCLES / 2);

    // Wind down: no new ops, everything commits and leaves
    stop_traffic = 1;
    run(2000);
    for (int t = 0; t < 2; t++)
    if (order[t].size() != 0)
      fail($sformatf("thread %0d still holds %0d entries after wind-down", t, order[t].size()));
    run(4);
    for (int i = 0; i < N; i++) if (!t_free[i]) fail($sformatf("entry %0d never freed", i));
    if (sq_fwd_valid !== '0) fail("entries still visible after wind-down");

    if (releases < CYCLES / 10) fail($sformatf("only %0d releases", releases));
    if (page_cross_releases == 0) fail("no page-crossing store released");
    if (rollbacks == 0 || reissues == 0 || alloc_kills == 0)
      fail("rollback, re-issue or killed alloc not exercised");
    if (first_allocs != 2) fail("no allocation in the first cycle after a reset");
    if (committed_in_range == 0) fail("no committed entry with a reused ROB id met a flush");
    if (both_killed == 0) fail("no cycle killed both threads");
    if (allocs_after_kill == 0) fail("no allocation in the cycle after a kill of its thread");
    if (isolated_releases == 0) fail("no release while the other thread's ready was low");
    if (pair_waits == 0) fail("no store across two lines waited for the pair ready");
    $display(
        "releases %0d, page-crossing %0d, rolled back %0d, re-issued %0d, killed allocs %0d, committed in a flush range %0d, released past a stalled thread %0d, pair waits %0d, allocs after a kill %0d",
        releases, page_cross_releases, rollbacks, reissues, alloc_kills, committed_in_range,
        isolated_releases, pair_waits, allocs_after_kill);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(10 * (CYCLES + 4000) * 10);
    $fatal(1, "watchdog");
  end

endmodule
