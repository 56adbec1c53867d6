// FIRST CYCLE AFTER RESET

task automatic case_first_cycle_bare();
  result_t got;
  xlat_satp = 128'd0;
  xlat_priv = {PRIV_S, PRIV_S};
  rst_n = 1'b0;
  step(3);
  rst_n = 1'b1;
  drive(0, 0, 64'h0000_00ab_cdef_1234, 1'b1, 1'b0);
  drive(1, 1, 64'h0000_0100_0000_0000, 1'b1, 1'b0);
  drive(2, 0, 64'h8000_0000_0000_0008, 1'b0, 1'b1);
  #4;
  compare("bare, first cycle, port 0", seen(0), reference(0, 64'h0000_00ab_cdef_1234, 1'b1, 1'b0));
  compare("bare, first cycle, port 1", seen(1), reference(1, 64'h0000_0100_0000_0000, 1'b1, 1'b0));
  compare("bare, first cycle, port 2", seen(2), reference(0, 64'h8000_0000_0000_0008, 1'b0, 1'b1));
  step();
  idle_ports();
  check_access("bare, thread 1", 1, 1, 64'h0000_0012_3456_7000, 1'b1, 1'b0, 0, 0);
endtask

task automatic case_first_cycle_sv39();
  result_t got;
  bit [63:0] satp = satp_of(SV39, 16'd1, new_root());
  bit [63:0] va = 64'h0000_0000_0040_1234;
  map(satp, va[47:0], 0, leaf(44'h12345, F_RWAD));
  xlat_satp[63:0] = satp;
  rst_n = 1'b0;
  step(3);
  rst_n = 1'b1;
  lookup(0, 0, va, 1'b1, 1'b0, got);
  checks++;
  if (!got.miss) fail($sformatf("Sv39, first cycle: expected miss, seen %s", show(got)));
  #4;
  if (!ptw_req_valid || ptw_req_thread != 1'b0 || ptw_req_vpn != va[47:12] || ptw_req_satp != satp)
    fail("Sv39, first cycle: no walk request in the next cycle");
  step();
  check_access("Sv39, first cycle, after the walk", 0, 0, va, 1'b1, 1'b0, 0, 1);
endtask

// PAGE SIZES

task automatic check_pages(input int thread, input bit [63:0] satp, input bit [63:0] bases[], input int levels[],
                           input bit [43:0] ppns[]);
  set_xlat(thread, satp, PRIV_S);
  foreach (bases[i]) map(satp, bases[i][47:0], levels[i], leaf(ppns[i], F_RWAD | F_X));
  foreach (bases[i]) begin
    bit [63:0] span = (64'd1 << (12 + 9 * levels[i])) - 1;
    check_access($sformatf("page size level %0d, first", levels[i]), i % 3, thread,
                 bases[i] | ({$urandom, $urandom} & span), 1'b1, 1'b0, 1, 1);
    for (int k = 0; k < 3; k++)
      check_access($sformatf("page size level %0d, again", levels[i]), k, thread,
                   bases[i] | ({$urandom, $urandom} & span), k[0], k == 2, 0, 0);
  end
endtask

task automatic case_page_sizes();
  bit [63:0] sv39 = satp_of(SV39, 16'h11, new_root());
  bit [63:0] sv48 = satp_of(SV48, 16'h22, new_root());
  do_reset();
  check_pages(0, sv39,
              '{64'h0000_0000_0040_1000, 64'h0000_0000_4020_0000, 64'h0000_0000_8000_0000,
                64'hffff_ffff_c000_3000, 64'hffff_ffc0_4000_0000},
              '{0, 1, 2, 0, 2}, '{44'h12345, 44'h80200, 44'hc0000, 44'h23456, 44'h40000});
  check_pages(1, sv48,
              '{64'h0000_7000_0000_5000, 64'h0000_0012_3460_0000, 64'h0000_0043_c000_0000,
                64'h0000_0080_0000_0000, 64'hffff_8000_0000_1000, 64'hffff_ff80_0000_0000},
              '{0, 1, 2, 3, 0, 3}, '{44'h34567, 44'h00400, 44'h40000, 44'h8000000, 44'h45678, 44'h0});
endtask

// ASID, GLOBAL AND THREAD MATCH

task automatic case_asid_global_thread();
  bit [63:0] sa = satp_of(SV39, 16'd5, new_root());
  bit [63:0] sb = satp_of(SV39, 16'd6, new_root());
  bit [63:0] x = 64'h0000_0000_0012_3000;
  bit [63:0] y = 64'h0000_0000_0045_6000;
  bit [63:0] z = 64'h0000_0000_7fe0_0000;
  map(sa, x[47:0], 0, leaf(44'h1111, F_RWAD));
  map(sb, x[47:0], 0, leaf(44'h2222, F_RWAD));
  map(sa, y[47:0], 0, leaf(44'h3333, F_RWAD | F_G));
  map(sb, y[47:0], 0, leaf(44'h3333, F_RWAD | F_G));
  map(sa, z[47:0], 1, leaf(44'h5_5400, F_RWAD | F_G));
  map(sb, z[47:0], 1, leaf(44'h5_5400, F_RWAD | F_G));
  do_reset();
  set_xlat(0, sa, PRIV_S);
  set_xlat(1, sa, PRIV_S);
  check_access("ASID 5, page x", 0, 0, x | 64'h10, 1'b1, 1'b0, 1, 1);
  check_access("ASID 5, global page y", 1, 0, y | 64'h20, 1'b1, 1'b0, 1, 1);
  check_access("ASID 5, global superpage z", 2, 0, z | 64'h1_2348, 1'b1, 1'b0, 1, 1);
  set_xlat(0, sb, PRIV_S);
  check_access("ASID 6, page x walks again", 0, 0, x | 64'h18, 1'b1, 1'b0, 1, 1);
  check_access("ASID 6, global page y hits", 1, 0, y | 64'h28, 1'b1, 1'b0, 0, 0);
  check_access("ASID 6, global superpage z hits", 2, 0, z | 64'h1f_f000, 1'b1, 1'b0, 0, 0);
  set_xlat(0, sa, PRIV_S);
  check_access("ASID 5 again, page x hits", 2, 0, x | 64'h30, 1'b1, 1'b1, 0, 0);
  check_access("thread 1, page x walks", 0, 1, x | 64'h38, 1'b1, 1'b0, 1, 1);
  check_access("thread 1, global page y walks", 1, 1, y, 1'b1, 1'b0, 1, 1);
endtask

// PERMISSIONS

task automatic case_permissions();
  bit [63:0] satp = satp_of(SV39, 16'd7, new_root());
  bit [7:0] flags[] = '{F_V | F_R | F_W | F_U | F_A | F_D, F_RWAD, F_V | F_X | F_A, F_V | F_R | F_A | F_D,
                        F_V | F_R | F_W | F_D, F_V | F_R | F_W | F_A, F_RWAD | F_X, F_V | F_R | F_X | F_U | F_A,
                        F_V | F_X | F_U | F_A | F_D};
  bit [1:0] privs[] = '{PRIV_S, PRIV_U, PRIV_M};
  int round = 0;
  do_reset();
  foreach (flags[i]) map(satp, 48'h0000_1000_0000 + 48'h1000 * i, 0, leaf(44'h4000 + i, flags[i]));
  foreach (privs[p])
    for (int settings = 0; settings < 4; settings++) begin
      set_xlat(0, satp, privs[p], settings[0], settings[1]);
      foreach (flags[i])
        for (int kind = 0; kind < 3; kind++)
          check_access($sformatf("flags %h priv %0d sum %0d mxr %0d kind %0d", flags[i], privs[p], settings[0],
                                 settings[1], kind), kind, 0, 64'h0000_1000_0000 + 64'h1000 * i + 8 * kind,
                       kind != 1, kind != 0, 0, round == 0 && kind == 0);
      round++;
    end
endtask

// ACCESS FAULTS

task automatic case_access_faults();
  bit [63:0] satp = satp_of(SV39, 16'd8, new_root());
  bit [63:0] outside = satp_of(SV39, 16'd9, 44'h100_0000_0);
  do_reset();
  map(satp, 48'h0000_2000_0000, 0, leaf(44'h1_0000_0123, F_RWAD));
  map(satp, 48'h0000_2000_1000, 0, leaf(44'h1_0000_0124, F_V | F_R | F_W | F_D));
  map(satp, 48'h0000_2000_2000, 0, leaf(44'h8000_0125, F_RWAD | F_U));
  map(satp, 48'h0000_2040_0000, 1, leaf(44'h1_0000_0200, F_RWAD));
  map(satp, 48'h0000_2000_3000, 0, leaf(44'h0fff_ffff, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  check_access("PPN beyond PA, load", 0, 0, 64'h0000_2000_0010, 1'b1, 1'b0, 1, 1);
  check_access("PPN beyond PA, store", 2, 0, 64'h0000_2000_0018, 1'b0, 1'b1, 0, 0);
  check_access("PPN beyond PA, AMO", 2, 0, 64'h0000_2000_0020, 1'b1, 1'b1, 0, 0);
  check_access("PPN beyond PA and A clear", 1, 0, 64'h0000_2000_1000, 1'b1, 1'b0, 1, 1);
  check_access("PPN beyond PA and user page", 1, 0, 64'h0000_2000_2000, 1'b1, 1'b0, 1, 1);
  check_access("PPN beyond PA, 2M page", 0, 0, 64'h0000_2041_2340, 1'b1, 1'b0, 1, 1);
  check_access("highest PPN inside PA", 0, 0, 64'h0000_2000_3ff8, 1'b0, 1'b1, 1, 1);
  set_xlat(1, outside, PRIV_S);
  check_access("walker access fault, load", 1, 1, 64'h0000_0000_5000, 1'b1, 1'b0, 1, 1);
  check_access("walker access fault held, store", 2, 1, 64'h0000_0000_5008, 1'b0, 1'b1, 0, 0);
  set_xlat(1, outside, PRIV_M);
  check_access("bare, PA beyond 40 bits, load", 0, 1, 64'h0000_0200_0000_0000, 1'b1, 1'b0, 0, 0);
  check_access("bare, PA beyond 40 bits, store", 2, 1, 64'h0000_0200_0000_0000, 1'b0, 1'b1, 0, 0);
  check_access("bare, highest PA", 2, 1, 64'h0000_00ff_ffff_fff8, 1'b0, 1'b1, 0, 0);
endtask

// LEAF CHECKS

task automatic expect_override(input string label, input int thread, input bit [63:0] va, input walk_t result,
                               input bit write, input int cause);
  override_queue.push_back(result);
  expect_fault(label, 0, thread, va, write, cause);
endtask

task automatic case_leaf_faults();
  bit [63:0] sv39 = satp_of(SV39, 16'd12, new_root());
  bit [63:0] sv48 = satp_of(SV48, 16'd13, new_root());
  walk_t odd;
  do_reset();
  map(sv39, 48'h0000_4020_0000, 1, leaf(44'h80201, F_RWAD));
  map(sv39, 48'h0000_8000_0000, 2, leaf(44'hc0200, F_RWAD));
  map(sv39, 48'h0000_4060_0000, 1, leaf(44'h80400, F_RWAD) | (64'd1 << 62));
  map(sv39, 48'h0000_0060_7000, 0, leaf(44'h00607, F_RWAD) | (64'd1 << 63));
  map(sv39, 48'h0000_0060_8000, 0, leaf(44'h00608, F_RWAD) | (64'd1 << 54));
  map(sv48, 48'h0080_0000_0000, 3, leaf(44'h8000200, F_RWAD));
  map(sv48, 48'h0100_0000_0000, 3, leaf(44'h8000000, F_RWAD));
  map(sv48, 48'h0180_0000_0000, 3, leaf(44'h8040000, F_RWAD));
  set_xlat(0, sv39, PRIV_S);
  set_xlat(1, sv48, PRIV_S);
  check_access("misaligned 2M", 0, 0, 64'h0000_0000_4020_1008, 1'b1, 1'b0, 1, 1);
  check_access("misaligned 2M, store from the held fault", 2, 0, 64'h0000_0000_4020_1010, 1'b0, 1'b1, 0, 0);
  check_access("misaligned 1G", 1, 0, 64'h0000_0000_8000_0000, 1'b1, 1'b0, 1, 1);
  check_access("Svpbmt bit set", 1, 0, 64'h0000_0000_4060_0000, 1'b1, 1'b0, 1, 1);
  check_access("N bit set", 1, 0, 64'h0000_0000_0060_7000, 1'b1, 1'b0, 1, 1);
  check_access("reserved bit 54 set", 1, 0, 64'h0000_0000_0060_8000, 1'b1, 1'b0, 1, 1);
  check_access("misaligned 512G", 2, 1, 64'h0000_0080_1234_5678, 1'b1, 1'b0, 1, 1);
  check_access("aligned 512G", 2, 1, 64'h0000_0100_1234_5678, 1'b1, 1'b0, 1, 1);
  check_access("misaligned 512G, PPN bit 18", 2, 1, 64'h0000_0180_0000_0000, 1'b0, 1'b1, 1, 1);

  // Leaves that a walker should never return, given straight to the TLB
  odd = '{fault: WALK_OK, pte: leaf(44'h700, F_R | F_W | F_A | F_D), level: 0};
  expect_override("returned leaf with V clear", 0, 64'h0000_0000_7000_0000, odd, 1'b0, 13);
  odd = '{fault: WALK_OK, pte: leaf(44'h701, F_V | F_W | F_A | F_D), level: 0};
  expect_override("returned leaf with W but not R", 0, 64'h0000_0000_7000_1000, odd, 1'b1, 15);
  odd = '{fault: WALK_OK, pte: leaf(44'h702, F_V | F_A | F_D), level: 0};
  expect_override("returned pointer as leaf", 0, 64'h0000_0000_7000_2000, odd, 1'b0, 13);
  odd = '{fault: WALK_OK, pte: leaf(44'h0, F_RWAD), level: 3};
  expect_override("returned level 3 in Sv39", 0, 64'h0000_0000_7000_3000, odd, 1'b0, 13);
  odd = '{fault: 3, pte: 64'd0, level: 0};
  expect_override("walker fault code 3", 0, 64'h0000_0000_7000_4000, odd, 1'b1, 7);
  odd = '{fault: WALK_PAGE, pte: 64'd0, level: 0};
  expect_override("walker page fault, AMO", 0, 64'h0000_0000_7000_5000, odd, 1'b1, 15);
endtask

// CANONICAL ADDRESSES

task automatic case_canonical();
  bit [63:0] sv39 = satp_of(SV39, 16'd14, new_root());
  bit [63:0] sv48 = satp_of(SV48, 16'd15, new_root());
  int start0;
  int start1;
  do_reset();
  map(sv39, 48'hffff_ffff_f000, 0, leaf(44'h777, F_RWAD));
  map(sv48, 48'hffff_8000_1000, 0, leaf(44'h778, F_RWAD));
  set_xlat(0, sv39, PRIV_S);
  set_xlat(1, sv48, PRIV_S);
  start0 = accepted[0];
  start1 = accepted[1];
  check_access("Sv39, bit 39 set", 0, 0, 64'h0000_0080_0000_0000, 1'b1, 1'b0, 0, 0);
  check_access("Sv39, bits 63:39 set, 38 clear", 1, 0, 64'hffff_ff80_0000_0000, 1'b0, 1'b1, 0, 0);
  check_access("Sv39, bit 63 only", 2, 0, 64'h8000_0000_0000_1000, 1'b1, 1'b1, 0, 0);
  check_access("Sv48, bit 47 only", 0, 1, 64'h0000_8000_0000_0000, 1'b1, 1'b0, 0, 0);
  check_access("Sv48, bit 48 only", 1, 1, 64'h0001_0000_0000_0000, 1'b0, 1'b1, 0, 0);
  checks++;
  if (accepted[0] != start0 || accepted[1] != start1) fail("a non-canonical address started a walk");
  check_access("Sv39, top page", 2, 0, 64'hffff_ffff_ffff_f008, 1'b1, 1'b0, 1, 1);
  check_access("Sv48, negative half", 2, 1, 64'hffff_8000_0000_1008, 1'b1, 1'b0, 1, 1);
  check_access("Sv39 top page with Sv48 bits wrong", 0, 0, 64'h7fff_ffff_ffff_f008, 1'b1, 1'b0, 0, 0);
endtask

// SFENCE.VMA

bit [63:0] fence_sa;
bit [63:0] fence_sb;
localparam logic [63:0] FENCE_A = 64'h0000_0000_0011_1000;
localparam logic [63:0] FENCE_B = 64'h0000_0000_0022_2000;
localparam logic [63:0] FENCE_C = 64'h0000_0000_0060_0000;

task automatic fence_setup();
  int misses;
  result_t got;
  walker_manual = 1'b0;
  do_reset();
  set_xlat(0, fence_sa, PRIV_S);
  set_xlat(1, fence_sa, PRIV_S);
  access(0, 0, FENCE_A, 1'b1, 1'b0, got, misses);
  access(1, 0, FENCE_B, 1'b1, 1'b0, got, misses);
  access(2, 0, FENCE_C | 64'h5000, 1'b1, 1'b0, got, misses);
  access(0, 1, FENCE_A, 1'b1, 1'b0, got, misses);
  set_xlat(0, fence_sb, PRIV_S);
  access(1, 0, FENCE_A, 1'b1, 1'b0, got, misses);
  drain_walks();
endtask

// Presence of e1 (t0, ASID 1, A), e2 (t0, global B), e3 (t0, ASID 2, A),
// e4 (t0, ASID 1, 2M page C) and e5 (t1, ASID 1, A), lowest bit first.
task automatic fence_probe(input string label, input bit [4:0] expected);
  bit [4:0] present;
  walker_manual = 1'b1;
  set_xlat(0, fence_sa, PRIV_S);
  probe(0, 0, FENCE_A, present[0]);
  probe(1, 0, FENCE_B, present[1]);
  probe(0, 0, FENCE_C | 64'h1f_f000, present[3]);
  probe(2, 1, FENCE_A, present[4]);
  set_xlat(0, fence_sb, PRIV_S);
  probe(2, 0, FENCE_A, present[2]);
  checks++;
  if (present != expected) fail($sformatf("%s: entries present %b, expected %b", label, present, expected));
  walker_manual = 1'b0;
endtask

task automatic case_sfence();
  result_t got;
  fence_sa = satp_of(SV39, 16'd1, new_root());
  fence_sb = satp_of(SV39, 16'd2, new_root());
  map(fence_sa, FENCE_A[47:0], 0, leaf(44'h100, F_RWAD));
  map(fence_sa, FENCE_B[47:0], 0, leaf(44'h200, F_RWAD | F_G));
  map(fence_sb, FENCE_A[47:0], 0, leaf(44'h300, F_RWAD));
  map(fence_sa, FENCE_C[47:0], 1, leaf(44'h400, F_RWAD));

  fence_setup();
  fence_probe("no fence", 5'b11111);

  // A lookup in the fence cycle still sees the old entry.
  fence_setup();
  set_xlat(0, fence_sa, PRIV_S);
  drive(0, 0, FENCE_A, 1'b1, 1'b0);
  sfence_valid = 1'b1;
  sfence_thread = 1'b0;
  sfence_va_valid = 1'b0;
  sfence_asid_valid = 1'b0;
  #4;
  got = seen(0);
  checks++;
  if (!got.hit) fail($sformatf("lookup in the fence cycle: expected hit, seen %s", show(got)));
  step();
  sfence_valid = 1'b0;
  idle_ports();
  fence_probe("fence all, thread 0", 5'b10000);

  fence_setup();
  sfence(0, 1'b0, 48'd0, 1'b1, 16'd1);
  fence_probe("fence ASID 1", 5'b10110);
  fence_setup();
  sfence(0, 1'b0, 48'd0, 1'b1, 16'd2);
  fence_probe("fence ASID 2", 5'b11011);
  fence_setup();
  sfence(0, 1'b1, FENCE_A[47:0] | 48'h123, 1'b0, 16'd0);
  fence_probe("fence VA A", 5'b11010);
  fence_setup();
  sfence(0, 1'b1, FENCE_B[47:0], 1'b0, 16'd0);
  fence_probe("fence VA B, global", 5'b11101);
  fence_setup();
  sfence(0, 1'b1, FENCE_C[47:0] | 48'h1_2340, 1'b0, 16'd0);
  fence_probe("fence VA inside 2M page C", 5'b10111);
  fence_setup();
  sfence(0, 1'b1, FENCE_A[47:0], 1'b1, 16'd2);
  fence_probe("fence VA A, ASID 2", 5'b11011);
  fence_setup();
  sfence(0, 1'b1, FENCE_A[47:0], 1'b1, 16'd1);
  fence_probe("fence VA A, ASID 1", 5'b11110);
  fence_setup();
  sfence(0, 1'b1, FENCE_B[47:0], 1'b1, 16'd1);
  fence_probe("fence VA B, ASID 1 keeps global", 5'b11111);
  fence_setup();
  sfence(1, 1'b0, 48'd0, 1'b0, 16'd0);
  fence_probe("fence all, thread 1", 5'b01111);
  do_reset();
endtask

// STALE WALKS

task automatic wait_accepted(input int thread, input int start_count);
  int waited = 0;
  while (accepted[thread] == start_count && waited < 200) begin
    step();
    waited++;
  end
  checks++;
  if (accepted[thread] == start_count) fail($sformatf("thread %0d: walk request not accepted", thread));
endtask

task automatic case_stale_sfence();
  bit [63:0] satp = satp_of(SV39, 16'd3, new_root());
  bit [63:0] x = 64'h0000_0000_0033_3000;
  result_t got;
  int start_count;
  do_reset();
  map(satp, x[47:0], 0, leaf(44'h1001, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  set_xlat(1, satp, PRIV_S);

  // Response delayed past a fence of the same thread
  walker_hold = 1'b1;
  start_count = accepted[0];
  lookup(0, 0, x, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  map(satp, x[47:0], 0, leaf(44'h1002, F_RWAD));
  step(3);
  sfence(0, 1'b1, x[47:0], 1'b0, 16'd0);
  step(2);
  walker_hold = 1'b0;
  wait_done(0);
  lookup(1, 0, x, 1'b1, 1'b0, got);
  checks++;
  if (!got.miss) fail($sformatf("stale walk after fence: expected miss, seen %s", show(got)));
  wait_done(0);
  check_access("after the stale walk, new PTE", 1, 0, x, 1'b1, 1'b0, 0, 0);
  checks++;
  if (accepted[0] != start_count + 2) fail($sformatf("stale walk after fence: %0d walks", accepted[0] - start_count));

  // A fence of the other thread leaves the walk fresh
  walker_hold = 1'b1;
  start_count = accepted[1];
  lookup(2, 1, x, 1'b1, 1'b0, got);
  wait_accepted(1, start_count);
  sfence(0, 1'b0, 48'd0, 1'b0, 16'd0);
  walker_hold = 1'b0;
  wait_done(1);
  check_access("walk survives the sibling's fence", 2, 1, x, 1'b1, 1'b0, 0, 0);
endtask

task automatic case_stale_satp();
  bit [63:0] sa = satp_of(SV39, 16'd1, new_root());
  bit [63:0] sb = satp_of(SV39, 16'd2, new_root());
  bit [63:0] x = 64'h0000_0000_0044_4000;
  bit [63:0] y = 64'h0000_0000_0044_5000;
  result_t got;
  int start_count;
  do_reset();
  map(sa, x[47:0], 0, leaf(44'h2001, F_RWAD));
  map(sb, x[47:0], 0, leaf(44'h2003, F_RWAD));
  map(sa, y[47:0], 0, leaf(44'h2004, F_RWAD));
  set_xlat(0, sa, PRIV_S);

  // Response delayed past an ASID switch
  walker_hold = 1'b1;
  start_count = accepted[0];
  lookup(0, 0, x, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  set_xlat(0, sb, PRIV_S);
  walker_hold = 1'b0;
  wait_done(0);
  check_access("ASID 2 after the stale walk", 0, 0, x, 1'b1, 1'b0, 1, 1);
  set_xlat(0, sa, PRIV_S);
  check_access("ASID 1 got nothing from the stale walk", 0, 0, x, 1'b1, 1'b0, 1, 1);

  // Response delayed past a change of SUM
  walker_hold = 1'b1;
  start_count = accepted[0];
  lookup(1, 0, y, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  set_xlat(0, sa, PRIV_S, 1'b1);
  walker_hold = 1'b0;
  wait_done(0);
  check_access("after a SUM change", 1, 0, y, 1'b1, 1'b0, 1, 1);

  // satp changes in the cycle that captures the walk
  do_reset();
  set_xlat(0, sa, PRIV_S);
  start_count = accepted[0];
  drive(0, 0, x, 1'b1, 1'b0);
  xlat_satp[63:0] = sb;
  #4;
  got = seen(0);
  checks++;
  if (!got.miss) fail($sformatf("capture cycle: expected miss, seen %s", show(got)));
  step();
  idle_ports();
  wait_done(0);
  checks++;
  if (last_satp[0] != sa) fail("capture cycle: the walk did not carry the old satp");
  check_access("capture-cycle change, ASID 2", 0, 0, x, 1'b1, 1'b0, 1, 1);
  set_xlat(0, sa, PRIV_S);
  check_access("capture-cycle change, ASID 1 got nothing", 0, 0, x, 1'b1, 1'b0, 1, 1);
endtask

task automatic respond(input int thread, input walk_t result);
  manual_thread = thread[0];
  manual_result = result;
  manual_rsp = 1'b1;
  step();
  manual_rsp = 1'b0;
endtask

task automatic case_stale_same_cycle();
  bit [63:0] satp = satp_of(SV39, 16'd4, new_root());
  bit [63:0] x = 64'h0000_0000_0055_5000;
  result_t got;
  int start_count;
  do_reset();
  map(satp, x[47:0], 0, leaf(44'h3001, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  set_xlat(1, satp, PRIV_S);
  walker_manual = 1'b1;

  // Fence in the response cycle, the cycle after the walker presents it
  start_count = accepted[0];
  lookup(0, 0, x, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  respond(0, walk(satp, x[47:12]));
  step();
  sfence(0, 1'b1, 48'h0000_dead_0000, 1'b0, 16'd0);
  #4;
  checks++;
  if (walk_done != 2'b01) fail("fence in the response cycle: no walk done pulse");
  step();
  start_count = accepted[0];
  lookup(0, 0, x, 1'b1, 1'b0, got);
  checks++;
  if (!got.miss) fail($sformatf("fence in the response cycle: expected miss, seen %s", show(got)));

  // Privilege change in the cycle the walker presents the response
  wait_accepted(0, start_count);
  respond(0, walk(satp, x[47:12]));
  xlat_priv[1:0] = PRIV_U;
  step();
  set_xlat(0, satp, PRIV_S);
  start_count = accepted[0];
  lookup(0, 0, x, 1'b1, 1'b0, got);
  checks++;
  if (!got.miss) fail($sformatf("privilege change with the response: expected miss, seen %s", show(got)));

  // Sibling fence in the response cycle, then a SUM change one cycle later
  wait_accepted(0, start_count);
  respond(0, walk(satp, x[47:12]));
  step();
  sfence(1, 1'b0, 48'd0, 1'b0, 16'd0);
  set_xlat(0, satp, PRIV_S, 1'b1);
  walker_manual = 1'b0;
  check_access("sibling fence in the response cycle", 2, 0, x, 1'b1, 1'b0, 0, 0);
endtask

task automatic case_held_fault_drop();
  bit [63:0] satp = satp_of(SV39, 16'd6, new_root());
  bit [63:0] z = 64'h0000_0000_0066_6000;
  bit [63:0] w = 64'h0000_0000_0066_7000;
  do_reset();
  map(satp, 48'h0000_0066_8000, 0, leaf(44'h4008, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  set_xlat(1, satp, PRIV_S);
  check_access("unmapped z", 0, 0, z, 1'b1, 1'b0, 1, 1);
  #4;
  checks++;
  if (fault_held != 2'b01 || fault_vpn[35:0] != z[47:12]) fail("held fault of z not reported");
  step();
  check_access("unmapped z, store", 2, 0, z | 64'h8, 1'b0, 1'b1, 0, 0);
  check_access("thread 1, unmapped z walks", 2, 1, z, 1'b1, 1'b0, 1, 1);

  // Mapped without a fence: the held fault still serves
  map(satp, z[47:0], 0, leaf(44'h4006, F_RWAD));
  expect_fault("z mapped without fence", 1, 0, z, 1'b0, 13);

  // A newer fault replaces it
  check_access("unmapped w", 0, 0, w, 1'b1, 1'b0, 1, 1);
  check_access("z walks again", 1, 0, z, 1'b1, 1'b0, 1, 1);

  // An advance drops it, and only for its own thread
  sfence(0, 1'b0, 48'd0, 1'b0, 16'd0);
  #4;
  checks++;
  if (fault_held != 2'b10) fail($sformatf("fence: held faults %b, expected 10", fault_held));
  step();
  check_access("w walks after the fence", 0, 0, w, 1'b1, 1'b0, 1, 1);
  set_xlat(0, satp, PRIV_S, 1'b0, 1'b1);
  #4;
  checks++;
  if (fault_held != 2'b10) fail($sformatf("MXR change: held faults %b, expected 10", fault_held));
  step();
endtask

// WALK SHARING AND ARBITRATION

task automatic case_sharing();
  bit [63:0] sa = satp_of(SV48, 16'd20, new_root());
  bit [63:0] sb = satp_of(SV39, 16'd21, new_root());
  bit [63:0] p = 64'h0000_0001_2345_6000;
  bit [63:0] q = 64'h0000_0000_0765_4000;
  bit [63:0] r = 64'h0000_0000_0765_5000;
  result_t got;
  int start0;
  int start1;
  do_reset();
  map(sa, p[47:0], 0, leaf(44'h5001, F_RWAD));
  map(sa, q[47:0], 0, leaf(44'h5002, F_RWAD));
  map(sa, r[47:0], 0, leaf(44'h5003, F_RWAD));
  map(sb, q[47:0], 0, leaf(44'h5004, F_RWAD));
  set_xlat(0, sa, PRIV_S);
  set_xlat(1, sb, PRIV_S);
  ready_percent = 30;

  // Both load pipes on one page, the store pipe of the sibling
  start0 = accepted[0];
  start1 = accepted[1];
  drive(0, 0, p | 64'h10, 1'b1, 1'b0);
  drive(1, 0, p | 64'h7f8, 1'b1, 1'b0);
  drive(2, 1, q, 1'b0, 1'b1);
  #4;
  checks++;
  if (tlb_miss != 3'b111) fail($sformatf("shared walk: misses %b, expected 111", tlb_miss));
  step();
  idle_ports();
  step(80);
  check_access("shared walk, pipe 0", 0, 0, p | 64'h10, 1'b1, 1'b0, 0, 0);
  check_access("shared walk, pipe 1", 1, 0, p | 64'h7f8, 1'b1, 1'b0, 0, 0);
  check_access("sibling walk", 2, 1, q, 1'b0, 1'b1, 0, 0);
  checks++;
  if (accepted[0] != start0 + 1 || accepted[1] != start1 + 1) fail("shared walk: more than one walk per thread");

  // Three pages of one thread. Port 0 won the shared walk, so the start port
  // is 1: q walks first, then the waiting misses of ports 2 and 0 with no
  // lookup at all.
  accepted_vpns[0].delete();
  drive(0, 0, r, 1'b1, 1'b0);
  drive(1, 0, q, 1'b1, 1'b0);
  drive(2, 0, 64'h0000_0000_0765_6000, 1'b1, 1'b0);
  step();
  idle_ports();
  step(150);
  checks++;
  if (accepted_vpns[0].size() != 3 || accepted_vpns[0][0] != q[47:12] || accepted_vpns[0][1] != 36'h7656 ||
      accepted_vpns[0][2] != r[47:12])
    fail($sformatf("three misses: walks %p, expected q, the unmapped page, r", accepted_vpns[0]));
  check_access("three misses, r", 0, 0, r, 1'b1, 1'b0, 0, 0);
  check_access("three misses, q", 1, 0, q, 1'b1, 1'b0, 0, 0);
  check_access("three misses, unmapped page", 2, 0, 64'h0000_0000_0765_6000, 1'b1, 1'b0, 0, 0);
  ready_percent = 100;
endtask

// CAPTURE BOUND
// Both load pipes miss on new pages in every cycle. The store port misses
// once while a walk is in progress, and its waiting miss must be walked by
// the third capture.

task automatic case_capture_bound();
  bit [63:0] satp = satp_of(SV39, 16'd24, new_root());
  bit [63:0] x = 64'h0000_0000_0b10_0000;
  bit [63:0] store_page = 64'h0000_0000_0b20_0000;
  bit [63:0] loads = 64'h0000_0000_0c00_0000;
  result_t got;
  int start_count;
  int found = -1;
  do_reset();
  map(satp, x[47:0], 0, leaf(44'hb100, F_RWAD));
  map(satp, store_page[47:0], 0, leaf(44'hb200, F_RWAD));
  for (int i = 0; i < 200; i++) map(satp, loads[47:0] + 48'h1000 * i, 0, leaf(44'hc000 + i, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  set_xlat(1, satp, PRIV_S);

  walker_hold = 1'b1;
  start_count = accepted[0];
  accepted_vpns[0].delete();
  lookup(0, 0, x, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  lookup(2, 0, store_page, 1'b0, 1'b1, got);
  walker_hold = 1'b0;
  for (int i = 0; i < 100; i++) begin
    drive(0, 0, loads + 64'h2000 * i, 1'b1, 1'b0);
    drive(1, 0, loads + 64'h2000 * i + 64'h1000, 1'b1, 1'b0);
    step();
  end
  idle_ports();
  step(20);
  foreach (accepted_vpns[0][i]) if (found < 0 && accepted_vpns[0][i] == store_page[47:12]) found = i;
  checks++;
  if (found < 0 || found > 3)
    fail($sformatf("capture bound: store page walked as walk %0d of %p", found, accepted_vpns[0]));
  check_access("capture bound, store page installed", 2, 0, store_page, 1'b0, 1'b1, 0, 0);

  // An advance drops the waiting misses
  walker_hold = 1'b1;
  start_count = accepted[0];
  lookup(0, 0, x | 64'h1000, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  lookup(2, 0, store_page | 64'h1000, 1'b0, 1'b1, got);
  lookup(1, 0, loads + 64'h10_0000, 1'b1, 1'b0, got);
  sfence(0, 1'b0, 48'd0, 1'b0, 16'd0);
  walker_hold = 1'b0;
  step(30);
  checks++;
  if (accepted[0] != start_count + 1) fail("a waiting miss survived a fence");
endtask

// PER-THREAD LIMIT

task automatic fill_and_count(input int sibling_pages, input int own_pages, input int expect_sibling,
                              input int expect_own);
  bit [63:0] s0 = satp_of(SV39, 16'd30, new_root());
  bit [63:0] s1 = satp_of(SV39, 16'd31, new_root());
  bit present;
  int hits0 = 0;
  int hits1 = 0;
  result_t got;
  int misses;
  do_reset();
  for (int i = 0; i < own_pages; i++) map(s0, 48'h0000_0100_0000 + 48'h1000 * i, 0, leaf(44'h6000 + i, F_RWAD));
  for (int i = 0; i < sibling_pages; i++)
    map(s1, 48'h0000_0200_0000 + 48'h1000 * i, 0, leaf(44'h7000 + i, F_RWAD));
  set_xlat(0, s0, PRIV_S);
  set_xlat(1, s1, PRIV_S);
  for (int i = 0; i < sibling_pages; i++) access(i % 3, 1, 64'h0000_0200_0000 + 64'h1000 * i, 1'b1, 1'b0, got, misses);
  for (int i = 0; i < own_pages; i++) access(i % 3, 0, 64'h0000_0100_0000 + 64'h1000 * i, 1'b1, 1'b0, got, misses);
  drain_walks();
  walker_manual = 1'b1;
  for (int i = 0; i < sibling_pages; i++) begin
    probe(i % 3, 1, 64'h0000_0200_0000 + 64'h1000 * i, present);
    hits1 += present;
  end
  for (int i = 0; i < own_pages; i++) begin
    probe(i % 3, 0, 64'h0000_0100_0000 + 64'h1000 * i, present);
    hits0 += present;
  end
  walker_manual = 1'b0;
  checks++;
  if (hits0 != expect_own || hits1 != expect_sibling)
    fail($sformatf("limit with %0d and %0d pages: thread 0 holds %0d, thread 1 %0d, expected %0d and %0d",
                   own_pages, sibling_pages, hits0, hits1, expect_own, expect_sibling));
endtask

task automatic case_thread_limit();
  fill_and_count(8, 60, 8, 40);
  fill_and_count(30, 60, 8, 40);
  fill_and_count(3, 60, 3, 40);
  fill_and_count(20, 28, 20, 28);
  do_reset();
endtask

// RESET IN MID-WALK

task automatic case_reset_mid_walk();
  bit [63:0] satp = satp_of(SV39, 16'd40, new_root());
  bit [63:0] x = 64'h0000_0000_0088_8000;
  bit [63:0] y = 64'h0000_0000_0088_9000;
  bit [63:0] z = 64'h0000_0000_0088_a000;
  result_t got;
  int start_count;
  do_reset();
  map(satp, x[47:0], 0, leaf(44'h8001, F_RWAD));
  map(satp, y[47:0], 0, leaf(44'h8002, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  set_xlat(1, satp, PRIV_S);
  check_access("before reset, x", 0, 0, x, 1'b1, 1'b0, 1, 1);
  check_access("before reset, unmapped z on thread 1", 0, 1, z, 1'b1, 1'b0, 1, 1);

  // Reset with the walk of y accepted and unanswered
  walker_manual = 1'b1;
  start_count = accepted[0];
  lookup(1, 0, y, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  walker_manual = 1'b0;
  rst_n = 1'b0;
  #4;
  checks++;
  if (ptw_req_valid || walk_done != 0 || fault_held != 0) fail("walk outputs not cleared in reset");
  step(2);
  rst_n = 1'b1;
  lookup(0, 0, x, 1'b1, 1'b0, got);
  checks++;
  if (!got.miss) fail($sformatf("first cycle after reset: expected miss of x, seen %s", show(got)));
  wait_done(0);
  check_access("after reset, x", 0, 0, x, 1'b1, 1'b0, 0, 0);
  check_access("after reset, y", 1, 0, y, 1'b1, 1'b0, 1, 1);
  check_access("after reset, z walks again", 2, 1, z, 1'b1, 1'b0, 1, 1);

  // Reset with a request waiting for the walker
  ready_percent = 0;
  lookup(2, 1, x, 1'b1, 1'b0, got);
  #4;
  checks++;
  if (!ptw_req_valid) fail("request not raised while the walker is not ready");
  rst_n = 1'b0;
  #1;
  checks++;
  if (ptw_req_valid) fail("request still raised in reset");
  step(2);
  ready_percent = 100;
  rst_n = 1'b1;
  #4;
  checks++;
  if (ptw_req_valid) fail("request raised after reset without a miss");
  step();
  check_access("after reset with a waiting request", 2, 1, x, 1'b1, 1'b0, 1, 1);
endtask

// MISS DURING A WALK

task automatic case_miss_during_walk();
  bit [63:0] satp = satp_of(SV39, 16'd50, new_root());
  bit [63:0] x = 64'h0000_0000_0099_1000;
  bit [63:0] y = 64'h0000_0000_0099_2000;
  result_t got;
  int start_count;
  do_reset();
  map(satp, x[47:0], 0, leaf(44'h9001, F_RWAD));
  map(satp, y[47:0], 0, leaf(44'h9002, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  walker_hold = 1'b1;
  start_count = accepted[0];
  lookup(0, 0, x, 1'b1, 1'b0, got);
  wait_accepted(0, start_count);
  for (int i = 0; i < 3; i++) begin
    lookup(i, 0, y, 1'b1, 1'b0, got);
    checks++;
    if (!got.miss) fail($sformatf("miss during a walk: expected miss, seen %s", show(got)));
  end
  lookup(2, 0, x | 64'h8, 1'b1, 1'b0, got);
  walker_hold = 1'b0;
  wait_done(0);
  step(30);
  checks++;
  if (accepted[0] != start_count + 2 || last_vpn[0] != y[47:12])
    fail("misses during a walk: expected exactly one more walk, for their page");
  check_access("the walk installs its own page", 0, 0, x, 1'b1, 1'b0, 0, 0);
  check_access("the waiting page walked after it", 1, 0, y, 1'b1, 1'b0, 0, 0);
endtask

// OVERLAPPING INSTALLS

task automatic case_overlap();
  bit [63:0] sa = satp_of(SV39, 16'd60, new_root());
  bit [63:0] sb = satp_of(SV39, 16'd61, new_root());
  bit [63:0] x = 64'h0000_0000_00a0_3000;
  bit [63:0] y = 64'h0000_0000_00a0_5000;
  bit [63:0] z = 64'h0000_0000_00e0_7000;
  do_reset();
  map(sa, x[47:0], 0, leaf(44'ha003, F_RWAD));
  map(sa, z[47:0], 0, leaf(44'ha007, F_RWAD));
  map(sb, z[47:0], 0, leaf(44'hb007, F_RWAD | F_G));
  set_xlat(0, sa, PRIV_S);
  check_access("4K page before the remap", 0, 0, x, 1'b1, 1'b0, 1, 1);

  // The 2M region becomes one superpage without a fence. The walk for y
  // returns it, and its install removes the old 4K entry of x.
  map(sa, x[47:0], 1, leaf(44'hc0000, F_RWAD));
  check_access("superpage walk for y", 1, 0, y, 1'b1, 1'b0, 1, 1);
  check_access("x now hits the superpage alone", 2, 0, x, 1'b1, 1'b0, 0, 0);

  // A global install under another ASID removes the non-global one
  check_access("ASID 60, z", 0, 0, z, 1'b1, 1'b0, 1, 1);
  set_xlat(0, sb, PRIV_S);
  check_access("ASID 61, global z", 0, 0, z, 1'b1, 1'b0, 1, 1);
  set_xlat(0, sa, PRIV_S);
  begin
    result_t got;
    int misses;
    access(1, 0, z, 1'b1, 1'b0, got, misses);
    checks++;
    if (!got.hit || got.pa != 40'h00_0b00_7000 || misses != 0)
      fail($sformatf("ASID 60 after the global install: expected hit pa 000b007000 without a walk, seen %s",
                     show(got)));
  end
endtask

// REQUEST ARBITRATION

task automatic expect_order(input string label, input int first, input int second);
  int waited = 0;
  while (accept_order.size() < 2 && waited < 100) begin
    step();
    waited++;
  end
  checks++;
  if (accept_order.size() != 2 || accept_order[0] != first || accept_order[1] != second)
    fail($sformatf("%s: walks accepted in order %p, expected %0d then %0d", label, accept_order, first, second));
endtask

task automatic hold_presented(input string label, input int thread, input int cycles);
  repeat (cycles) begin
    #4;
    checks++;
    if (!ptw_req_valid || ptw_req_thread != thread[0])
      fail($sformatf("%s: request of thread %0d not held", label, thread));
    step();
  end
endtask

task automatic case_arbitration();
  bit [63:0] sa = satp_of(SV39, 16'd70, new_root());
  bit [63:0] sb = satp_of(SV48, 16'd71, new_root());
  result_t got;
  do_reset();
  for (int i = 0; i < 4; i++) begin
    map(sa, 48'h0000_0b00_0000 + 48'h1000 * i, 0, leaf(44'hb000 + i, F_RWAD));
    map(sb, 48'h0000_0c00_0000 + 48'h1000 * i, 0, leaf(44'hc000 + i, F_RWAD));
  end
  set_xlat(0, sa, PRIV_S);
  set_xlat(1, sb, PRIV_S);

  // A waiting request is not replaced by the sibling's
  ready_percent = 0;
  step(2);
  accept_order.delete();
  lookup(0, 0, 64'h0000_0b00_0000, 1'b1, 1'b0, got);
  hold_presented("alone", 0, 2);
  lookup(2, 1, 64'h0000_0c00_0000, 1'b0, 1'b1, got);
  hold_presented("with the sibling waiting", 0, 4);
  ready_percent = 100;
  expect_order("thread 0 waited first", 0, 1);
  step(20);

  // Thread 0 won last, so thread 1 goes first when both wait
  accept_order.delete();
  check_access("thread 0 alone", 1, 0, 64'h0000_0b00_1000, 1'b1, 1'b0, 1, 1);
  ready_percent = 0;
  step(2);
  accept_order.delete();
  drive(0, 0, 64'h0000_0b00_2000, 1'b1, 1'b0);
  drive(1, 1, 64'h0000_0c00_2000, 1'b1, 1'b0);
  step();
  idle_ports();
  hold_presented("both waiting after thread 0 won", 1, 3);
  ready_percent = 100;
  expect_order("round robin", 1, 0);
  step(20);
  check_access("thread 0 page after arbitration", 0, 0, 64'h0000_0b00_2000, 1'b1, 1'b0, 0, 0);
  check_access("thread 1 page after arbitration", 1, 1, 64'h0000_0c00_2000, 1'b1, 1'b0, 0, 0);

  // Thread 0 won last again, and its request waits when the sibling's arrives
  ready_percent = 0;
  step(2);
  accept_order.delete();
  lookup(0, 0, 64'h0000_0b00_3000, 1'b1, 1'b0, got);
  hold_presented("alone after winning", 0, 2);
  lookup(1, 1, 64'h0000_0c00_3000, 1'b1, 1'b0, got);
  hold_presented("kept against round robin", 0, 4);
  ready_percent = 100;
  expect_order("presented request first", 0, 1);
  step(20);
endtask

// INSTALLS OF BOTH THREADS IN CONSECUTIVE CYCLES
// Thread 1 fills entries 0 to 39 and thread 0 entries 40 to 47, which by the
// reference bit rules leaves only entry 0 clear. Touching entry 0, then 2 to
// 47, then 1, then 2 to 39 and 41 to 47 leaves entries 0 and 40 clear.
// Thread 0 then takes entry 0 from thread 1, and thread 1, down to 39
// entries, takes entry 40 in the very next cycle instead of one of its own.

task automatic case_limit_consecutive();
  bit [63:0] s0 = satp_of(SV39, 16'd80, new_root());
  bit [63:0] s1 = satp_of(SV39, 16'd81, new_root());
  bit [63:0] base0 = 64'h0000_0000_0d00_0000;
  bit [63:0] base1 = 64'h0000_0000_0e00_0000;
  bit [63:0] new0 = base0 + 64'h1000 * 8;
  bit [63:0] new1 = base1 + 64'h1000 * 40;
  bit present;
  bit [8:0] seen0;
  bit [40:0] seen1;
  result_t got;
  int misses;
  int start0;
  int start1;
  do_reset();
  for (int i = 0; i <= 8; i++) map(s0, base0[47:0] + 48'h1000 * i, 0, leaf(44'hd000 + i, F_RWAD));
  for (int i = 0; i <= 40; i++) map(s1, base1[47:0] + 48'h1000 * i, 0, leaf(44'he000 + i, F_RWAD));
  set_xlat(0, s0, PRIV_S);
  set_xlat(1, s1, PRIV_S);
  for (int i = 0; i < 40; i++) access(i % 3, 1, base1 + 64'h1000 * i, 1'b1, 1'b0, got, misses);
  for (int i = 0; i < 8; i++) access(i % 3, 0, base0 + 64'h1000 * i, 1'b1, 1'b0, got, misses);
  drain_walks();
  probe(0, 1, base1, present);
  for (int i = 2; i < 40; i++) probe(i % 3, 1, base1 + 64'h1000 * i, present);
  for (int i = 0; i < 8; i++) probe(i % 3, 0, base0 + 64'h1000 * i, present);
  probe(1, 1, base1 + 64'h1000, present);
  for (int i = 2; i < 40; i++) probe(i % 3, 1, base1 + 64'h1000 * i, present);
  for (int i = 1; i < 8; i++) probe(i % 3, 0, base0 + 64'h1000 * i, present);

  walker_manual = 1'b1;
  start0 = accepted[0];
  start1 = accepted[1];
  lookup(0, 0, new0, 1'b1, 1'b0, got);
  lookup(1, 1, new1, 1'b1, 1'b0, got);
  wait_accepted(0, start0);
  wait_accepted(1, start1);
  step(2);
  respond(0, walk(s0, new0[47:12]));
  respond(1, walk(s1, new1[47:12]));
  step(2);

  for (int i = 0; i <= 8; i++) begin
    probe(i % 3, 0, base0 + 64'h1000 * i, present);
    seen0[i] = present;
  end
  for (int i = 0; i <= 40; i++) begin
    probe(i % 3, 1, base1 + 64'h1000 * i, present);
    seen1[i] = present;
  end
  walker_manual = 1'b0;
  checks++;
  if (seen0 != 9'b1_1111_1110 || seen1 != {1'b1, {39{1'b1}}, 1'b0})
    fail($sformatf("consecutive installs: thread 0 pages %b, thread 1 pages %b", seen0, seen1));
  do_reset();
endtask

// RANDOM TRAFFIC
// Lookups on three ports against pages of three address spaces, with
// walker backpressure, control changes and page table edits. Every edit is
// followed by a full fence of both threads before the next lookup, so the
// current page tables are always the reference.

typedef struct {
  bit [63:0] va;
  int level;
} page_t;

page_t random_pages[$];
bit [63:0] random_spaces[3];
bit [63:0] lookup_prev_satp[2];
bit [1:0] lookup_prev_priv[2];
bit lookup_prev_sum[2];
bit lookup_prev_mxr[2];

function automatic bit [63:0] random_leaf(input int level);
  bit [7:0] flag_choices[] = '{F_RWAD, F_RWAD, F_RWAD | F_X, F_V | F_R | F_A | F_D, F_V | F_R | F_W | F_A,
                               F_V | F_X | F_A, F_RWAD | F_U, F_V | F_R | F_W | F_D, F_RWAD | F_G};
  bit [43:0] ppn = 44'($urandom) & 44'h0fff_ffff;
  ppn = ppn & ~((44'd1 << (9 * level)) - 1);
  if ($urandom_range(0, 19) == 0) ppn[30] = 1'b1;
  if ($urandom_range(0, 29) == 0) ppn[0] = level > 0;
  return leaf(ppn, flag_choices[$urandom_range(0, flag_choices.size() - 1)] & ~F_G);
endfunction

task automatic random_map_all();
  foreach (random_pages[i])
    foreach (random_spaces[s]) map(random_spaces[s], random_pages[i].va[47:0], random_pages[i].level,
                                   random_leaf(random_pages[i].level));
  // One global page, the same in every space
  foreach (random_spaces[s]) map(random_spaces[s], 48'h0000_3000_0000, 0, leaf(44'h3_0000, F_RWAD | F_G));
endtask

function automatic result_t reference_prev(int thread, bit [63:0] va, bit read, bit write);
  bit [127:0] satp_now = xlat_satp;
  bit [3:0] priv_now = xlat_priv;
  bit [1:0] sum_now = xlat_sum;
  bit [1:0] mxr_now = xlat_mxr;
  result_t r;
  xlat_satp[thread*64+:64] = lookup_prev_satp[thread];
  xlat_priv[thread*2+:2] = lookup_prev_priv[thread];
  xlat_sum[thread] = lookup_prev_sum[thread];
  xlat_mxr[thread] = lookup_prev_mxr[thread];
  r = reference(thread, va, read, write);
  xlat_satp = satp_now;
  xlat_priv = priv_now;
  xlat_sum = sum_now;
  xlat_mxr = mxr_now;
  return r;
endfunction

task automatic case_random(input int cycles);
  int hits = 0;
  int faults = 0;
  int misses = 0;
  bit quiet;
  do_reset();
  random_pages.delete();
  random_spaces[0] = satp_of(SV39, 16'd101, new_root());
  random_spaces[1] = satp_of(SV48, 16'd102, new_root());
  random_spaces[2] = satp_of(SV39, 16'd103, new_root());
  for (int i = 0; i < 20; i++) random_pages.push_back('{64'h0000_0000_1000_0000 + 64'h1000 * i, 0});
  for (int i = 0; i < 6; i++) random_pages.push_back('{64'hffff_ffff_f000_0000 + 64'h1000 * i, 0});
  for (int i = 0; i < 6; i++) random_pages.push_back('{64'h0000_0000_2000_0000 + 64'h20_0000 * i, 1});
  for (int i = 0; i < 2; i++) random_pages.push_back('{64'h0000_0001_0000_0000 + 64'h4000_0000 * i, 2});
  random_map_all();
  set_xlat(0, random_spaces[0], PRIV_S);
  set_xlat(1, random_spaces[1], PRIV_S);
  step();

  for (int n = 0; n < cycles; n++) begin
    for (int t = 0; t < 2; t++) begin
      lookup_prev_satp[t] = xlat_satp[t*64+:64];
      lookup_prev_priv[t] = xlat_priv[t*2+:2];
      lookup_prev_sum[t] = xlat_sum[t];
      lookup_prev_mxr[t] = xlat_mxr[t];
    end
    ready_percent = 40 + 60 * (n / 500 % 2);
    quiet = 1'b0;

    // Control changes, seen by lookups one cycle later
    if ($urandom_range(0, 59) == 0) begin
      int t = $urandom_range(0, 1);
      int choice = $urandom_range(0, 9);
      xlat_satp[t*64+:64] = choice < 8 ? random_spaces[choice%3] : 64'd0;
      xlat_priv[t*2+:2] = choice == 9 ? PRIV_M : ($urandom_range(0, 3) == 0 ? PRIV_U : PRIV_S);
      xlat_sum[t] = $urandom_range(0, 1);
      xlat_mxr[t] = $urandom_range(0, 1);
    end

    // Page table edit, fenced on both threads with no lookup in between
    if ($urandom_range(0, 149) == 0) begin
      int p = $urandom_range(0, random_pages.size() - 1);
      int s = $urandom_range(0, 2);
      map(random_spaces[s], random_pages[p].va[47:0], random_pages[p].level,
          $urandom_range(0, 4) == 0 ? 64'd0 : random_leaf(random_pages[p].level));
      sfence(0, 1'b0, 48'd0, 1'b0, 16'd0);
      sfence(1, 1'b0, 48'd0, 1'b0, 16'd0);
      quiet = 1'b1;
    end else if ($urandom_range(0, 99) == 0) begin
      page_t page = random_pages[$urandom_range(0, random_pages.size() - 1)];
      sfence_valid = 1'b1;
      sfence_thread = $urandom_range(0, 1);
      sfence_va_valid = $urandom_range(0, 1);
      sfence_va = page.va[47:0];
      sfence_asid_valid = $urandom_range(0, 1);
      sfence_asid = 16'd101 + 16'($urandom_range(0, 2));
    end

    if (!quiet) begin
      for (int port = 0; port < 3; port++) begin
        if ($urandom_range(0, 1)) begin
          int t = $urandom_range(0, 1);
          int pick = $urandom_range(0, 19);
          bit [63:0] va;
          bit read = $urandom_range(0, 1);
          bit write = $urandom_range(0, 2) == 0;
          if (pick < 16) begin
            page_t page = random_pages[$urandom_range(0, random_pages.size() - 1)];
            va = page.va | ({$urandom, $urandom} & ((64'd1 << (12 + 9 * page.level)) - 1));
          end else if (pick == 16) va = 64'h0000_0000_3000_0000 | 64'($urandom_range(0, 4095));
          else if (pick == 17) va = 64'h0000_0000_5000_0000 + 64'h1000 * $urandom_range(0, 3);
          else if (pick == 18) va = 64'h0000_0080_0000_0000 | 64'($urandom_range(0, 4095));
          else va = {$urandom, $urandom};
          drive(port, t, va, read, write);
        end
      end
      #4;
      for (int port = 0; port < 3; port++) begin
        if (lookup_valid[port]) begin
          result_t got = seen(port);
          if (got.miss) misses++;
          else begin
            result_t want = reference_prev(lookup_thread[port], lookup_va[port*64+:64], lookup_read[port],
                                           lookup_write[port]);
            compare($sformatf("random cycle %0d port %0d t%0d va %h r%0d w%0d", n, port, lookup_thread[port],
                              lookup_va[port*64+:64], lookup_read[port], lookup_write[port]), got, want);
            if (got.hit) hits++;
            else faults++;
          end
        end
      end
      step();
      idle_ports();
      sfence_valid = 1'b0;
    end
  end
  $display("random traffic: %0d hits, %0d faults, %0d misses", hits, faults, misses);
  checks++;
  if (hits < cycles / 4 || misses == 0) fail("random traffic: too few hits or no misses");
  ready_percent = 100;
  do_reset();
endtask

// STRAY RESPONSES

task automatic expect_quiet(input string label);
  repeat (4) begin
    #4;
    checks++;
    if (walk_done != 2'b00 || fault_held != 2'b00) fail($sformatf("%s: walk outputs moved", label));
    step();
  end
endtask

task automatic case_stray_response();
  bit [63:0] satp = satp_of(SV39, 16'd90, new_root());
  bit [63:0] x = 64'h0000_0000_00f0_1000;
  result_t got;
  do_reset();
  map(satp, x[47:0], 0, leaf(44'hf001, F_RWAD));
  set_xlat(0, satp, PRIV_S);
  set_xlat(1, satp, PRIV_S);

  // No walk at all
  respond(1, walk(satp, x[47:12]));
  expect_quiet("stray response");
  lookup(0, 1, x, 1'b1, 1'b0, got);
  checks++;
  if (!got.miss) fail($sformatf("stray response installed: expected miss, seen %s", show(got)));
  drain_walks();

  // A walk captured but not yet accepted
  ready_percent = 0;
  step(2);
  lookup(1, 0, x, 1'b1, 1'b0, got);
  respond(0, '{fault: WALK_PAGE, pte: 64'd0, level: 0});
  expect_quiet("response before acceptance");
  ready_percent = 100;
  wait_done(0);
  check_access("walk after a response before acceptance", 1, 0, x, 1'b1, 1'b0, 0, 0);
endtask
