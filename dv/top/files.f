-f rtl/mkc_iocu.f
+define+MKC_TB_RAM_INJECT
+define+MKC_TB_RTL_NAMES
+incdir+dv/top
dv/checkers/mkc_axi_frontend_checker.sv
dv/checkers/mkc_ram_inject.sv
dv/checkers/mkc_read_probe.sv
dv/checkers/mkc_containment_checker.sv
dv/checkers/mkc_fabric_port_checker.sv
dv/checkers/mkc_fifo_checker.sv
dv/checkers/mkc_iocu_checker.sv
dv/checkers/mkc_iocu_order_props.sv
dv/checkers/mkc_iocu_ownership_props.sv
dv/checkers/mkc_irq_checker.sv
dv/checkers/mkc_order_engine_checker.sv
dv/checkers/mkc_ram_1r1w_checker.sv
dv/checkers/mkc_rd_tracker_checker.sv
dv/checkers/mkc_rt_burst_table_checker.sv
dv/checkers/mkc_regs_checker.sv
dv/checkers/mkc_rr_arbiter_checker.sv
dv/checkers/mkc_secded_dec_checker.sv
dv/checkers/mkc_skid_buffer_checker.sv
dv/checkers/mkc_wr_tracker_checker.sv
dv/top/mkc_tb_pkg.sv
dv/top/tb_iocu.sv
