rtl/common/lk_ram_sp.v
rtl/common/lk_ram_1r1w.v
rtl/dc/lk_dc_tags.v
rtl/dc/lk_dc_state.v
rtl/dc/lk_dc_banks.v
rtl/dc/lk_dc_arb.v
rtl/dc/lk_dc_lookup.v
rtl/dc/lk_dc_mshr.v
rtl/dc/lk_dc_fill.v
rtl/dc/lk_dc_wb.v
rtl/dc/lk_dc_snoop.v
rtl/dc/lk_dc_drain.v
rtl/dc/lk_dc_svc.v
rtl/dc/lk_dc_l2.v
rtl/dc/lk_dc.v
