

rtl/common/mkc_ram_1r1w.sv
dv/checkers/mkc_ram_1r1w_checker.sv
dv/unit/ram/tb_ram.sv
