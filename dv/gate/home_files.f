+incdir+dv/home
rtl/common/mkc_fabric_pkg.sv
rtl/home/mkc_home_pkg.sv
dv/models/fakeram_256x64.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/gate/mkc_home_shell.sv
dv/checkers/mkc_home_port_checker.sv
dv/home/mkc_hn_tb_pkg.sv
dv/home/tb_home.sv
