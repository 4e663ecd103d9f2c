[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -G NUM_WR_TRACKERS=4 -G NUM_STREAMS=2 --top mkc_oe_progress_formal mkc_fabric_pkg.sv mkc_pkg.sv mkc_find_first.sv mkc_rr_arbiter.sv mkc_oe_commit_select.sv mkc_oe_progress_formal.sv
prep -top mkc_oe_progress_formal

[files]
../rtl/common/mkc_fabric_pkg.sv
../rtl/mkc_pkg.sv
../rtl/common/mkc_find_first.sv
../rtl/common/mkc_rr_arbiter.sv
../rtl/units/mkc_oe_commit_select.sv
mkc_oe_progress_formal.sv
