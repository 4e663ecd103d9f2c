-f rtl/mkc_home.f
+incdir+dv/home
dv/checkers/mkc_home_port_checker.sv
dv/checkers/mkc_hn_snoop_checker.sv
dv/checkers/mkc_hn_egress_checker.sv
dv/checkers/mkc_hn_data_checker.sv
dv/checkers/mkc_hn_ingress_checker.sv
dv/checkers/mkc_hn_memory_checker.sv
dv/checkers/mkc_hn_tracker_checker.sv
dv/checkers/mkc_hn_log_checker.sv
dv/home/mkc_hn_tb_pkg.sv
dv/home/tb_home.sv
