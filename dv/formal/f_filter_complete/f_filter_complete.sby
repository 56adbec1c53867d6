[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -G FLT_COUNTERS=2 --top f_filter_complete lk_dis_filter.v f_filter_complete.sv
prep -top f_filter_complete

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/dis/lk_dis_filter.v
dv/formal/f_filter_complete/f_filter_complete.sv
