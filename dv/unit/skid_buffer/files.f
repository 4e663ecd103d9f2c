rtl/common/mkc_skid_buffer.sv
dv/checkers/mkc_skid_buffer_checker.sv
dv/unit/skid_buffer/tb_skid_buffer.sv
