// One data TLB entry with its lookup, fence and overlap comparators.
module lk_tlb_entry (
    clk,
    rst_n,

    lookup_thread,
    lookup_vpn,
    thread_asid,

    sfence_valid,
    sfence_thread,
    sfence_va_valid,
    sfence_vpn,
    sfence_asid_valid,
    sfence_asid,

    install_any,
    install_here,
    install_thread,
    install_asid,
    install_global,
    install_vpn,
    install_mask,
    install_ppn,
    install_beyond,
    install_perm,

    entry_valid,
    entry_thread,
    entry_mask,
    entry_ppn,
    entry_beyond,
    entry_perm,
    entry_match,
    entry_overlap,
    entry_fenced
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = LK_TLB_PORTS;
  localparam PERM_BITS = 6;  // R W X U A D

  input wire clk;
  input wire rst_n;

  input wire [PORTS*LK_TID_W-1:0] lookup_thread;
  input wire [PORTS*LK_VPN_W-1:0] lookup_vpn;
  input wire [LK_THREADS*LK_ASID_W-1:0] thread_asid;

  input wire sfence_valid;
  input wire [LK_TID_W-1:0] sfence_thread;
  input wire sfence_va_valid;
  input wire [LK_VPN_W-1:0] sfence_vpn;
  input wire sfence_asid_valid;
  input wire [LK_ASID_W-1:0] sfence_asid;

  input wire install_any;
  input wire install_here;
  input wire [LK_TID_W-1:0] install_thread;
  input wire [LK_ASID_W-1:0] install_asid;
  input wire install_global;
  input wire [LK_VPN_W-1:0] install_vpn;
  input wire [2:0] install_mask;
  input wire [LK_PPN_W-1:0] install_ppn;
  input wire install_beyond;
  input wire [PERM_BITS-1:0] install_perm;

  output wire entry_valid;
  output wire [LK_TID_W-1:0] entry_thread;
  output wire [2:0] entry_mask;  // VPN groups 0..2 ignored
  output wire [LK_PPN_W-1:0] entry_ppn;
  output wire entry_beyond;
  output wire [PERM_BITS-1:0] entry_perm;
  output wire [PORTS-1:0] entry_match;
  output wire entry_overlap;  // overlaps this cycle's install, if there is one
  output wire entry_fenced;  // killed by the fence

  reg valid_q;
  reg [LK_TID_W-1:0] thread_q;
  reg [LK_ASID_W-1:0] asid_q;
  reg global_q;
  reg [LK_VPN_W-1:0] vpn_q;
  reg [2:0] mask_q;
  reg [LK_PPN_W-1:0] ppn_q;
  reg beyond_q;
  reg [PERM_BITS-1:0] perm_q;

  // VPN compare in four 9-bit groups, the low ones masked by page size
  function vpn_covers;
    input [LK_VPN_W-1:0] entry_vpn;
    input [2:0] mask;
    input [LK_VPN_W-1:0] vpn;
    begin
      vpn_covers = (entry_vpn[35:27] == vpn[35:27]) &&
                   (mask[2] || (entry_vpn[26:18] == vpn[26:18])) &&
                   (mask[1] || (entry_vpn[17:9] == vpn[17:9])) &&
                   (mask[0] || (entry_vpn[8:0] == vpn[8:0]));
    end
  endfunction

  // LOOKUP MATCH
  wire [LK_ASID_W-1:0] own_asid = thread_asid[thread_q*LK_ASID_W+:LK_ASID_W];
  wire asid_ok = global_q || (asid_q == own_asid);

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [LK_TID_W-1:0] thread = lookup_thread[port*LK_TID_W+:LK_TID_W];
      wire [LK_VPN_W-1:0] vpn = lookup_vpn[port*LK_VPN_W+:LK_VPN_W];
      wire covers = vpn_covers(vpn_q, mask_q, vpn);
      assign entry_match[port] = valid_q && asid_ok && (thread_q == thread) && covers;
    end
  endgenerate

  // FENCE MATCH
  wire fence_asid_ok = !sfence_asid_valid || (!global_q && (asid_q == sfence_asid));
  wire fence_va_ok = !sfence_va_valid || vpn_covers(vpn_q, mask_q, sfence_vpn);
  wire fence_kill = sfence_valid && (thread_q == sfence_thread) && fence_asid_ok && fence_va_ok;

  // OVERLAP WITH AN INSTALL
  // Either page size may be the larger one, so a group is skipped when
  // either side masks it.
  wire [2:0] either_mask = mask_q | install_mask;
  wire overlap_asid = global_q || install_global || (asid_q == install_asid);
  wire overlap_vpn = vpn_covers(vpn_q, either_mask, install_vpn);
  wire overlap = (thread_q == install_thread) && overlap_asid && overlap_vpn;
  wire overlap_kill = install_any && overlap;

  wire entry_kill = valid_q && (fence_kill || overlap_kill);  // an install here wins

  assign entry_overlap = valid_q && overlap;
  assign entry_fenced  = valid_q && fence_kill;

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else if (install_here) valid_q <= 1'b1;
    else if (entry_kill) valid_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (install_here) begin
      thread_q <= install_thread;
      asid_q   <= install_asid;
      global_q <= install_global;
      vpn_q    <= install_vpn;
      mask_q   <= install_mask;
      ppn_q    <= install_ppn;
      beyond_q <= install_beyond;
      perm_q   <= install_perm;
    end
  end

  assign entry_valid  = valid_q;
  assign entry_thread = thread_q;
  assign entry_mask   = mask_q;
  assign entry_ppn    = ppn_q;
  assign entry_beyond = beyond_q;
  assign entry_perm   = perm_q;

endmodule
