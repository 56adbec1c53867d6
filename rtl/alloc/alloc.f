rtl/alloc/lk_alloc_pick.v
rtl/alloc/lk_alloc_room.v
rtl/alloc/lk_alloc_next.v
rtl/alloc/lk_alloc.v
