[options]
mode prove

[engines]
abc collapse; strash; pdr

[script]
read_slang -I . -G FLT_COUNTERS=2 --top f_filter_count lk_dis_filter.v f_filter_count.sv
prep -flatten -top f_filter_count

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/dis/lk_dis_filter.v
dv/formal/f_filter_count/f_filter_count.sv
