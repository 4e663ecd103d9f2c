rtl/common/mkc_fabric_pkg.sv
+incdir+dv/home
+incdir+dv/unit/home_ref
dv/unit/home_ref/mkc_hn_ref_test_pkg.sv
dv/unit/home_ref/tb_home_ref.sv
