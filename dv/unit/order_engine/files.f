rtl/common/mkc_fabric_pkg.sv
rtl/mkc_pkg.sv
rtl/common/mkc_fifo.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/units/mkc_oe_age_matrix.sv
rtl/units/mkc_oe_commit_select.sv
rtl/units/mkc_oe_fence_queue.sv
rtl/units/mkc_oe_fence.sv
rtl/units/mkc_oe_hazard_cam.sv
rtl/units/mkc_order_engine.sv
dv/checkers/mkc_fifo_checker.sv
dv/checkers/mkc_rr_arbiter_checker.sv
dv/checkers/mkc_order_engine_checker.sv
dv/unit/order_engine/mkc_oe_tb_pkg.sv
dv/unit/order_engine/tb_order_engine.sv
