rtl/common/mkc_fabric_pkg.sv
rtl/common/mkc_secded_enc.sv
rtl/common/mkc_secded_dec.sv
rtl/common/mkc_fifo.sv
rtl/common/mkc_skid_buffer.sv
rtl/common/mkc_find_first.sv
rtl/common/mkc_rr_arbiter.sv
rtl/common/mkc_ram_1r1w.sv
rtl/common/mkc_ram_1rw.sv
rtl/home/mkc_home_pkg.sv
rtl/home/mkc_hn_tracker_pkg.sv
rtl/home/mkc_hn_ingress_pkg.sv
rtl/home/mkc_hn_ingress_queue.sv
rtl/home/mkc_hn_ingress_credit.sv
rtl/home/mkc_hn_tag_table.sv
rtl/home/mkc_hn_refusal_list.sv
rtl/home/mkc_hn_ingress_request.sv
rtl/home/mkc_hn_ingress_response.sv
rtl/home/mkc_hn_ingress_data.sv
rtl/home/mkc_hn_ingress.sv
rtl/home/mkc_hn_hazard_entry.sv
rtl/home/mkc_hn_hazard_cam.sv
rtl/home/mkc_hn_sf_queue.sv
rtl/home/mkc_hn_sf_bank.sv
rtl/home/mkc_hn_sf_compare.sv
rtl/home/mkc_hn_pipeline.sv
rtl/home/mkc_hn_home_tracker.sv
rtl/home/mkc_hn_write_tracker.sv
rtl/home/mkc_hn_evict_tracker.sv
rtl/home/mkc_hn_deadlines.sv
rtl/home/mkc_hn_tracker.sv
rtl/home/mkc_hn_snoop.sv
rtl/home/mkc_hn_data.sv
rtl/home/mkc_hn_memory.sv
rtl/home/mkc_hn_egress.sv
rtl/home/mkc_hn_log_complete.sv
rtl/home/mkc_hn_log.sv
rtl/home/mkc_hn_regs.sv
rtl/mkc_home.sv
