rtl/common/lk_ram_sp.v
rtl/common/lk_ram_1r1w.v
rtl/common/lk_reset_sync.v
rtl/common/lk_h3_hash.v
rtl/common/lk_age_oldest.v
