+incdir+dv/top
rtl/common/mkc_fabric_pkg.sv
rtl/mkc_pkg.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/gate/mkc_iocu_shell.sv
dv/top/mkc_tb_pkg.sv
dv/top/tb_iocu.sv
