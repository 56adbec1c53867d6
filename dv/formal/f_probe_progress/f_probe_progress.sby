[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -G FLT_COUNTERS=2 --top f_probe_progress lk_h3_hash.v lk_dis_queue.v f_probe_progress.sv
prep -top f_probe_progress

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/common/lk_h3_table.vh
rtl/common/lk_h3_hash.v
rtl/dis/lk_dis_queue.v
dv/formal/f_probe_progress/f_probe_progress.sv
