SHELL  := /bin/bash
BUILD  ?= ../build/formal
PROOFS := mkc_oe_age mkc_oe_fence mkc_oe_cam mkc_oe_cover mkc_cu_hold mkc_cu_cover mkc_top_order mkc_top_order_cover mkc_top_resp_b mkc_top_resp_r mkc_top_resp_cover mkc_oe_progress mkc_oe_progress_cover

.PHONY: all $(PROOFS)

# Every proof runs, and the target fails if any of them ends in anything but PASS.
all:
	@mkdir -p $(BUILD)
	@status=0; for proof in $(PROOFS); do \
	  if $(MAKE) --no-print-directory $$proof; then :; else status=1; fi; \
	done; exit $$status

$(PROOFS):
	@mkdir -p $(BUILD)
	@start=$$(date +%s); \
	if sby -f -d $(BUILD)/$@ $@.sby > $(BUILD)/$@.log 2>&1 && grep -q 'DONE (PASS' $(BUILD)/$@.log; then \
	  echo "PASS formal_$@ ($$(( $$(date +%s) - start )) s)"; \
	else \
	  echo "FAIL formal_$@"; grep -E 'summary|DONE|ERROR' $(BUILD)/$@.log | tail -n 8; exit 1; \
	fi
