rtl/sq/lk_sq_entry.v
rtl/sq/lk_sq_ring.v
rtl/sq/lk_sq_age.v
rtl/sq/lk_sq_release.v
rtl/sq/lk_sq_reissue.v
rtl/sq/lk_sq.v
