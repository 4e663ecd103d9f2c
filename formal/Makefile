SHELL  := /bin/bash
BUILD  ?= ../build/formal
PROOFS := mkc_top_order_cover mkc_own_cover mkc_fp_cover mkc_top_order mkc_top_resp_r mkc_top_resp_b mkc_top_resp_cover mkc_oe_age mkc_oe_fence mkc_oe_cam mkc_oe_cover mkc_cu_hold mkc_cu_cover mkc_oe_progress mkc_oe_progress_cover mkc_own_line mkc_tags mkc_fp_credit mkc_fp_resend mkc_hn_cam_chain mkc_hn_cam_cover mkc_hn_cam_victim mkc_hn_cam_victim_oneway mkc_hn_cam_victim_cover

.PHONY: all $(PROOFS)

# Every proof runs, and the target fails if any of them ends in anything but PASS.
# Each proof is single-threaded, so several run at once.
FORMAL_JOBS ?= 4

all:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) --output-sync=target $(PROOFS)

$(PROOFS):
	@mkdir -p $(BUILD)
	@start=$$(date +%s); \
	if sby -f -d $(BUILD)/$@ $@.sby > $(BUILD)/$@.log 2>&1 && grep -q 'DONE (PASS' $(BUILD)/$@.log; then \
	  echo "PASS formal_$@ ($$(( $$(date +%s) - start )) s)"; \
	else \
	  echo "FAIL formal_$@"; grep -E 'summary|DONE|ERROR' $(BUILD)/$@.log | tail -n 8; exit 1; \
	fi
