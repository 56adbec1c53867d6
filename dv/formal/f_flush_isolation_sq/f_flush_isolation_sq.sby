[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The reader shares a static function's locals between call sites and shorts them, so every
# function is read as automatic.
!sed -Ei 's/^(\s*)function (automatic )?/\1function automatic /' *.v *.vh
read_slang --top f_flush_isolation_sq -I . lk_sq_entry.v lk_sq_ring.v lk_sq_age.v lk_sq_release.v lk_sq_reissue.v lk_age_oldest.v lk_sq.v f_flush_once.sv f_flush_isolation_sq.sv
prep -top f_flush_isolation_sq

[files]
dv/formal/f_flush_isolation_lq/f_flush_once.sv
dv/formal/f_flush_isolation_sq/f_flush_isolation_sq.sv
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/include/lk_rob_age.vh
rtl/common/lk_age_oldest.v
rtl/sq/lk_sq_entry.v
rtl/sq/lk_sq_ring.v
rtl/sq/lk_sq_age.v
rtl/sq/lk_sq_release.v
rtl/sq/lk_sq_reissue.v
rtl/sq/lk_sq.v
