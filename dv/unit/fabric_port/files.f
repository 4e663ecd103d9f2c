rtl/common/mkc_fabric_pkg.sv
rtl/mkc_pkg.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/units/mkc_fp_tx_credit.sv
rtl/units/mkc_fp_rx_credit.sv
rtl/units/mkc_fp_ready_queue.sv
rtl/units/mkc_fp_req_lane.sv
rtl/units/mkc_fp_tx_data.sv
rtl/units/mkc_fp_rx.sv
rtl/units/mkc_fp_slice_table.sv
rtl/units/mkc_fp_retry_queue.sv
rtl/units/mkc_fabric_port.sv
dv/checkers/mkc_fabric_port_checker.sv
dv/unit/fabric_port/tb_fabric_port.sv
