rtl/common/mkc_fabric_pkg.sv
rtl/common/mkc_secded_enc.sv
rtl/common/mkc_secded_dec.sv
rtl/common/mkc_fifo.sv
rtl/common/mkc_skid_buffer.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/common/mkc_ram_1r1w.sv
