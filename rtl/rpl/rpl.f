rtl/common/lk_age_oldest.v
rtl/rpl/lk_rpl_flush.v
rtl/rpl/lk_rpl_entries.v
rtl/rpl/lk_rpl_issue.v
rtl/rpl/lk_rpl_credit.v
rtl/rpl/lk_rpl.v
