// Fully associative data TLB shared by both threads.
module lk_tlb (
    clk,
    rst_n,

    xlat_satp,
    xlat_priv,
    xlat_sum,
    xlat_mxr,

    sfence_valid,
    sfence_thread,
    sfence_va_valid,
    sfence_va,
    sfence_asid_valid,
    sfence_asid,

    ptw_req_valid,
    ptw_req_ready,
    ptw_req_thread,
    ptw_req_vpn,
    ptw_req_satp,
    ptw_rsp_valid,
    ptw_rsp_thread,
    ptw_rsp_pte,
    ptw_rsp_level,
    ptw_rsp_fault,

    tlb_lookup_valid_s2,
    tlb_lookup_thread_s2,
    tlb_lookup_va_s2,
    tlb_lookup_read_s2,
    tlb_lookup_write_s2,
    tlb_pa_s2,
    tlb_hit_s2,
    tlb_miss_s2,
    tlb_fault_s2,
    tlb_cause_s2,

    tlb_walk_done
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = LK_TLB_PORTS;
  localparam ENTRIES = LK_TLB_ENTRIES;
  localparam PERM_BITS = 6;
  localparam SATP_ASID_LO = 44;
  localparam SATP_MODE_LO = 60;

  input wire clk;
  input wire rst_n;

  // TRANSLATION CONTROL
  input wire [LK_THREADS*LK_SATP_W-1:0] xlat_satp;
  input wire [LK_THREADS*LK_PRIV_W-1:0] xlat_priv;
  input wire [LK_THREADS-1:0] xlat_sum;
  input wire [LK_THREADS-1:0] xlat_mxr;

  input wire sfence_valid;
  input wire [LK_TID_W-1:0] sfence_thread;
  input wire sfence_va_valid;
  // The fence compares whole pages, so its page offset is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_VA_W-1:0] sfence_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sfence_asid_valid;
  input wire [LK_ASID_W-1:0] sfence_asid;

  // PAGE TABLE WALKER
  output wire ptw_req_valid;
  input wire ptw_req_ready;
  output wire [LK_TID_W-1:0] ptw_req_thread;
  output wire [LK_VPN_W-1:0] ptw_req_vpn;
  output wire [LK_SATP_W-1:0] ptw_req_satp;
  input wire ptw_rsp_valid;
  input wire [LK_TID_W-1:0] ptw_rsp_thread;
  input wire [LK_PTE_W-1:0] ptw_rsp_pte;
  input wire [LK_PTW_LEVEL_W-1:0] ptw_rsp_level;
  input wire [LK_PTW_FAULT_W-1:0] ptw_rsp_fault;

  // LOOKUP PORTS
  input wire [PORTS-1:0] tlb_lookup_valid_s2;
  input wire [PORTS*LK_TID_W-1:0] tlb_lookup_thread_s2;
  input wire [PORTS*LK_XLEN-1:0] tlb_lookup_va_s2;
  input wire [PORTS-1:0] tlb_lookup_read_s2;
  input wire [PORTS-1:0] tlb_lookup_write_s2;
  output wire [PORTS*LK_PA_W-1:0] tlb_pa_s2;
  output wire [PORTS-1:0] tlb_hit_s2;
  output wire [PORTS-1:0] tlb_miss_s2;
  output wire [PORTS-1:0] tlb_fault_s2;
  output wire [PORTS*LK_CAUSE_W-1:0] tlb_cause_s2;

  // WALK EVENTS
  output wire [LK_THREADS-1:0] tlb_walk_done;

  // TRANSLATION CONTROL COPIES
  // These load in every cycle and have no reset, so the first lookup after
  // reset sees the values of the last reset cycle.
  reg [LK_THREADS*LK_SATP_W-1:0] satp_q;
  reg [LK_THREADS*LK_PRIV_W-1:0] priv_q;
  reg [LK_THREADS-1:0] sum_q;
  reg [LK_THREADS-1:0] mxr_q;

  always @(posedge clk) begin
    satp_q <= xlat_satp;
    priv_q <= xlat_priv;
    sum_q  <= xlat_sum;
    mxr_q  <= xlat_mxr;
  end

  wire [LK_THREADS-1:0] thread_on;
  wire [LK_THREADS-1:0] thread_sv48;
  wire [LK_THREADS*LK_ASID_W-1:0] thread_asid;
  wire [LK_THREADS-1:0] advance;

  genvar thread;
  generate
    for (thread = 0; thread < LK_THREADS; thread = thread + 1) begin : g_thread
      wire [LK_SATP_W-1:0] satp = satp_q[thread*LK_SATP_W+:LK_SATP_W];
      wire [LK_SATP_MODE_W-1:0] mode = satp[LK_SATP_W-1:SATP_MODE_LO];
      wire [LK_PRIV_W-1:0] priv = priv_q[thread*LK_PRIV_W+:LK_PRIV_W];
      wire changed = (xlat_satp[thread*LK_SATP_W+:LK_SATP_W] != satp) ||
                     (xlat_priv[thread*LK_PRIV_W+:LK_PRIV_W] != priv) ||
                     (xlat_sum[thread] != sum_q[thread]) || (xlat_mxr[thread] != mxr_q[thread]);

      assign thread_sv48[thread] = (mode == LK_SATP_SV48);
      assign thread_on[thread] = ((mode == LK_SATP_SV39) || (mode == LK_SATP_SV48)) &&
                                 (priv != LK_PRIV_M);
      assign thread_asid[thread*LK_ASID_W+:LK_ASID_W] = satp[SATP_ASID_LO+:LK_ASID_W];
      assign advance[thread] = changed || (sfence_valid && (sfence_thread == thread));
    end
  endgenerate

  // LOOKUP VPNS
  wire [PORTS*LK_VPN_W-1:0] lookup_vpn;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_vpn
      assign lookup_vpn[port*LK_VPN_W+:LK_VPN_W] =
          tlb_lookup_va_s2[port*LK_XLEN+LK_PAGE_OFF_W+:LK_VPN_W];
    end
  endgenerate

  // ENTRIES
  wire install_valid;
  wire [LK_TID_W-1:0] install_thread;
  wire [LK_ASID_W-1:0] install_asid;
  wire install_global;
  wire [LK_VPN_W-1:0] install_vpn;
  wire [2:0] install_mask;
  wire [LK_PPN_W-1:0] install_ppn;
  wire install_beyond;
  wire [PERM_BITS-1:0] install_perm;
  wire [ENTRIES-1:0] install_onehot;

  wire [ENTRIES-1:0] entry_valid;
  wire [ENTRIES*LK_TID_W-1:0] entry_thread;
  wire [ENTRIES*3-1:0] entry_mask;
  wire [ENTRIES*LK_PPN_W-1:0] entry_ppn;
  wire [ENTRIES-1:0] entry_beyond;
  wire [ENTRIES*PERM_BITS-1:0] entry_perm;
  wire [ENTRIES-1:0] entry_overlap;
  wire [ENTRIES-1:0] entry_fenced;
  wire [ENTRIES*PORTS-1:0] entry_match;  // entry-major
  wire [PORTS*ENTRIES-1:0] port_match;  // port-major
  wire [PORTS-1:0] port_touch;
  wire [ENTRIES-1:0] entry_touch;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      lk_tlb_entry u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .lookup_thread(tlb_lookup_thread_s2),
          .lookup_vpn(lookup_vpn),
          .thread_asid(thread_asid),
          .sfence_valid(sfence_valid),
          .sfence_thread(sfence_thread),
          .sfence_va_valid(sfence_va_valid),
          .sfence_vpn(sfence_va[LK_VA_W-1:LK_PAGE_OFF_W]),
          .sfence_asid_valid(sfence_asid_valid),
          .sfence_asid(sfence_asid),
          .install_any(install_valid),
          .install_here(install_onehot[entry]),
          .install_thread(install_thread),
          .install_asid(install_asid),
          .install_global(install_global),
          .install_vpn(install_vpn),
          .install_mask(install_mask),
          .install_ppn(install_ppn),
          .install_beyond(install_beyond),
          .install_perm(install_perm),
          .entry_valid(entry_valid[entry]),
          .entry_thread(entry_thread[entry*LK_TID_W+:LK_TID_W]),
          .entry_mask(entry_mask[entry*3+:3]),
          .entry_ppn(entry_ppn[entry*LK_PPN_W+:LK_PPN_W]),
          .entry_beyond(entry_beyond[entry]),
          .entry_perm(entry_perm[entry*PERM_BITS+:PERM_BITS]),
          .entry_match(entry_match[entry*PORTS+:PORTS]),
          .entry_overlap(entry_overlap[entry]),
          .entry_fenced(entry_fenced[entry])
      );

      for (port = 0; port < PORTS; port = port + 1) begin : g_transpose
        assign port_match[port*ENTRIES+entry] = entry_match[entry*PORTS+port];
      end

      assign entry_touch[entry] = |(entry_match[entry*PORTS+:PORTS] & port_touch);
    end
  endgenerate

  // LOOKUP PORTS
  wire [LK_THREADS-1:0] held_valid;
  wire [LK_THREADS-1:0] held_access;
  wire [LK_THREADS*LK_VPN_W-1:0] held_vpn;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      lk_tlb_port u_port (
          .lookup_valid(tlb_lookup_valid_s2[port]),
          .lookup_thread(tlb_lookup_thread_s2[port*LK_TID_W+:LK_TID_W]),
          .lookup_va(tlb_lookup_va_s2[port*LK_XLEN+:LK_XLEN]),
          .lookup_read(tlb_lookup_read_s2[port]),
          .lookup_write(tlb_lookup_write_s2[port]),
          .thread_on(thread_on),
          .thread_sv48(thread_sv48),
          .thread_priv(priv_q),
          .thread_sum(sum_q),
          .thread_mxr(mxr_q),
          .held_valid(held_valid),
          .held_access(held_access),
          .held_vpn(held_vpn),
          .entry_match(port_match[port*ENTRIES+:ENTRIES]),
          .entry_mask(entry_mask),
          .entry_ppn(entry_ppn),
          .entry_beyond(entry_beyond),
          .entry_perm(entry_perm),
          .pa(tlb_pa_s2[port*LK_PA_W+:LK_PA_W]),
          .hit(tlb_hit_s2[port]),
          .miss(tlb_miss_s2[port]),
          .fault(tlb_fault_s2[port]),
          .cause(tlb_cause_s2[port*LK_CAUSE_W+:LK_CAUSE_W]),
          .touch(port_touch[port])
      );
    end
  endgenerate

  // WALKS
  lk_tlb_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_miss(tlb_miss_s2),
      .lookup_thread(tlb_lookup_thread_s2),
      .lookup_vpn(lookup_vpn),
      .thread_satp(satp_q),
      .advance(advance),
      .ptw_req_valid(ptw_req_valid),
      .ptw_req_ready(ptw_req_ready),
      .ptw_req_thread(ptw_req_thread),
      .ptw_req_vpn(ptw_req_vpn),
      .ptw_req_satp(ptw_req_satp),
      .ptw_rsp_valid(ptw_rsp_valid),
      .ptw_rsp_thread(ptw_rsp_thread),
      .ptw_rsp_pte(ptw_rsp_pte),
      .ptw_rsp_level(ptw_rsp_level),
      .ptw_rsp_fault(ptw_rsp_fault),
      .install_valid(install_valid),
      .install_thread(install_thread),
      .install_asid(install_asid),
      .install_global(install_global),
      .install_vpn(install_vpn),
      .install_mask(install_mask),
      .install_ppn(install_ppn),
      .install_beyond(install_beyond),
      .install_perm(install_perm),
      .walk_done(tlb_walk_done),
      .held_valid(held_valid),
      .held_access(held_access),
      .held_vpn(held_vpn)
  );

  // REPLACEMENT
  lk_tlb_repl u_repl (
      .clk(clk),
      .rst_n(rst_n),
      .entry_valid(entry_valid),
      .entry_thread(entry_thread),
      .entry_touch(entry_touch),
      .entry_overlap(entry_overlap),
      .entry_fenced(entry_fenced),
      .install_valid(install_valid),
      .install_thread(install_thread),
      .install_onehot(install_onehot)
  );

endmodule
