[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
# The reader shares a static function's locals between call sites and shorts them, so every
# function is read as automatic.
!sed -Ei 's/^(\s*)function (automatic )?/\1function automatic /' *.v *.vh
read_slang --top f_flush_isolation_agu -I . lk_agu_va_add.v lk_agu_ld_pipe.v f_flush_once.sv f_flush_isolation_agu.sv
prep -top f_flush_isolation_agu

[files]
dv/formal/f_flush_isolation_lq/f_flush_once.sv
dv/formal/f_flush_isolation_agu/f_flush_isolation_agu.sv
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/include/lk_rob_age.vh
rtl/agu/lk_agu_va_add.v
rtl/agu/lk_agu_ld_pipe.v
