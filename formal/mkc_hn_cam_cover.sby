[options]
mode cover
depth 20
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --top mkc_hn_cam_formal mkc_fabric_pkg.sv mkc_home_pkg.sv mkc_find_first.sv mkc_rr_arbiter.sv mkc_hn_hazard_entry.sv mkc_hn_hazard_cam.sv mkc_hn_cam_formal.sv
prep -top mkc_hn_cam_formal

[files]
../rtl/common/mkc_fabric_pkg.sv
../rtl/home/mkc_home_pkg.sv
../rtl/common/mkc_find_first.sv
../rtl/common/mkc_rr_arbiter.sv
../rtl/home/mkc_hn_hazard_entry.sv
../rtl/home/mkc_hn_hazard_cam.sv
mkc_hn_cam_formal.sv
