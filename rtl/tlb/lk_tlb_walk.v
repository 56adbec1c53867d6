// Walk control, held faults and leaf checks of the data TLB.
module lk_tlb_walk (
    clk,
    rst_n,

    lookup_miss,
    lookup_thread,
    lookup_vpn,
    thread_satp,
    advance,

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

    install_valid,
    install_thread,
    install_asid,
    install_global,
    install_vpn,
    install_mask,
    install_ppn,
    install_beyond,
    install_perm,

    walk_done,
    held_valid,
    held_access,
    held_vpn
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = LK_TLB_PORTS;
  localparam PORT_W = 2;
  localparam PERM_BITS = 6;
  localparam LEVEL_BITS = 9;

  // PTE FIELDS
  localparam PTE_V = 0;
  localparam PTE_R = 1;
  localparam PTE_W = 2;
  localparam PTE_X = 3;
  localparam PTE_U = 4;
  localparam PTE_G = 5;
  localparam PTE_A = 6;
  localparam PTE_D = 7;
  localparam PTE_PPN_LO = 10;
  localparam PTE_PPN_HI = 53;
  localparam PTE_RSVD_LO = 54;

  // SATP FIELDS
  localparam SATP_ASID_LO = 44;
  localparam SATP_MODE_LO = 60;

  input wire clk;
  input wire rst_n;

  input wire [PORTS-1:0] lookup_miss;
  input wire [PORTS*LK_TID_W-1:0] lookup_thread;
  input wire [PORTS*LK_VPN_W-1:0] lookup_vpn;
  input wire [LK_THREADS*LK_SATP_W-1:0] thread_satp;
  input wire [LK_THREADS-1:0] advance;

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

  output wire install_valid;
  output wire [LK_TID_W-1:0] install_thread;
  output wire [LK_ASID_W-1:0] install_asid;
  output wire install_global;
  output wire [LK_VPN_W-1:0] install_vpn;
  output wire [2:0] install_mask;
  output wire [LK_PPN_W-1:0] install_ppn;
  output wire install_beyond;
  output wire [PERM_BITS-1:0] install_perm;

  output wire [LK_THREADS-1:0] walk_done;
  output wire [LK_THREADS-1:0] held_valid;
  output wire [LK_THREADS-1:0] held_access;
  output wire [LK_THREADS*LK_VPN_W-1:0] held_vpn;

  reg [LK_THREADS-1:0] busy_q;  // captured, response not yet seen
  reg [LK_THREADS-1:0] sent_q;  // request accepted by the walker
  reg [LK_THREADS-1:0] stale_q;
  reg [LK_THREADS*LK_VPN_W-1:0] vpn_q;
  reg [LK_THREADS*LK_SATP_W-1:0] satp_q;
  reg lock_q;
  reg [LK_TID_W-1:0] lock_thread_q;
  reg [LK_TID_W-1:0] last_thread_q;
  reg [LK_THREADS-1:0] done_q;
  reg [LK_THREADS-1:0] held_q;
  reg [LK_THREADS-1:0] held_access_q;
  reg [LK_THREADS*LK_VPN_W-1:0] held_vpn_q;

  // WAITING MISSES AND CAPTURE
  // Each port keeps its latest miss that neither started nor shares a walk,
  // and an idle thread walks for the first candidate port from a rotating
  // start, so no port loses every capture to the others.
  reg [LK_THREADS*PORTS-1:0] wait_q;
  reg [LK_THREADS*PORTS*LK_VPN_W-1:0] wait_vpn_q;
  reg [LK_THREADS*PORT_W-1:0] start_q;

  reg [LK_THREADS-1:0] capture;
  reg [LK_THREADS*LK_VPN_W-1:0] capture_vpn;
  reg [LK_THREADS*PORT_W-1:0] start_d;
  reg [LK_THREADS*PORTS-1:0] wait_d;
  reg [LK_THREADS*PORTS*LK_VPN_W-1:0] wait_vpn_d;
  reg [PORTS-1:0] miss_now;
  reg [PORTS-1:0] candidate;
  reg [PORTS-1:0] ranked;
  reg [PORTS-1:0] first;
  reg [PORTS-1:0] winner;
  reg [LK_VPN_W-1:0] chosen_vpn;
  reg [PORTS*LK_VPN_W-1:0] candidate_vpn;
  reg [PORT_W:0] order;  // start plus step reaches 2 x (PORTS - 1)
  reg [PORT_W-1:0] won;
  reg shares;
  reg lookup_captured;
  reg wait_captured;
  integer thread;
  integer port;
  integer other;
  integer step;

  // VPN compares that need no miss, kept off the late capture path
  reg [PORTS*PORTS-1:0] lookup_same;
  reg [LK_THREADS*PORTS-1:0] lookup_in_walk;
  reg [LK_THREADS*PORTS*PORTS-1:0] wait_same_lookup;  // [thread][waiting port][lookup port]
  reg [LK_THREADS*PORTS*PORTS-1:0] wait_same_wait;
  integer left;
  integer right;
  integer owner;

  always @(*) begin
    lookup_same = {PORTS * PORTS{1'b0}};
    lookup_in_walk = {LK_THREADS * PORTS{1'b0}};
    wait_same_lookup = {LK_THREADS * PORTS * PORTS{1'b0}};
    wait_same_wait = {LK_THREADS * PORTS * PORTS{1'b0}};
    for (left = 0; left < PORTS; left = left + 1) begin
      for (right = 0; right < PORTS; right = right + 1) begin
        lookup_same[left*PORTS+right] =
            lookup_vpn[left*LK_VPN_W+:LK_VPN_W] == lookup_vpn[right*LK_VPN_W+:LK_VPN_W];
      end
    end
    for (owner = 0; owner < LK_THREADS; owner = owner + 1) begin
      for (left = 0; left < PORTS; left = left + 1) begin
        lookup_in_walk[owner*PORTS+left] =
            lookup_vpn[left*LK_VPN_W+:LK_VPN_W] == vpn_q[owner*LK_VPN_W+:LK_VPN_W];
        for (right = 0; right < PORTS; right = right + 1) begin
          wait_same_lookup[(owner*PORTS+left)*PORTS+right] =
              wait_vpn_q[(owner*PORTS+left)*LK_VPN_W+:LK_VPN_W] == lookup_vpn[right*LK_VPN_W+:LK_VPN_W];
          wait_same_wait[(owner*PORTS+left)*PORTS+right] =
              wait_vpn_q[(owner*PORTS+left)*LK_VPN_W+:LK_VPN_W] ==
              wait_vpn_q[(owner*PORTS+right)*LK_VPN_W+:LK_VPN_W];
        end
      end
    end
  end

  always @(*) begin
    capture = {LK_THREADS{1'b0}};
    capture_vpn = {LK_THREADS * LK_VPN_W{1'b0}};
    start_d = start_q;
    wait_d = wait_q;
    wait_vpn_d = wait_vpn_q;
    miss_now = {PORTS{1'b0}};
    candidate = {PORTS{1'b0}};
    ranked = {PORTS{1'b0}};
    first = {PORTS{1'b0}};
    winner = {PORTS{1'b0}};
    chosen_vpn = {LK_VPN_W{1'b0}};
    candidate_vpn = {PORTS * LK_VPN_W{1'b0}};
    order = {PORT_W + 1{1'b0}};
    won = {PORT_W{1'b0}};
    shares = 1'b0;
    lookup_captured = 1'b0;
    wait_captured = 1'b0;
    for (thread = 0; thread < LK_THREADS; thread = thread + 1) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        miss_now[port] = lookup_miss[port] && (lookup_thread[port*LK_TID_W+:LK_TID_W] == thread[LK_TID_W-1:0]);
        candidate[port] = miss_now[port] || wait_q[thread*PORTS+port];
        candidate_vpn[port*LK_VPN_W+:LK_VPN_W] = miss_now[port] ? lookup_vpn[port*LK_VPN_W+:LK_VPN_W] :
            wait_vpn_q[(thread*PORTS+port)*LK_VPN_W+:LK_VPN_W];
      end

      // Ports are ranked from the start port, and the first candidate in
      // that order wins.
      ranked = {PORTS{1'b0}};
      for (step = 0; step < PORTS; step = step + 1) begin
        for (port = 0; port < PORTS; port = port + 1) begin
          order = {1'b0, start_q[thread*PORT_W+:PORT_W]} + step[PORT_W:0];
          if (order >= PORTS[PORT_W:0]) order = order - PORTS[PORT_W:0];
          if (order == port[PORT_W:0]) ranked[step] = candidate[port];
        end
      end
      first  = ranked & (~ranked + 1'b1);
      winner = {PORTS{1'b0}};
      for (step = 0; step < PORTS; step = step + 1) begin
        for (port = 0; port < PORTS; port = port + 1) begin
          order = {1'b0, start_q[thread*PORT_W+:PORT_W]} + step[PORT_W:0];
          if (order >= PORTS[PORT_W:0]) order = order - PORTS[PORT_W:0];
          if (order == port[PORT_W:0]) winner[port] = winner[port] | first[step];
        end
      end
      won = {PORT_W{1'b0}};
      chosen_vpn = {LK_VPN_W{1'b0}};
      for (port = 0; port < PORTS; port = port + 1) begin
        if (winner[port]) won = port[PORT_W-1:0];
        chosen_vpn = chosen_vpn | ({LK_VPN_W{winner[port]}} & candidate_vpn[port*LK_VPN_W+:LK_VPN_W]);
      end

      capture[thread] = !busy_q[thread] && (|candidate);
      capture_vpn[thread*LK_VPN_W+:LK_VPN_W] = chosen_vpn;
      if (capture[thread])
        start_d[thread*PORT_W+:PORT_W] = (won == PORTS[PORT_W-1:0] - 1'b1) ? {PORT_W{1'b0}} : won + 1'b1;

      for (port = 0; port < PORTS; port = port + 1) begin
        lookup_captured = 1'b0;
        wait_captured   = 1'b0;
        for (other = 0; other < PORTS; other = other + 1) begin
          lookup_captured = lookup_captured || (winner[other] && (miss_now[other] ?
              lookup_same[port*PORTS+other] : wait_same_lookup[(thread*PORTS+other)*PORTS+port]));
          wait_captured = wait_captured || (winner[other] && (miss_now[other] ?
              wait_same_lookup[(thread*PORTS+port)*PORTS+other] : wait_same_wait[(thread*PORTS+port)*PORTS+other]));
        end
        shares = (busy_q[thread] && lookup_in_walk[thread*PORTS+port]) || (capture[thread] && lookup_captured);
        if (advance[thread]) begin
          wait_d[thread*PORTS+port] = 1'b0;
        end else if (capture[thread] && winner[port]) begin
          wait_d[thread*PORTS+port] = 1'b0;
        end else if (miss_now[port] && !shares) begin
          wait_d[thread*PORTS+port] = 1'b1;
          wait_vpn_d[(thread*PORTS+port)*LK_VPN_W+:LK_VPN_W] = lookup_vpn[port*LK_VPN_W+:LK_VPN_W];
        end else if (capture[thread] && wait_captured) begin
          wait_d[thread*PORTS+port] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= {LK_THREADS * PORTS{1'b0}};
      start_q <= {LK_THREADS * PORT_W{1'b0}};
    end else begin
      wait_q  <= wait_d;
      start_q <= start_d;
    end
  end

  always @(posedge clk) wait_vpn_q <= wait_vpn_d;

  // REQUEST ARBITER
  wire [LK_THREADS-1:0] pending = busy_q & ~sent_q;
  wire both_pending = &pending;

  assign ptw_req_valid = |pending;
  assign ptw_req_thread = lock_q ? lock_thread_q : both_pending ? ~last_thread_q : pending[1];
  assign ptw_req_vpn = vpn_q[ptw_req_thread*LK_VPN_W+:LK_VPN_W];
  assign ptw_req_satp = satp_q[ptw_req_thread*LK_SATP_W+:LK_SATP_W];

  wire accept = ptw_req_valid && ptw_req_ready;

  // RESPONSE
  // The walker response is registered before use, so no install logic
  // depends on when the walker drives it within the cycle.
  reg rsp_valid_q;
  reg [LK_TID_W-1:0] rsp_thread_q;
  reg [LK_PTE_W-1:0] rsp_pte_q;
  reg [LK_PTW_LEVEL_W-1:0] rsp_level_q;
  reg [LK_PTW_FAULT_W-1:0] rsp_fault_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= ptw_rsp_valid;
  end

  always @(posedge clk) begin
    rsp_thread_q <= ptw_rsp_thread;
    rsp_pte_q <= ptw_rsp_pte;
    rsp_level_q <= ptw_rsp_level;
    rsp_fault_q <= ptw_rsp_fault;
  end

  wire rsp_thread_live = busy_q[rsp_thread_q] && sent_q[rsp_thread_q];
  wire rsp_take = rsp_valid_q && rsp_thread_live;
  wire rsp_fresh = rsp_take && !stale_q[rsp_thread_q] && !advance[rsp_thread_q];

  wire [LK_SATP_MODE_W-1:0] walk_mode = satp_q[rsp_thread_q*LK_SATP_W+SATP_MODE_LO+:LK_SATP_MODE_W];
  wire walk_sv39 = (walk_mode == LK_SATP_SV39);
  wire [PTE_PPN_HI-PTE_PPN_LO:0] pte_ppn = rsp_pte_q[PTE_PPN_HI:PTE_PPN_LO];
  wire [1:0] level = rsp_level_q;

  // LEAF CHECK
  wire [2:0] level_mask = {level == 2'd3, level >= 2'd2, level >= 2'd1};
  wire misaligned = (level_mask[0] && |pte_ppn[LEVEL_BITS-1:0]) ||
                    (level_mask[1] && |pte_ppn[2*LEVEL_BITS-1:LEVEL_BITS]) ||
                    (level_mask[2] && |pte_ppn[3*LEVEL_BITS-1:2*LEVEL_BITS]);
  wire leaf_bad = !rsp_pte_q[PTE_V] ||
                  (!rsp_pte_q[PTE_R] && !rsp_pte_q[PTE_X]) ||
                  (rsp_pte_q[PTE_W] && !rsp_pte_q[PTE_R]) ||
                  (|rsp_pte_q[LK_PTE_W-1:PTE_RSVD_LO]) ||
                  (walk_sv39 && level == 2'd3) ||
                  misaligned;

  wire walker_ok = (rsp_fault_q == LK_PTW_OK);
  wire hold = rsp_fresh && (!walker_ok || leaf_bad);
  wire hold_access = walker_ok ? 1'b0 : (rsp_fault_q != LK_PTW_PAGE_FAULT);

  assign install_valid = rsp_fresh && walker_ok && !leaf_bad;
  assign install_thread = rsp_thread_q;
  assign install_asid = satp_q[rsp_thread_q*LK_SATP_W+SATP_ASID_LO+:LK_ASID_W];
  assign install_global = rsp_pte_q[PTE_G];
  assign install_vpn = vpn_q[rsp_thread_q*LK_VPN_W+:LK_VPN_W];
  assign install_mask = level_mask;
  assign install_ppn = pte_ppn[LK_PPN_W-1:0];
  assign install_beyond = |pte_ppn[PTE_PPN_HI-PTE_PPN_LO:LK_PPN_W];
  assign install_perm = {
    rsp_pte_q[PTE_D],
    rsp_pte_q[PTE_A],
    rsp_pte_q[PTE_U],
    rsp_pte_q[PTE_X],
    rsp_pte_q[PTE_W],
    rsp_pte_q[PTE_R]
  };

  // WALK STATE
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {LK_THREADS{1'b0}};
      sent_q <= {LK_THREADS{1'b0}};
      stale_q <= {LK_THREADS{1'b0}};
      done_q <= {LK_THREADS{1'b0}};
      held_q <= {LK_THREADS{1'b0}};
      held_access_q <= {LK_THREADS{1'b0}};
      held_vpn_q <= {LK_THREADS * LK_VPN_W{1'b0}};
    end else begin
      for (t = 0; t < LK_THREADS; t = t + 1) begin
        done_q[t] <= rsp_take && (rsp_thread_q == t[LK_TID_W-1:0]);

        if (capture[t]) begin
          busy_q[t]  <= 1'b1;
          stale_q[t] <= advance[t];
        end else begin
          if (rsp_take && (rsp_thread_q == t[LK_TID_W-1:0])) busy_q[t] <= 1'b0;
          if (advance[t]) stale_q[t] <= 1'b1;
        end

        if (rsp_take && (rsp_thread_q == t[LK_TID_W-1:0])) sent_q[t] <= 1'b0;
        else if (accept && (ptw_req_thread == t[LK_TID_W-1:0])) sent_q[t] <= 1'b1;

        if (advance[t]) held_q[t] <= 1'b0;
        else if (hold && (rsp_thread_q == t[LK_TID_W-1:0])) begin
          held_q[t] <= 1'b1;
          held_access_q[t] <= hold_access;
          held_vpn_q[t*LK_VPN_W+:LK_VPN_W] <= vpn_q[t*LK_VPN_W+:LK_VPN_W];
        end
      end
    end
  end

  // Walk payload registers hold still while a request waits, because a
  // thread captures only when idle.
  integer w;

  always @(posedge clk) begin
    for (w = 0; w < LK_THREADS; w = w + 1) begin
      if (capture[w]) begin
        vpn_q[w*LK_VPN_W+:LK_VPN_W] <= capture_vpn[w*LK_VPN_W+:LK_VPN_W];
        satp_q[w*LK_SATP_W+:LK_SATP_W] <= thread_satp[w*LK_SATP_W+:LK_SATP_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_thread_q <= {LK_TID_W{1'b0}};
      last_thread_q <= {LK_TID_W{1'b1}};
    end else begin
      lock_q <= ptw_req_valid && !ptw_req_ready;
      lock_thread_q <= ptw_req_thread;
      if (accept) last_thread_q <= ptw_req_thread;
    end
  end

  assign walk_done = done_q;
  assign held_valid = held_q;
  assign held_access = held_access_q;
  assign held_vpn = held_vpn_q;

endmodule
