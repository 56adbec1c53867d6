rtl/common/lk_h3_hash.v
rtl/dis/lk_dis_rm_count.v
rtl/dis/lk_dis_filter.v
rtl/dis/lk_dis_store.v
rtl/dis/lk_dis_queue.v
rtl/dis/lk_dis_viol.v
rtl/dis/lk_dis.v
