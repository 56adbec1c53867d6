`verilator_config

coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/sva/lk_*_chk.sv"
coverage_off -file "dv/macros/*"
