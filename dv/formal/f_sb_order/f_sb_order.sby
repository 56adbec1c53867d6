[options]
mode bmc
depth 15

[engines]
smtbmc --nopresat bitwuzla

[script]
# The reader shares a static function's locals between call sites and shorts them, so every
# function is read as automatic.
!sed -Ei 's/^(\s*)function (automatic )?/\1function automatic /' *.v *.vh
read_slang -I . --top f_sb_order lk_sb_entry.v lk_sb_amo.v lk_sb_resv.v lk_sb_release.v lk_sb_drain.v lk_sb_atomic.v lk_sb_hold.v lk_sb_order.v lk_sb.v f_sb_order.sv
prep -flatten -top f_sb_order

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/sb/lk_sb_entry.v
rtl/sb/lk_sb_amo.v
rtl/sb/lk_sb_resv.v
rtl/sb/lk_sb_release.v
rtl/sb/lk_sb_drain.v
rtl/sb/lk_sb_atomic.v
rtl/sb/lk_sb_hold.v
rtl/sb/lk_sb_order.v
rtl/sb/lk_sb.v
dv/formal/f_sb_order/f_sb_order.sv
