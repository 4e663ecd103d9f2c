rtl/common/mkc_fabric_pkg.sv
rtl/mkc_pkg.sv
rtl/common/mkc_secded_enc.sv
rtl/common/mkc_secded_dec.sv
rtl/common/mkc_fifo.sv
rtl/common/mkc_skid_buffer.sv
rtl/common/mkc_ram_1r1w.sv
rtl/units/mkc_fe_pkg.sv
rtl/units/mkc_fe_marks.sv
rtl/units/mkc_fe_input_marks.sv
rtl/units/mkc_fe_splitter.sv
rtl/units/mkc_fe_line_assembly.sv
rtl/units/mkc_fe_wbuf.sv
rtl/units/mkc_axi_frontend.sv
dv/checkers/mkc_axi_frontend_checker.sv
dv/checkers/mkc_ram_inject.sv
dv/unit/frontend/tb_frontend.sv
