rtl/lq/lk_lq_age.v
rtl/common/lk_age_oldest.v
rtl/lq/lk_lq_ring.v
rtl/lq/lk_lq_entries.v
rtl/lq/lk_lq_retire.v
rtl/lq/lk_lq_reissue.v
rtl/lq/lk_lq_scam.v
rtl/lq/lk_lq_lcam.v
rtl/lq/lk_lq.v
