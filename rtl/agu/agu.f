rtl/fwd/lk_fwd_extract.v
rtl/agu/lk_agu_issue.v
rtl/agu/lk_agu_ready.v
rtl/agu/lk_agu_va_add.v
rtl/agu/lk_agu_ld_pipe.v
rtl/agu/lk_agu_wb.v
rtl/agu/lk_agu_sta.v
rtl/agu/lk_agu_std.v
rtl/agu/lk_agu.v
