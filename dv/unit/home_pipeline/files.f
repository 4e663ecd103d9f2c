rtl/common/mkc_fabric_pkg.sv
rtl/home/mkc_home_pkg.sv
rtl/common/mkc_secded_enc.sv
rtl/common/mkc_secded_dec.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/common/mkc_ram_1rw.sv
rtl/home/mkc_hn_hazard_entry.sv
rtl/home/mkc_hn_hazard_cam.sv
rtl/home/mkc_hn_sf_queue.sv
rtl/home/mkc_hn_sf_bank.sv
rtl/home/mkc_hn_sf_compare.sv
rtl/home/mkc_hn_pipeline.sv
dv/checkers/mkc_ram_1rw_checker.sv
dv/checkers/mkc_hn_sf_queue_checker.sv
dv/checkers/mkc_hn_hazard_cam_checker.sv
dv/checkers/mkc_hn_pipeline_checker.sv
dv/unit/home_pipeline/tb_home_pipeline.sv
