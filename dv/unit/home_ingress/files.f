+incdir+dv/unit/home_ingress
rtl/common/mkc_fabric_pkg.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/common/mkc_ram_1r1w.sv
rtl/home/mkc_home_pkg.sv
rtl/home/mkc_hn_ingress_pkg.sv
rtl/home/mkc_hn_ingress_queue.sv
rtl/home/mkc_hn_ingress_credit.sv
rtl/home/mkc_hn_tag_table.sv
rtl/home/mkc_hn_refusal_list.sv
rtl/home/mkc_hn_ingress_request.sv
rtl/home/mkc_hn_ingress_response.sv
rtl/home/mkc_hn_ingress_data.sv
rtl/home/mkc_hn_ingress.sv
dv/checkers/mkc_hn_ingress_checker.sv
dv/checkers/mkc_ram_1r1w_checker.sv
dv/unit/home_ingress/tb_home_ingress.sv
