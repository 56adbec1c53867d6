+incdir+rtl/include
+incdir+rtl/common
rtl/common/lk_reset_sync.v
rtl/common/lk_ram_sp.v
rtl/common/lk_ram_1r1w.v
rtl/lk_regs.v
rtl/alloc/lk_alloc_pick.v
rtl/alloc/lk_alloc_room.v
rtl/alloc/lk_alloc_next.v
rtl/alloc/lk_alloc.v
rtl/fwd/lk_fwd_extract.v
rtl/fwd/lk_fwd_sq_search.v
rtl/fwd/lk_fwd_sb_search.v
rtl/fwd/lk_fwd_pipe.v
rtl/fwd/lk_fwd.v
rtl/agu/lk_agu_issue.v
rtl/agu/lk_agu_ready.v
rtl/agu/lk_agu_va_add.v
rtl/agu/lk_agu_ld_pipe.v
rtl/agu/lk_agu_wb.v
rtl/agu/lk_agu_sta.v
rtl/agu/lk_agu_std.v
rtl/agu/lk_agu.v
rtl/lq/lk_lq_age.v
rtl/common/lk_age_oldest.v
rtl/lq/lk_lq_ring.v
rtl/lq/lk_lq_entries.v
rtl/lq/lk_lq_retire.v
rtl/lq/lk_lq_reissue.v
rtl/lq/lk_lq_scam.v
rtl/lq/lk_lq_lcam.v
rtl/lq/lk_lq.v
-f rtl/sq/sq.f
rtl/rpl/lk_rpl_flush.v
rtl/rpl/lk_rpl_entries.v
rtl/rpl/lk_rpl_issue.v
rtl/rpl/lk_rpl_credit.v
rtl/rpl/lk_rpl.v
-f rtl/sb/sb.f
rtl/tlb/lk_tlb_entry.v
rtl/tlb/lk_tlb_port.v
rtl/tlb/lk_tlb_walk.v
rtl/tlb/lk_tlb_repl.v
rtl/tlb/lk_tlb.v
rtl/dc/lk_dc_tags.v
rtl/dc/lk_dc_state.v
rtl/dc/lk_dc_banks.v
rtl/dc/lk_dc_arb.v
rtl/dc/lk_dc_lookup.v
rtl/dc/lk_dc_mshr.v
rtl/dc/lk_dc_fill.v
rtl/dc/lk_dc_wb.v
rtl/dc/lk_dc_snoop.v
rtl/dc/lk_dc_drain.v
rtl/dc/lk_dc_svc.v
rtl/dc/lk_dc_l2.v
rtl/dc/lk_dc.v
rtl/mdp/lk_mdp_hash.v
rtl/mdp/lk_mdp_ssit.v
rtl/mdp/lk_mdp_lfst.v
rtl/mdp/lk_mdp_train.v
rtl/mdp/lk_mdp.v
rtl/common/lk_h3_hash.v
rtl/dis/lk_dis_rm_count.v
rtl/dis/lk_dis_filter.v
rtl/dis/lk_dis_store.v
rtl/dis/lk_dis_queue.v
rtl/dis/lk_dis_viol.v
rtl/dis/lk_dis.v
rtl/lk_lsu.v
