[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top f_filter_wiring lk_dis.v lk_dis_rm_count.v lk_dis_filter.v lk_dis_store.v lk_dis_queue.v lk_dis_viol.v lk_h3_hash.v f_filter_wiring.sv
prep -flatten -top f_filter_wiring
setundef -undriven -anyseq

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/include/lk_regmap.vh
rtl/include/lk_rob_age.vh
rtl/dis/lk_dis.v
rtl/dis/lk_dis_rm_count.v
rtl/dis/lk_dis_filter.v
rtl/dis/lk_dis_store.v
rtl/dis/lk_dis_queue.v
rtl/dis/lk_dis_viol.v
rtl/common/lk_h3_hash.v
rtl/common/lk_h3_table.vh
dv/formal/f_filter_wiring/f_filter_wiring.sv
