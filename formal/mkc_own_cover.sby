[options]
mode cover
depth 7
timeout 300

[engines]
smtbmc bitwuzla

[script]
# Arrays stay as flops, because as inferred memories they slow the solver down by minutes.
read_slang --no-implicit-memories -G NUM_WR_TRACKERS=4 -G NUM_RD_TRACKERS=4 -G NUM_STREAMS=2 --top mkc_own_formal mkc_fabric_pkg.sv mkc_pkg.sv mkc_fifo.sv mkc_find_first.sv mkc_rr_arbiter.sv mkc_oe_age_matrix.sv mkc_oe_commit_select.sv mkc_oe_fence_queue.sv mkc_oe_fence.sv mkc_oe_hazard_cam.sv mkc_order_engine.sv mkc_oe_formal.sv mkc_own_formal.sv
prep -top mkc_own_formal
# The engine harness's own covers are reached by mkc_oe_cover.
chformal -cover -remove a:src=*mkc_oe_formal.sv*

[files]
../rtl/common/mkc_fabric_pkg.sv
../rtl/mkc_pkg.sv
../rtl/common/mkc_fifo.sv
../rtl/common/mkc_find_first.sv
../rtl/common/mkc_rr_arbiter.sv
../rtl/units/mkc_oe_age_matrix.sv
../rtl/units/mkc_oe_commit_select.sv
../rtl/units/mkc_oe_fence_queue.sv
../rtl/units/mkc_oe_fence.sv
../rtl/units/mkc_oe_hazard_cam.sv
../rtl/units/mkc_order_engine.sv
mkc_oe_formal.sv
mkc_own_formal.sv
