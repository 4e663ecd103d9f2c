rtl/common/mkc_fabric_pkg.sv
rtl/home/mkc_home_pkg.sv
rtl/home/mkc_hn_tracker_pkg.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/home/mkc_hn_home_tracker.sv
rtl/home/mkc_hn_write_tracker.sv
rtl/home/mkc_hn_evict_tracker.sv
rtl/home/mkc_hn_deadlines.sv
rtl/home/mkc_hn_tracker.sv
dv/checkers/mkc_rr_arbiter_checker.sv
dv/checkers/mkc_hn_tracker_checker.sv
dv/unit/home_tracker/mkc_hn_tracker_harness.sv
dv/unit/home_tracker/tb_home_tracker.sv
