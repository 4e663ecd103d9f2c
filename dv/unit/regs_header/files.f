rtl/common/mkc_fabric_pkg.sv
rtl/mkc_pkg.sv
rtl/units/mkc_regs.sv
dv/checkers/mkc_regs_checker.sv
dv/unit/regs_header/regs_header.cpp
dv/unit/regs_header/tb_regs_header.sv
