BUILD    ?= $(abspath ../build/synth)
REPO     := $(abspath ..)
SNAPSHOT := $(BUILD)/src
REPORTS  := $(BUILD)/reports/asap7/mkc_iocu/base
LOGS     := $(BUILD)/logs/asap7/mkc_iocu/base

FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(BUILD) RTL_ROOT=$(SNAPSHOT)

# Yosys's abc stalls when TMPDIR is a long path, so it is pinned to /tmp.
export TMPDIR    := /tmp
export NUM_CORES := $(shell nproc)

.PHONY: synth snapshot flow timing summary clean

synth: snapshot
	$(MAKE) flow
	$(MAKE) timing
	$(MAKE) summary

# SNAPSHOT
# The flow reads a private copy of rtl/, so edits made during a long run do not reach it.
snapshot:
	rm -rf $(SNAPSHOT) $(BUILD)/results $(BUILD)/logs $(BUILD)/objects $(BUILD)/reports
	mkdir -p $(SNAPSHOT)
	cp -r $(REPO)/rtl $(SNAPSHOT)/

flow:
	$(FLOW) synth

timing:
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=2_timing

summary:
	python3 summary.py $(REPORTS) $(LOGS)

clean:
	rm -rf $(BUILD)
