rtl/common/mkc_fabric_pkg.sv
rtl/home/mkc_home_pkg.sv
rtl/common/mkc_secded_enc.sv
rtl/common/mkc_secded_dec.sv
rtl/common/mkc_fifo.sv
rtl/common/mkc_ram_1r1w.sv
rtl/home/mkc_hn_data.sv
rtl/home/mkc_hn_memory.sv
dv/checkers/mkc_fifo_checker.sv
dv/checkers/mkc_ram_1r1w_checker.sv
dv/checkers/mkc_hn_data_checker.sv
dv/checkers/mkc_hn_memory_checker.sv
dv/unit/home_memory/tb_home_memory.sv
