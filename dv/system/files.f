-f rtl/mkc_iocu.f
rtl/common/mkc_ram_1rw.sv
rtl/home/mkc_home_pkg.sv
rtl/home/mkc_hn_tracker_pkg.sv
rtl/home/mkc_hn_ingress.sv
rtl/home/mkc_hn_hazard_cam.sv
rtl/home/mkc_hn_sf_queue.sv
rtl/home/mkc_hn_sf_bank.sv
rtl/home/mkc_hn_sf_compare.sv
rtl/home/mkc_hn_pipeline.sv
rtl/home/mkc_hn_home_tracker.sv
rtl/home/mkc_hn_write_tracker.sv
rtl/home/mkc_hn_evict_tracker.sv
rtl/home/mkc_hn_deadlines.sv
rtl/home/mkc_hn_tracker.sv
rtl/home/mkc_hn_snoop.sv
rtl/home/mkc_hn_data.sv
rtl/home/mkc_hn_memory.sv
rtl/home/mkc_hn_egress.sv
rtl/home/mkc_hn_regs.sv
rtl/mkc_home.sv
+incdir+dv/top
+incdir+dv/system
dv/top/mkc_tb_pkg.sv
dv/system/mkc_sys_pkg.sv
dv/system/tb_system.sv
