# Mackerel-IOCU build targets
SHELL   := /bin/bash
BUILD   ?= build
TOP     := mkc_iocu
RTL_F   := rtl/mkc_iocu.f
CONFIGS := default small large mixed
WAIVERS := rtl/lint/verilator_waivers.vlt
# Verible layout check of every RTL file; FORMAT_CHECK=0 skips it.
FORMAT_FLAGS := .verible-format.flags
FORMAT_CHECK ?= 1

.PHONY: all lint test elab coverage model formal mutants synth pnr clean equiv

all: lint test elab

# LINT
# Verilator -Wall and slang on every shipped configuration of each block; one PASS or FAIL line each.
# A block is its top, its file list and its configurations in dv/configs.list.
BLOCKS       := iocu home
TOP_iocu     := mkc_iocu
RTL_F_iocu   := rtl/mkc_iocu.f
CONFIGS_iocu := $(CONFIGS)
TOP_home     := mkc_home
RTL_F_home   := rtl/mkc_home.f
CONFIGS_home := home_default home_small home_large home_mixed home_minpool home_oneway
BLOCK_CONFIGS := $(foreach block,$(BLOCKS),$(addprefix $(block):,$(CONFIGS_$(block))))

lint:
	@mkdir -p $(BUILD)/lint
	@status=0; for pair in $(BLOCK_CONFIGS); do \
	  block=$${pair%%:*}; config=$${pair#*:}; \
	  case $$block in iocu) top=$(TOP_iocu); list=$(RTL_F_iocu) ;; home) top=$(TOP_home); list=$(RTL_F_home) ;; esac; \
	  params="$$(awk -v c=$$config '$$1 == c { $$1 = ""; print }' dv/configs.list)"; \
	  if verilator --lint-only -Wall $(WAIVERS) --top-module $$top $$params -f $$list \
	      > $(BUILD)/lint/verilator.$$config.log 2>&1; then \
	    echo "PASS lint_verilator_$$config"; \
	  else \
	    echo "FAIL lint_verilator_$$config"; grep -E '%(Warning|Error)' $(BUILD)/lint/verilator.$$config.log | head -20; status=1; \
	  fi; \
	  if slang --quiet --top $$top $$params -f $$list > $(BUILD)/lint/slang.$$config.log 2>&1; then \
	    echo "PASS lint_slang_$$config"; \
	  else \
	    echo "FAIL lint_slang_$$config"; grep -E '(warning|error)' $(BUILD)/lint/slang.$$config.log | head -20; status=1; \
	  fi; \
	done; \
	if [ "$(FORMAT_CHECK)" = 1 ]; then \
	  for file in $$(find rtl -name '*.sv' | sort); do \
	    if verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify $$file > /dev/null 2>&1; then \
	      echo "PASS format_$$(basename $$file .sv)"; \
	    else \
	      echo "FAIL format_$$(basename $$file .sv)"; status=1; \
	    fi; \
	  done; \
	fi; exit $$status

# TEST
# Given with coverage, test leaves its run to coverage, whose instrumented run
# prints the same lines and fails on the same runs.
test:
ifeq ($(filter coverage,$(MAKECMDGOALS)),)
	BUILD=$(abspath $(BUILD)) dv/run_tests.sh
else
	@echo "test runs inside coverage"
endif

# COVERAGE
# Every test of make test, built with Verilator line and user coverage, then one
# report: lines and branches over rtl/ per unit, and every cover point of
# dv/coverage/cover_points.list.
coverage:
	@status=0; \
	BUILD=$(abspath $(BUILD)) COVERAGE=1 dv/run_tests.sh || status=1; \
	python3 dv/coverage/report.py --build $(abspath $(BUILD))/coverage || status=1; \
	exit $$status

# ELAB
# Yosys reads the whole design through slang; check fails on loops, undriven or
# multiply driven nets, and no latch cell may remain after proc.
ELAB_CHECK := proc; opt_clean; check -assert; \
	select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr
# Per-tracker loops at 128 entries unroll past the reader's default limit of 4000.
ELAB_READ  := --unroll-limit 100000

elab:
	@mkdir -p $(BUILD)/elab
	@status=0; for pair in $(BLOCK_CONFIGS); do \
	  block=$${pair%%:*}; config=$${pair#*:}; \
	  case $$block in iocu) top=$(TOP_iocu); list=$(RTL_F_iocu) ;; home) top=$(TOP_home); list=$(RTL_F_home) ;; esac; \
	  params="$$(awk -v c=$$config '$$1 == c { $$1 = ""; print }' dv/configs.list)"; \
	  if TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$config.log \
	      -p "read_slang $(ELAB_READ) --top $$top $$params -f $$list; hierarchy -check -top $$top; $(ELAB_CHECK)" > /dev/null 2>&1; then \
	    echo "PASS elab_$$config"; \
	  else \
	    echo "FAIL elab_$$config"; grep -iE '(warning|error|assert)' $(BUILD)/elab/$$config.log | head -20; status=1; \
	  fi; \
	done; exit $$status

# MODEL
model:
	$(MAKE) -C model MODEL_OUT=$(abspath $(BUILD))/model

# FORMAL
formal:
	$(MAKE) -C formal BUILD=$(abspath $(BUILD))/formal

# MUTANTS
# One-line faults from dv/mutants/table.tsv and dv/mutants/home_table.tsv, each applied
# to a copy of the tree. Every row of both tables runs, and a survivor counts as
# equivalent only if its eqy proof passes in the same run. The two blocks run at once,
# and their reports are printed in turn.
MUTANT_BLOCKS ?= bridge home
mutants:
	@mkdir -p $(BUILD)/mutants; \
	report=$(abspath $(BUILD))/mutants/report; \
	rm -f $$report.*; \
	if [[ " $(MUTANT_BLOCKS) " == *" bridge "* ]]; then \
	  { BUILD=$(abspath $(BUILD)) dv/mutants/run.sh $(MUTANT_ARGS); echo $$? > $$report.bridge.status; } \
	    > $$report.bridge 2>&1 & \
	fi; \
	if [[ " $(MUTANT_BLOCKS) " == *" home "* ]]; then \
	  { BUILD=$(abspath $(BUILD)) dv/mutants/run.sh --block home $(HOME_MUTANT_ARGS); \
	    echo $$? > $$report.home.status; } > $$report.home 2>&1 & \
	fi; \
	wait; \
	status=0; \
	for block in bridge home; do \
	  [[ -f $$report.$$block ]] || continue; \
	  cat $$report.$$block; \
	  [[ $$(cat $$report.$$block.status 2> /dev/null) == 0 ]] || status=1; \
	done; \
	exit $$status

# EQUIVALENCE
# The eqy proofs of the rows in dv/mutants/equivalent.tsv and home_equivalent.tsv on
# their own; make mutants runs them as well.
equiv:
	BUILD=$(abspath $(BUILD)) dv/mutants/equiv.sh

clean:
	rm -rf $(BUILD)

# SYNTH
# The bridge and the home, each at its default size, through Yosys and the ASAP7
# libraries, timed at 333 MHz.
synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/synth

# PNR
# Reduced cuts of the design through the whole layout flow, one at a time,
# then the report of every cut and the gate-level checks of both blocks.
pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/pnr
