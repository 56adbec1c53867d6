rtl/sb/lk_sb_entry.v
rtl/sb/lk_sb_amo.v
rtl/sb/lk_sb_resv.v
rtl/sb/lk_sb.v
