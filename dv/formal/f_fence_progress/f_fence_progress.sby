[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top f_fence_progress lk_sb_order.v f_fence_progress.sv
prep -flatten -top f_fence_progress

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/sb/lk_sb_order.v
dv/formal/f_fence_progress/f_fence_progress.sv
