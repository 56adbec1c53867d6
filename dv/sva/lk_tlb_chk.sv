// Bound checker of the data TLB.
module lk_tlb_chk (
    input logic clk,
    input logic rst_n,

    input logic [127:0] xlat_satp,
    input logic [3:0] xlat_priv,
    input logic [1:0] xlat_sum,
    input logic [1:0] xlat_mxr,
    input logic sfence_valid,
    input logic sfence_thread,

    input logic ptw_req_valid,
    input logic ptw_req_ready,
    input logic ptw_req_thread,
    input logic [35:0] ptw_req_vpn,
    input logic [63:0] ptw_req_satp,
    input logic ptw_rsp_valid,
    input logic ptw_rsp_thread,

    input logic [2:0] tlb_lookup_valid_s2,
    input logic [2:0] tlb_hit_s2,
    input logic [2:0] tlb_miss_s2,
    input logic [2:0] tlb_fault_s2,
    input logic [1:0] tlb_walk_done,

    input logic [3*48-1:0] port_match,
    input logic [47:0] install_onehot,
    input logic install_valid,
    input logic install_thread,
    input logic hold,
    input logic rsp_take,
    input logic rsp_thread,
    input logic [1:0] capture,
    input logic [47:0] entry_valid,
    input logic [47:0] entry_thread
);

  // WALKS SEEN AT THE PORTS
  logic [1:0] outstanding;
  wire accept = ptw_req_valid && ptw_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 2'b00;
    else
      for (int t = 0; t < 2; t++) begin
        if (ptw_rsp_valid && ptw_rsp_thread == t) outstanding[t] <= 1'b0;
        if (accept && ptw_req_thread == t) outstanding[t] <= 1'b1;
      end
  end

  // GENERATIONS
  // Counted here from the inputs alone. A walk records the count at its
  // capture and is stale once any advance follows, its response cycle included.
  logic [127:0] satp_prev;
  logic [3:0] priv_prev;
  logic [1:0] sum_prev, mxr_prev;
  int unsigned generation[2];
  int unsigned walk_generation[2];
  logic [1:0] advance;

  always_comb
    for (int t = 0; t < 2; t++)
      advance[t] = (sfence_valid && sfence_thread == t) ||
                   xlat_satp[t*64+:64] != satp_prev[t*64+:64] ||
                   xlat_priv[t*2+:2] != priv_prev[t*2+:2] ||
                   xlat_sum[t] != sum_prev[t] || xlat_mxr[t] != mxr_prev[t];

  always_ff @(posedge clk) begin
    satp_prev <= xlat_satp;
    priv_prev <= xlat_priv;
    sum_prev  <= xlat_sum;
    mxr_prev  <= xlat_mxr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation[0] <= 0;
      generation[1] <= 0;
      walk_generation[0] <= 0;
      walk_generation[1] <= 0;
    end else
      for (int t = 0; t < 2; t++) begin
        if (capture[t]) walk_generation[t] <= generation[t];
        generation[t] <= generation[t] + advance[t];
      end
  end

  // A wire, not a function of module variables, so that the assertions
  // sample it before the edge like any other signal.
  logic [1:0] stale;
  always_comb
    for (int t = 0; t < 2; t++) stale[t] = (generation[t] + advance[t]) != walk_generation[t];

  // REQUEST HANDSHAKE
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptw_req_valid && !ptw_req_ready |=> ptw_req_valid && $stable(ptw_req_thread) &&
      $stable(ptw_req_vpn) && $stable(ptw_req_satp));

  // A reset that is low from time zero has no falling edge, so the first
  // clock edge is where the flops take it.
  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  a_req_low_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !ptw_req_valid);

  // ONE WALK PER THREAD
  a_one_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> !outstanding[ptw_req_thread]);

  // A response without an accepted request is ignored by the unit, so it is
  // covered here rather than refused.
  c_stray_response :
  cover property (@(posedge clk) disable iff (!rst_n)
    ptw_rsp_valid && !outstanding[ptw_rsp_thread]);

  generate
    for (genvar t = 0; t < 2; t++) begin : g_thread
      a_done_after_rsp :
      assert property (@(posedge clk) disable iff (!rst_n)
        ptw_rsp_valid && ptw_rsp_thread == t && outstanding[t] |-> ##2 tlb_walk_done[t]);
      a_done_only_after_rsp :
      assert property (@(posedge clk) disable iff (!rst_n)
        tlb_walk_done[t] |-> $past(ptw_rsp_valid && ptw_rsp_thread == t, 2));
    end
  endgenerate

  // NO INSTALL OR FAULT FROM A STALE WALK
  a_install_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_valid |-> !stale[install_thread]);

  a_hold_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold |-> !stale[rsp_thread]);

  a_install_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(install_onehot) && (install_valid == |install_onehot));

  // LOOKUP OUTCOME
  generate
    for (genvar p = 0; p < 3; p++) begin : g_port
      a_onehot_match :
      assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(port_match[p*48+:48]));
      a_one_outcome :
      assert property (@(posedge clk) disable iff (!rst_n)
        tlb_lookup_valid_s2[p] ? $onehot({tlb_hit_s2[p], tlb_miss_s2[p], tlb_fault_s2[p]}) :
                                 !(tlb_hit_s2[p] || tlb_miss_s2[p] || tlb_fault_s2[p]));
      c_miss :
      cover property (@(posedge clk) disable iff (!rst_n) tlb_miss_s2[p]);
    end
  endgenerate

  c_stale_response :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_take && stale[rsp_thread]);

  // PER-THREAD LIMIT
  // The replacement clears a fenced thread's limit flag without a recount,
  // which is exact only while no thread holds more than 40 entries.
  generate
    for (genvar t = 0; t < 2; t++) begin : g_limit
      a_thread_max :
      assert property (@(posedge clk) disable iff (!rst_n)
        $countones(entry_valid & (t == 0 ? ~entry_thread : entry_thread)) <= 40);
    end
  endgenerate

endmodule

bind lk_tlb lk_tlb_chk u_lk_tlb_chk (
    .port_match(port_match),
    .install_onehot(install_onehot),
    .install_valid(install_valid),
    .install_thread(install_thread),
    .hold(u_walk.hold),
    .rsp_take(u_walk.rsp_take),
    .rsp_thread(u_walk.rsp_thread_q),
    .capture(u_walk.capture),
    .*
);
