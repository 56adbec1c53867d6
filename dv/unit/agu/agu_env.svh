// DATA TLB MODEL
// Answers every lookup port in the cycle of the lookup, as the TLB note
// describes, from the page table of the reference package.
always_comb begin
  for (int port = 0; port < 3; port++) begin
    xlat_t xlat;
    xlat = tlb_eval(
      int'(tlb_lookup_thread_s2[port]),
      tlb_lookup_va_s2[port*64+:64],
      tlb_lookup_write_s2[port],
      cycle
    );
    tlb_pa_s2[port*40+:40] = xlat.pa;
    tlb_hit_s2[port] = tlb_lookup_valid_s2[port] && xlat.kind == 0;
    tlb_miss_s2[port] = tlb_lookup_valid_s2[port] && xlat.kind == 1;
    tlb_fault_s2[port] = tlb_lookup_valid_s2[port] && xlat.kind == 2;
    tlb_cause_s2[port*5+:5] = 5'(xlat.cause);
  end
end

// LINE SEARCH MODEL
// The answer depends on the line alone, as a pending search would give it.
always_comb begin
  for (int pipe = 0; pipe < 2; pipe++) begin
    logic [34:0] key;
    key = {agu_flt_thread_s3[pipe], agu_flt_line_s3[pipe*34+:34]};
    dis_probe_replay_s3[pipe] = probe_held(key, cycle);
    dis_probe_slot_s3[pipe*PROBE_SLOT_W+:PROBE_SLOT_W] =
        probe_held(key, cycle) ? PROBE_SLOT_W'(probe_tab[key]) : '0;
  end
end

// FORWARDING MODEL
// Stage 2 fields are registered, the frame joins them in stage 3, and the
// result is registered for stage 4, as in the forwarding note.
logic [1:0] fwd_v3;
logic [1:0] fwd_t3;
logic [8:0] fwd_w3 [2];
logic [7:0] fwd_m3 [2];

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    fwd_v3 <= 2'b00;
    fwd_valid_s4 <= 2'b00;
  end else begin
    for (int pipe = 0; pipe < 2; pipe++) begin
      logic [37:0] key;
      logic [ 7:0] mask;
      fwd_v3[pipe] <= fwd_ld_valid_s2[pipe];
      fwd_t3[pipe] <= fwd_ld_thread_s2[pipe];
      fwd_w3[pipe] <= fwd_ld_word_s2[pipe*9+:9];
      fwd_m3[pipe] <= fwd_ld_mask_s2[pipe*8+:8];

      mask = fwd_m3[pipe];
      key  = {fwd_t3[pipe], fwd_ld_frame_s3[pipe*28+:28], fwd_w3[pipe]};
      fwd_valid_s4[pipe] <= fwd_v3[pipe];
      fwd_outcome_s4[pipe*3+:3] <= 3'(OUT_HIT);
      fwd_reason_s4[pipe*3+:3] <= 3'd0;
      fwd_sq_s4[pipe*JW+:JW] <= '0;
      fwd_rob_s4[pipe*8+:8] <= 8'd0;
      fwd_committed_s4[pipe] <= 1'b0;
      fwd_word_s4[pipe*64+:64] <= 64'd0;
      if (fwd_held(key, cycle) && (fwd_tab[key].mask & mask) != 0) begin
        fwd_entry_t entry;
        entry = fwd_tab[key];
        fwd_rob_s4[pipe*8+:8]  <= entry.rob;
        fwd_sq_s4[pipe*JW+:JW] <= JW'(entry.sq);
        if (entry.kind == FWD_WAIT) begin
          fwd_outcome_s4[pipe*3+:3] <= 3'(OUT_REPLAY);
          fwd_reason_s4[pipe*3+:3]  <= 3'(entry.reason);
        end else if ((entry.mask & mask) != mask) begin
          fwd_outcome_s4[pipe*3+:3] <= 3'(OUT_REPLAY);
          fwd_reason_s4[pipe*3+:3]  <= 3'(RPL_PARTIAL);
        end else begin
          fwd_outcome_s4[pipe*3+:3] <= 3'(entry.kind == FWD_SQ ? OUT_FWD_SQ : OUT_FWD_SB);
          fwd_committed_s4[pipe] <= entry.kind == FWD_SQ && entry.committed;
          fwd_word_s4[pipe*64+:64]  <= entry.data & byte_mask(mask);
        end
      end
    end
  end
end

// L1 LOAD PORT MODEL
// The PA of stage 2 is registered, and the stage 3 result is registered
// for stage 4. The tag hit shown in stage 3 agrees with the stage 4
// outcome: MISS and MSHR replays missed the tags, a BANK replay may have
// hit or missed, and without a translation the tags were compared with a
// meaningless PA.
logic [ 1:0] dc_v3;
logic [39:0] dc_pa3[2];

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    dc_v3 <= 2'b00;
    dc_ld_hit_s3 <= 2'b00;
    dc_ld_replay_s4 <= 2'b00;
  end else begin
    for (int pipe = 0; pipe < 2; pipe++) begin
      logic [36:0] word2;
      word2 = dc_ld_pa_s2[pipe*40+3+:37];
      if (!dc_ld_valid_s2[pipe]) dc_ld_hit_s3[pipe] <= 1'b0;
      else if (!dc_ld_xlat_s2[pipe]) dc_ld_hit_s3[pipe] <= 1'($urandom_range(0, 1));
      else if (!dc_held(word2, cycle + 1)) dc_ld_hit_s3[pipe] <= 1'b1;
      else if (dc_tab[word2] == RPL_BANK) dc_ld_hit_s3[pipe] <= 1'($urandom_range(0, 1));
      else dc_ld_hit_s3[pipe] <= 1'b0;
      dc_v3[pipe] <= dc_ld_valid_s2[pipe] && dc_ld_xlat_s2[pipe];
      dc_pa3[pipe] <= dc_ld_pa_s2[pipe*40+:40];
      dc_ld_replay_s4[pipe] <= dc_v3[pipe] && dc_held(dc_pa3[pipe][39:3], cycle);
      dc_ld_reason_s4[pipe*3+:3] <= dc_held(
          dc_pa3[pipe][39:3], cycle
      ) ? 3'(dc_tab[dc_pa3[pipe][39:3]]) : 3'd0;
      dc_ld_mshr_s4[pipe*4+:4] <= dc_pa3[pipe][9:6];
      dc_ld_word_s4[pipe*64+:64] <= mem_word(dc_pa3[pipe][39:3]);
    end
  end
end
