rtl/common/mkc_fabric_pkg.sv
rtl/home/mkc_home_pkg.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/home/mkc_hn_egress.sv
dv/checkers/mkc_hn_egress_checker.sv
dv/unit/home_egress/tb_home_egress.sv
