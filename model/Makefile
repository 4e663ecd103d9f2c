# Murphi protocol models, checked with rumur
SHELL      := /bin/bash
MODEL_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MODEL_OUT  ?= $(abspath $(MODEL_DIR)/../build/model)
MODELS     := message commit_pipeline
RUMUR      ?= rumur
CC         ?= gcc
TIME_LIMIT ?= 300

# The message model has a rule that is enabled only in the final quiescent state, so a state
# with no enabled rule is a deadlock. The cycle model can always idle and relies on its
# liveness property instead.
RUMUR_FLAGS := --deadlock-detection stuck --counterexample-trace full

.PHONY: all clean $(MODELS:%=check-%)

all: $(MODELS:%=check-%)

$(MODEL_OUT):
	mkdir -p $@

$(MODEL_OUT)/%.c: $(MODEL_DIR)/%.m | $(MODEL_OUT)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_OUT)/%: $(MODEL_OUT)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# A run fails on any error, an unreached cover, or the time limit.
check-%: $(MODEL_OUT)/%
	@echo "model $*: running, log in $(MODEL_OUT)/$*.log"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $(MODEL_OUT)/$*.log 2>&1; status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then \
	  echo "model $*: FAILED, did not finish within $(TIME_LIMIT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_OUT)/$*.log; then \
	  tail -n 60 $(MODEL_OUT)/$*.log; echo "model $*: FAILED"; exit 1; \
	fi; \
	echo "model $*: passed, $$(grep -o '[0-9]* states' $(MODEL_OUT)/$*.log | tail -n 1) in $$elapsed s"

clean:
	rm -rf $(MODEL_OUT)
