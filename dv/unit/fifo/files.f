rtl/common/mkc_fifo.sv
dv/checkers/mkc_fifo_checker.sv
dv/unit/fifo/tb_fifo.sv
