[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top f_filter_slots lk_dis_rm_count.v f_filter_slots.sv
prep -flatten -top f_filter_slots

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/dis/lk_dis_rm_count.v
dv/formal/f_filter_slots/f_filter_slots.sv
