rtl/common/mkc_fabric_pkg.sv
rtl/mkc_pkg.sv
rtl/units/mkc_fe_pkg.sv
rtl/common/mkc_secded_enc.sv
rtl/common/mkc_secded_dec.sv
rtl/common/mkc_fifo.sv
rtl/common/mkc_skid_buffer.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/common/mkc_ram_1r1w.sv
rtl/units/mkc_fe_marks.sv
rtl/units/mkc_fe_input_marks.sv
rtl/units/mkc_fe_splitter.sv
rtl/units/mkc_fe_line_assembly.sv
rtl/units/mkc_fe_wbuf.sv
rtl/units/mkc_axi_frontend.sv
rtl/units/mkc_oe_age_matrix.sv
rtl/units/mkc_oe_commit_select.sv
rtl/units/mkc_oe_fence_queue.sv
rtl/units/mkc_oe_fence.sv
rtl/units/mkc_oe_hazard_cam.sv
rtl/units/mkc_order_engine.sv
rtl/units/mkc_wt_line.sv
rtl/units/mkc_wt_burst_table.sv
rtl/units/mkc_wr_tracker.sv
rtl/units/mkc_rt_buffer.sv
rtl/units/mkc_rt_tag_table.sv
rtl/units/mkc_rt_burst_table.sv
rtl/units/mkc_rt_return.sv
rtl/units/mkc_rd_tracker.sv
rtl/units/mkc_fp_tx_credit.sv
rtl/units/mkc_fp_rx_credit.sv
rtl/units/mkc_fp_ready_queue.sv
rtl/units/mkc_fp_req_lane.sv
rtl/units/mkc_fp_tx_data.sv
rtl/units/mkc_fp_rx.sv
rtl/units/mkc_fp_slice_table.sv
rtl/units/mkc_fp_retry_queue.sv
rtl/units/mkc_fabric_port.sv
rtl/units/mkc_cu_lookup.sv
rtl/units/mkc_cu_deadlines.sv
rtl/units/mkc_cu_log_order.sv
rtl/units/mkc_containment.sv
rtl/units/mkc_regs.sv
rtl/mkc_iocu.sv
