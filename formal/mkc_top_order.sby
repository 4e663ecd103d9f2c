[options]
mode bmc
depth 24
timeout 300

[engines]
smtbmc yices

[script]
# Arrays stay as flops, because as inferred memories they slow the solver down by minutes.
# Yices unrolls the whole top about a third faster than bitwuzla.
read_slang --no-implicit-memories --top mkc_top_order_formal mkc_fabric_pkg.sv mkc_pkg.sv mkc_fe_pkg.sv mkc_secded_enc.sv mkc_secded_dec.sv mkc_fifo.sv mkc_skid_buffer.sv mkc_find_first.sv mkc_rr_arbiter.sv mkc_fe_marks.sv mkc_fe_input_marks.sv mkc_fe_splitter.sv mkc_fe_line_assembly.sv mkc_fe_wbuf.sv mkc_axi_frontend.sv mkc_oe_age_matrix.sv mkc_oe_commit_select.sv mkc_oe_fence_queue.sv mkc_oe_fence.sv mkc_oe_hazard_cam.sv mkc_order_engine.sv mkc_wt_line.sv mkc_wt_burst_table.sv mkc_wr_tracker.sv mkc_rt_buffer.sv mkc_rt_tag_table.sv mkc_rt_burst_table.sv mkc_rt_return.sv mkc_rd_tracker.sv mkc_fp_tx_credit.sv mkc_fp_rx_credit.sv mkc_fp_ready_queue.sv mkc_fp_req_lane.sv mkc_fp_tx_data.sv mkc_fp_rx.sv mkc_fp_slice_table.sv mkc_fp_retry_queue.sv mkc_fabric_port.sv mkc_cu_lookup.sv mkc_cu_deadlines.sv mkc_cu_log_order.sv mkc_containment.sv mkc_regs.sv mkc_iocu.sv mkc_ram_1r1w_free.sv mkc_top_env.sv mkc_top_order_formal.sv
prep -top mkc_top_order_formal

[files]
../rtl/common/mkc_fabric_pkg.sv
../rtl/mkc_pkg.sv
../rtl/units/mkc_fe_pkg.sv
../rtl/common/mkc_secded_enc.sv
../rtl/common/mkc_secded_dec.sv
../rtl/common/mkc_fifo.sv
../rtl/common/mkc_skid_buffer.sv
../rtl/common/mkc_find_first.sv
../rtl/common/mkc_rr_arbiter.sv
../rtl/units/mkc_fe_marks.sv
../rtl/units/mkc_fe_input_marks.sv
../rtl/units/mkc_fe_splitter.sv
../rtl/units/mkc_fe_line_assembly.sv
../rtl/units/mkc_fe_wbuf.sv
../rtl/units/mkc_axi_frontend.sv
../rtl/units/mkc_oe_age_matrix.sv
../rtl/units/mkc_oe_commit_select.sv
../rtl/units/mkc_oe_fence_queue.sv
../rtl/units/mkc_oe_fence.sv
../rtl/units/mkc_oe_hazard_cam.sv
../rtl/units/mkc_order_engine.sv
../rtl/units/mkc_wt_line.sv
../rtl/units/mkc_wt_burst_table.sv
../rtl/units/mkc_wr_tracker.sv
../rtl/units/mkc_rt_buffer.sv
../rtl/units/mkc_rt_tag_table.sv
../rtl/units/mkc_rt_burst_table.sv
../rtl/units/mkc_rt_return.sv
../rtl/units/mkc_rd_tracker.sv
../rtl/units/mkc_fp_tx_credit.sv
../rtl/units/mkc_fp_rx_credit.sv
../rtl/units/mkc_fp_ready_queue.sv
../rtl/units/mkc_fp_req_lane.sv
../rtl/units/mkc_fp_tx_data.sv
../rtl/units/mkc_fp_rx.sv
../rtl/units/mkc_fp_slice_table.sv
../rtl/units/mkc_fp_retry_queue.sv
../rtl/units/mkc_fabric_port.sv
../rtl/units/mkc_cu_lookup.sv
../rtl/units/mkc_cu_deadlines.sv
../rtl/units/mkc_cu_log_order.sv
../rtl/units/mkc_containment.sv
../rtl/units/mkc_regs.sv
../rtl/mkc_iocu.sv
mkc_ram_1r1w_free.sv
mkc_top_env.sv
mkc_top_order_formal.sv
