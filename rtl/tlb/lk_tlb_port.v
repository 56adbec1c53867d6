// PA select, permission check and outcome of one TLB lookup port.
module lk_tlb_port (
    lookup_valid,
    lookup_thread,
    lookup_va,
    lookup_read,
    lookup_write,

    thread_on,
    thread_sv48,
    thread_priv,
    thread_sum,
    thread_mxr,
    held_valid,
    held_access,
    held_vpn,

    entry_match,
    entry_mask,
    entry_ppn,
    entry_beyond,
    entry_perm,

    pa,
    hit,
    miss,
    fault,
    cause,
    touch
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = LK_TLB_ENTRIES;
  localparam PERM_BITS = 6;
  localparam PERM_R = 0;
  localparam PERM_W = 1;
  localparam PERM_X = 2;
  localparam PERM_U = 3;
  localparam PERM_A = 4;
  localparam PERM_D = 5;

  input wire lookup_valid;
  input wire [LK_TID_W-1:0] lookup_thread;
  input wire [LK_XLEN-1:0] lookup_va;
  input wire lookup_read;
  input wire lookup_write;

  input wire [LK_THREADS-1:0] thread_on;
  input wire [LK_THREADS-1:0] thread_sv48;
  input wire [LK_THREADS*LK_PRIV_W-1:0] thread_priv;
  input wire [LK_THREADS-1:0] thread_sum;
  input wire [LK_THREADS-1:0] thread_mxr;
  input wire [LK_THREADS-1:0] held_valid;
  input wire [LK_THREADS-1:0] held_access;
  input wire [LK_THREADS*LK_VPN_W-1:0] held_vpn;

  input wire [ENTRIES-1:0] entry_match;
  input wire [ENTRIES*3-1:0] entry_mask;
  input wire [ENTRIES*LK_PPN_W-1:0] entry_ppn;
  input wire [ENTRIES-1:0] entry_beyond;
  input wire [ENTRIES*PERM_BITS-1:0] entry_perm;

  output wire [LK_PA_W-1:0] pa;
  output wire hit;
  output wire miss;
  output wire fault;
  output wire [LK_CAUSE_W-1:0] cause;
  output wire touch;  // sets the reference bits of entry_match

  // PPN AND PERMISSION SELECT
  // Separate AND-OR trees so the PA never waits for the permission bits.
  reg [LK_PPN_W-1:0] ppn_sel;
  reg [2:0] mask_sel;
  reg [PERM_BITS-1:0] perm_sel;
  reg beyond_sel;
  integer entry;

  always @(*) begin
    ppn_sel = {LK_PPN_W{1'b0}};
    mask_sel = 3'b000;
    perm_sel = {PERM_BITS{1'b0}};
    beyond_sel = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      ppn_sel = ppn_sel | ({LK_PPN_W{entry_match[entry]}} & entry_ppn[entry*LK_PPN_W+:LK_PPN_W]);
      mask_sel = mask_sel | ({3{entry_match[entry]}} & entry_mask[entry*3+:3]);
      perm_sel = perm_sel | ({PERM_BITS{entry_match[entry]}} & entry_perm[entry*PERM_BITS+:PERM_BITS]);
      beyond_sel = beyond_sel | (entry_match[entry] & entry_beyond[entry]);
    end
  end

  // PHYSICAL ADDRESS
  // Superpage PPNs are installed with their low bits zero, so the VA bits
  // can be ORed in under the page mask.
  wire on = thread_on[lookup_thread];
  wire [LK_PPN_W-1:0] va_low = {
    1'b0,
    lookup_va[38:30] & {9{mask_sel[2]}},
    lookup_va[29:21] & {9{mask_sel[1]}},
    lookup_va[20:12] & {9{mask_sel[0]}}
  };
  wire [LK_PA_W-1:0] pa_mapped = {ppn_sel | va_low, lookup_va[LK_PAGE_OFF_W-1:0]};

  assign pa = on ? pa_mapped : lookup_va[LK_PA_W-1:0];

  // PERMISSION CHECK
  wire [LK_PRIV_W-1:0] priv = thread_priv[lookup_thread*LK_PRIV_W+:LK_PRIV_W];
  wire user = (priv == LK_PRIV_U);
  wire needs_read = lookup_read || !lookup_write;
  wire readable = perm_sel[PERM_R] || (thread_mxr[lookup_thread] && perm_sel[PERM_X]);
  wire perm_fail = (user && !perm_sel[PERM_U]) ||
                   (!user && perm_sel[PERM_U] && !thread_sum[lookup_thread]) ||
                   (needs_read && !readable) ||
                   (lookup_write && !perm_sel[PERM_W]) ||
                   !perm_sel[PERM_A] ||
                   (lookup_write && !perm_sel[PERM_D]);

  // CANONICAL CHECK
  wire sign_sv39_ok = (&lookup_va[63:38]) || !(|lookup_va[63:38]);
  wire sign_sv48_ok = (&lookup_va[63:47]) || !(|lookup_va[63:47]);
  wire canonical = thread_sv48[lookup_thread] ? sign_sv48_ok : sign_sv39_ok;

  // OUTCOME
  wire any_match = |entry_match;
  wire held_hit = held_valid[lookup_thread] &&
                  (held_vpn[lookup_thread*LK_VPN_W+:LK_VPN_W] == lookup_va[47:12]);
  wire bare_beyond = |lookup_va[LK_XLEN-1:LK_PA_W];

  reg out_hit;
  reg out_miss;
  reg out_page;
  reg out_access;

  always @(*) begin
    out_hit = 1'b0;
    out_miss = 1'b0;
    out_page = 1'b0;
    out_access = 1'b0;
    if (!on) begin
      out_access = bare_beyond;
      out_hit = !bare_beyond;
    end else if (!canonical) begin
      out_page = 1'b1;
    end else if (any_match) begin
      out_page = perm_fail;
      out_access = !perm_fail && beyond_sel;
      out_hit = !perm_fail && !beyond_sel;
    end else if (held_hit) begin
      out_page   = !held_access[lookup_thread];
      out_access = held_access[lookup_thread];
    end else begin
      out_miss = 1'b1;
    end
  end

  assign hit = lookup_valid && out_hit;
  assign miss = lookup_valid && out_miss;
  assign fault = lookup_valid && (out_page || out_access);
  assign cause = out_page ? (lookup_write ? LK_CAUSE_ST_PAGE : LK_CAUSE_LD_PAGE) :
                            (lookup_write ? LK_CAUSE_ST_ACCESS : LK_CAUSE_LD_ACCESS);
  assign touch = lookup_valid && on;

endmodule
