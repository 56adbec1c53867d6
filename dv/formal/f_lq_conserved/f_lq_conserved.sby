[options]
mode bmc
depth 4

[engines]
smtbmc bitwuzla

[script]
# The reader shares a static function's locals between call sites and shorts them, so every
# function is read as automatic.
!sed -Ei 's/^(\s*)function (automatic )?/\1function automatic /' *.v *.vh
read_slang --top f_lq_conserved -I . lk_lq_age.v lk_age_oldest.v lk_lq_ring.v lk_lq_entries.v lk_lq_retire.v lk_lq_reissue.v lk_lq_scam.v lk_lq_lcam.v lk_lq.v f_lq_conserved.sv
prep -top f_lq_conserved

[files]
dv/formal/f_lq_conserved/f_lq_conserved.sv
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/include/lk_rob_age.vh
rtl/lq/lk_lq_age.v
rtl/common/lk_age_oldest.v
rtl/lq/lk_lq_ring.v
rtl/lq/lk_lq_entries.v
rtl/lq/lk_lq_retire.v
rtl/lq/lk_lq_reissue.v
rtl/lq/lk_lq_scam.v
rtl/lq/lk_lq_lcam.v
rtl/lq/lk_lq.v
