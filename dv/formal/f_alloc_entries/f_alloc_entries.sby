[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The reader shares a static function's locals between call sites and shorts them, so every
# function is read as automatic.
!sed -Ei 's/^(\s*)function (automatic )?/\1function automatic /' *.v *.vh
read_slang --top f_alloc_entries -I . lk_alloc_pick.v lk_alloc_next.v lk_alloc_room.v lk_alloc.v f_alloc_entries.sv
prep -flatten -top f_alloc_entries

[files]
rtl/include/lk_defs.vh
rtl/include/lk_sizes.vh
rtl/alloc/lk_alloc_pick.v
rtl/alloc/lk_alloc_next.v
rtl/alloc/lk_alloc_room.v
rtl/alloc/lk_alloc.v
dv/formal/f_alloc_entries/f_alloc_entries.sv
