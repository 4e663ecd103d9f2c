[options]
mode cover
depth 8
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -G NUM_WR_TRACKERS=4 -G NUM_RD_TRACKERS=4 -G NUM_STREAMS=2 --top mkc_cu_hold_formal mkc_fabric_pkg.sv mkc_pkg.sv mkc_fifo.sv mkc_find_first.sv mkc_rr_arbiter.sv mkc_cu_lookup.sv mkc_cu_deadlines.sv mkc_cu_log_order.sv mkc_containment.sv mkc_cu_hold_formal.sv
prep -top mkc_cu_hold_formal

[files]
../rtl/common/mkc_fabric_pkg.sv
../rtl/mkc_pkg.sv
../rtl/common/mkc_fifo.sv
../rtl/common/mkc_find_first.sv
../rtl/common/mkc_rr_arbiter.sv
../rtl/units/mkc_cu_lookup.sv
../rtl/units/mkc_cu_deadlines.sv
../rtl/units/mkc_cu_log_order.sv
../rtl/units/mkc_containment.sv
mkc_cu_hold_formal.sv
