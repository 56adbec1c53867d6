[options]
mode bmc
depth 5

[engines]
smtbmc bitwuzla

[script]
# The reader shares a static function's locals between call sites and shorts them, so every
# function is read as automatic.
!sed -Ei 's/^(\s*)function (automatic )?/\1function automatic /' *.v *.vh
read_slang --top f_flush_isolation_rpl -I . lk_age_oldest.v lk_rpl_flush.v lk_rpl_entries.v lk_rpl_issue.v lk_rpl_credit.v lk_rpl.v f_flush_once.sv f_flush_isolation_rpl.sv
prep -top f_flush_isolation_rpl

[files]
dv/formal/f_flush_isolation_lq/f_flush_once.sv
dv/formal/f_flush_isolation_rpl/f_flush_isolation_rpl.sv
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/include/lk_rob_age.vh
rtl/common/lk_age_oldest.v
rtl/rpl/lk_rpl_flush.v
rtl/rpl/lk_rpl_entries.v
rtl/rpl/lk_rpl_issue.v
rtl/rpl/lk_rpl_credit.v
rtl/rpl/lk_rpl.v
