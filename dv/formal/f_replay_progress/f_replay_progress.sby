[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -formal -I . lk_age_oldest.v lk_rpl_flush.v lk_rpl_entries.v lk_rpl_issue.v lk_rpl_credit.v lk_rpl.v f_replay_progress.sv
prep -flatten -top f_replay_progress

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/include/lk_rob_age.vh
rtl/common/lk_age_oldest.v
rtl/rpl/lk_rpl_flush.v
rtl/rpl/lk_rpl_entries.v
rtl/rpl/lk_rpl_issue.v
rtl/rpl/lk_rpl_credit.v
rtl/rpl/lk_rpl.v
dv/formal/f_replay_progress/f_replay_progress.sv
