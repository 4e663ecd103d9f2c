[options]
mode bmc
depth 14
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -G NUM_WR_TRACKERS=4 -G NUM_RD_TRACKERS=4 -G NUM_SLICES=2 -G DATA_WIDTH=256 -G CREDIT_CHECKS=0 --top mkc_fp_formal mkc_fabric_pkg.sv mkc_pkg.sv mkc_find_first.sv mkc_rr_arbiter.sv mkc_fp_tx_credit.sv mkc_fp_rx_credit.sv mkc_fp_ready_queue.sv mkc_fp_req_lane.sv mkc_fp_slice_table.sv mkc_fp_retry_queue.sv mkc_fp_rx.sv mkc_fp_tx_data.sv mkc_fabric_port.sv mkc_fp_formal.sv
prep -top mkc_fp_formal

[files]
../rtl/common/mkc_fabric_pkg.sv
../rtl/mkc_pkg.sv
../rtl/common/mkc_find_first.sv
../rtl/common/mkc_rr_arbiter.sv
../rtl/units/mkc_fp_tx_credit.sv
../rtl/units/mkc_fp_rx_credit.sv
../rtl/units/mkc_fp_ready_queue.sv
../rtl/units/mkc_fp_req_lane.sv
../rtl/units/mkc_fp_slice_table.sv
../rtl/units/mkc_fp_retry_queue.sv
../rtl/units/mkc_fp_rx.sv
../rtl/units/mkc_fp_tx_data.sv
../rtl/units/mkc_fabric_port.sv
mkc_fp_formal.sv
