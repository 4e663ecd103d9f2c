+define+MKC_ASAP7_MACROS
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
rtl/common/mkc_ram_1r1w.sv
dv/checkers/mkc_ram_1r1w_checker.sv
dv/unit/ram/tb_ram.sv
dv/unit/ram_macro/tb_ram_macro.sv
