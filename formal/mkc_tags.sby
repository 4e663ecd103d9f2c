[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -G NUM_WR_TRACKERS=4 -G NUM_RD_TRACKERS=4 -G NUM_STREAMS=2 -G DATA_WIDTH=256 --top mkc_tags_formal mkc_fabric_pkg.sv mkc_pkg.sv mkc_find_first.sv mkc_rr_arbiter.sv mkc_skid_buffer.sv mkc_wt_line.sv mkc_wt_burst_table.sv mkc_wr_tracker.sv mkc_rt_tag_table.sv mkc_tags_formal.sv
prep -top mkc_tags_formal

[files]
../rtl/common/mkc_fabric_pkg.sv
../rtl/mkc_pkg.sv
../rtl/common/mkc_find_first.sv
../rtl/common/mkc_rr_arbiter.sv
../rtl/common/mkc_skid_buffer.sv
../rtl/units/mkc_wt_line.sv
../rtl/units/mkc_wt_burst_table.sv
../rtl/units/mkc_wr_tracker.sv
../rtl/units/mkc_rt_tag_table.sv
mkc_tags_formal.sv
