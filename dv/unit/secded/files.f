rtl/common/mkc_fabric_pkg.sv
rtl/mkc_pkg.sv
rtl/common/mkc_secded_enc.sv
rtl/common/mkc_secded_dec.sv
dv/checkers/mkc_secded_dec_checker.sv
dv/unit/secded/tb_secded.sv
