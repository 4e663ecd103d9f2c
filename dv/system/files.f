-Wno-MODDUP
-f rtl/mkc_iocu.f
-f rtl/mkc_home.f
+incdir+dv/top
+incdir+dv/system
dv/top/mkc_tb_pkg.sv
dv/system/mkc_sys_pkg.sv
dv/system/tb_system.sv
