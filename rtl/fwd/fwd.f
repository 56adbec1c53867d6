rtl/fwd/lk_fwd_extract.v
rtl/fwd/lk_fwd_sq_search.v
rtl/fwd/lk_fwd_sb_search.v
rtl/fwd/lk_fwd_pipe.v
rtl/fwd/lk_fwd.v
