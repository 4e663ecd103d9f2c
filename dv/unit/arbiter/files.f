rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
dv/checkers/mkc_rr_arbiter_checker.sv
dv/unit/arbiter/tb_arbiter.sv
