BUILD    ?= $(abspath ../build/synth)
REPO     := $(abspath ..)

# BLOCKS
# make synth takes each block at its default size through synthesis and timing in its
# own folder, one after the other, and reports it.
SYNTH_BLOCKS ?= bridge home
BLOCK        ?= bridge
CUT_bridge   := default
CUT_home     := home_default
TOP_bridge   := mkc_iocu
TOP_home     := mkc_home
BLOCK_CUT     = $(CUT_$(BLOCK))
BLOCK_BUILD   = $(BUILD)/$(BLOCK)
SNAPSHOT      = $(BLOCK_BUILD)/src
VARIANT       = $(if $(filter default,$(BLOCK_CUT)),base,$(BLOCK_CUT))
REPORTS       = $(BLOCK_BUILD)/reports/asap7/mkc_iocu/$(VARIANT)
LOGS          = $(BLOCK_BUILD)/logs/asap7/mkc_iocu/$(VARIANT)

FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/config.mk CUT=$(BLOCK_CUT) WORK_HOME=$(BLOCK_BUILD) RTL_ROOT=$(SNAPSHOT)

# Yosys's abc stalls when TMPDIR is a long path, so it is pinned to /tmp.
export TMPDIR    := /tmp
export NUM_CORES ?= $(shell nproc)

# LAYOUT CUTS
# Each cut is laid out in its own folder, one after the other, because two
# layouts at once do not fit in memory. Every unit of the bridge and six units of
# the home are each in one cut of at most about 40,000 cells. Neither block fits
# one layout even at its small size, so each is synthesized whole only for the
# gate-level checks.
PNR_CUTS  ?= order_16x24x4 frontend_small wr_tracker_32x8 rd_tracker_24x4 fabric_port_default \
	containment_mixed regs_default \
	hn_tracker_8x8x2 hn_snoop_16x8x4 hn_data_default hn_memory_default hn_egress_1port hn_regs_8x8x2
GATE_CUTS ?= small home_small

# The home's ingress and request pipeline have no cut small enough to lay out, even
# at reduced sizes, so make pnr reports each as a failed layout.
PNR_UNCUT ?= mkc_hn_ingress mkc_hn_pipeline
GATE_RUN  := $(REPO)/dv/gate/run.sh

# Layouts run on four threads to leave cores and memory for other builds. The
# detail router reached 14 GB on six threads for the ordering engine cut.
PNR_CORES ?= 4
CUT_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/config.mk CUT=$(CUT) WORK_HOME=$(BUILD)/$(CUT) RTL_ROOT=$(BUILD)/$(CUT)/src \
	NUM_CORES=$(PNR_CORES)
CUT_RESULTS = $(BUILD)/$(CUT)/results/asap7/mkc_iocu/$(CUT)

.PHONY: synth block_synth snapshot flow timing summary pnr cut_snapshot cut_synth cut_layout layout_report gate clean

# SYNTHESIS
# The flow's output goes to a log per block, and the summary of each block is printed.
# A block whose flow fails still gets its summary, which then fails on the missing figures.
synth:
	@mkdir -p $(BUILD); status=0; for block in $(SYNTH_BLOCKS); do \
	  echo "synthesis of the $$block, log in $(BUILD)/$$block.log"; \
	  $(MAKE) --no-print-directory block_synth BLOCK=$$block > $(BUILD)/$$block.log 2>&1 || status=1; \
	  $(MAKE) --no-print-directory summary BLOCK=$$block || status=1; \
	done; exit $$status

block_synth: snapshot
	$(MAKE) flow
	$(MAKE) timing

# SNAPSHOT
# The flow reads a private copy of rtl/, so edits made during a long run do not reach it.
snapshot:
	rm -rf $(BLOCK_BUILD)
	mkdir -p $(SNAPSHOT)
	cp -r $(REPO)/rtl $(SNAPSHOT)/

flow:
	$(FLOW) synth

timing:
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=2_timing

summary:
	@if [ -z "$(TOP_$(BLOCK))" ]; then echo "FAIL synth $(BLOCK): unknown block"; exit 1; fi
	python3 summary.py $(REPORTS) $(LOGS) $(TOP_$(BLOCK))

# LAYOUT
pnr:
	@mkdir -p $(BUILD); status=0; for cut in $(PNR_CUTS); do \
	  echo "layout of $$cut, log in $(BUILD)/$$cut.log"; \
	  $(MAKE) --no-print-directory cut_layout CUT=$$cut > $(BUILD)/$$cut.log 2>&1 || status=1; \
	done; \
	python3 layout_report.py $(BUILD) $(PNR_CUTS) || status=1; \
	for unit in $(PNR_UNCUT); do \
	  echo "FAIL layout_$$unit: no layout cut"; status=1; \
	done; \
	for cut in $(GATE_CUTS); do \
	  echo "synthesis of $$cut, log in $(BUILD)/$$cut.log"; \
	  $(MAKE) --no-print-directory cut_synth CUT=$$cut > $(BUILD)/$$cut.log 2>&1 || status=1; \
	  $(MAKE) --no-print-directory gate CUT=$$cut || status=1; \
	done; \
	exit $$status

cut_snapshot:
	rm -rf $(BUILD)/$(CUT)
	mkdir -p $(BUILD)/$(CUT)/src
	cp -r $(REPO)/rtl $(BUILD)/$(CUT)/src/

cut_synth: cut_snapshot
	$(CUT_FLOW) synth

cut_layout: cut_synth
	$(CUT_FLOW) finish
	$(CUT_FLOW) run RUN_SCRIPT=$(CURDIR)/layout.tcl RUN_LOG_NAME_STEM=7_layout

layout_report:
	python3 layout_report.py $(BUILD) $(PNR_CUTS)

# GATE LEVEL
# The checks take the Yosys netlist of the cut, whose name is also its line in
# dv/configs.list. The script finds the block from the netlist's top module.
gate:
	@if [ ! -x $(GATE_RUN) ]; then \
	  echo "FAIL gate: $(GATE_RUN) is missing"; exit 1; \
	fi; \
	BUILD=$(BUILD) $(GATE_RUN) $(CUT_RESULTS)/1_2_yosys.v $(CUT)

clean:
	rm -rf $(BUILD)
