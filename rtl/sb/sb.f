rtl/sb/lk_sb_entry.v
rtl/sb/lk_sb_amo.v
rtl/sb/lk_sb_resv.v
rtl/sb/lk_sb_release.v
rtl/sb/lk_sb_drain.v
rtl/sb/lk_sb_atomic.v
rtl/sb/lk_sb_hold.v
rtl/sb/lk_sb_order.v
rtl/sb/lk_sb.v
