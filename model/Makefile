SHELL      := /bin/bash
MODEL_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MODEL_OUT  ?= $(abspath $(MODEL_DIR)/../build/model)
MODELS     := message commit_pipeline home_message_1 home_message_2 home_message_3 home_pipeline
RUMUR      ?= rumur
CC         ?= gcc
TIME_LIMIT ?= 300

# The message model has a rule enabled only in its final quiescent state, so any state
# without an enabled rule is a deadlock. The cycle model can always idle, and its drain
# rules turn a drain that cannot finish into a cycle that changes nothing.
DEADLOCK_message         := stuck
DEADLOCK_commit_pipeline := stuttering
DEADLOCK_home_message_1  := stuck
DEADLOCK_home_message_2  := stuck
DEADLOCK_home_message_3  := stuck
DEADLOCK_home_pipeline   := stuttering

HOME_RULES := LINE TAG
MSG_LINE   := bridge request reached a line the bridge still holds blocked
MSG_TAG    := request for a tag the home still holds

# The home's message model runs in three scenarios of one source, picked by SCENARIO.
HOME_SCENARIOS := 1 2 3

# Each pipeline rule is needed: without it the pipeline model must break an invariant.
PIPELINE_RULES := HEAD_WAITS_FOR_LOOKUP EXCLUDE_WRITTEN_WAYS EXCLUDE_DECIDE_WAYS VICTIM_SKIPS_FLIGHT \
                  VICTIM_SKIPS_ENTERING

.PHONY: all clean home-rules pipeline-rules $(MODELS:%=check-%) $(HOME_RULES:%=home-rule-%) \
	$(PIPELINE_RULES:%=pipeline-rule-%)
.SECONDARY:

all: $(MODELS:%=check-%)

$(MODEL_OUT):
	mkdir -p $@

$(MODEL_OUT)/%.c: $(MODEL_DIR)/%.m | $(MODEL_OUT)
	$(RUMUR) --deadlock-detection $(DEADLOCK_$*) --counterexample-trace full --output $@ $<

$(MODEL_OUT)/home_message_%.m: $(MODEL_DIR)/home_message.m | $(MODEL_OUT)
	sed 's/^  SCENARIO: *[0-9]*;/  SCENARIO: $*;/' $< > $@

$(MODEL_OUT)/home_message_%.c: $(MODEL_OUT)/home_message_%.m
	$(RUMUR) --deadlock-detection stuck --counterexample-trace full --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# A run fails on any error, a cover that is never hit, or the time limit.
$(MODELS:%=check-%): check-%: $(MODEL_OUT)/%.bin
	@echo "model $*: running, log in $(MODEL_OUT)/$*.log"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $(MODEL_OUT)/$*.log 2>&1; status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then \
	  echo "model $*: FAILED, no result within $(TIME_LIMIT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_OUT)/$*.log; then \
	  tail -n 80 $(MODEL_OUT)/$*.log; echo "model $*: FAILED"; exit 1; \
	fi; \
	echo "model $*: passed, $$(grep -o '[0-9]* states' $(MODEL_OUT)/$*.log | tail -n 1) in $$elapsed s"

# Each home rule is needed: without it the message model must reach the crossing it guards.
home-rules: $(HOME_RULES:%=home-rule-%)

$(HOME_RULES:%=home-rule-%): home-rule-%: $(MODEL_DIR)/message.m | $(MODEL_OUT)
	@sed 's/HOME_WAITS_ON_$*: *true;/HOME_WAITS_ON_$*: false;/' $< > $(MODEL_OUT)/message_no_$*.m
	@$(RUMUR) --deadlock-detection stuck --output $(MODEL_OUT)/message_no_$*.c $(MODEL_OUT)/message_no_$*.m
	@$(CC) -O2 -mcx16 -o $(MODEL_OUT)/message_no_$*.bin $(MODEL_OUT)/message_no_$*.c -lpthread
	@timeout $(TIME_LIMIT) $(MODEL_OUT)/message_no_$*.bin > $(MODEL_OUT)/message_no_$*.log 2>&1; \
	if grep -q "Assertion failed: .*$(MSG_$*)" $(MODEL_OUT)/message_no_$*.log; then \
	  echo "home rule $*: needed, trace in $(MODEL_OUT)/message_no_$*.log"; \
	else \
	  echo "home rule $*: FAILED, the crossing was not reached"; exit 1; \
	fi

pipeline-rules: $(PIPELINE_RULES:%=pipeline-rule-%)

$(PIPELINE_RULES:%=pipeline-rule-%): pipeline-rule-%: $(MODEL_DIR)/home_pipeline.m | $(MODEL_OUT)
	@sed 's/^  $*: *true;/  $*: false;/' $< > $(MODEL_OUT)/home_pipeline_no_$*.m
	@grep -q '^  $*: false;' $(MODEL_OUT)/home_pipeline_no_$*.m || { echo "pipeline rule $*: FAILED, not in the model"; exit 1; }
	@$(RUMUR) --deadlock-detection stuttering --output $(MODEL_OUT)/home_pipeline_no_$*.c $(MODEL_OUT)/home_pipeline_no_$*.m
	@$(CC) -O2 -mcx16 -o $(MODEL_OUT)/home_pipeline_no_$*.bin $(MODEL_OUT)/home_pipeline_no_$*.c -lpthread
	@timeout $(TIME_LIMIT) $(MODEL_OUT)/home_pipeline_no_$*.bin > $(MODEL_OUT)/home_pipeline_no_$*.log 2>&1; \
	if grep -qE "(Assertion|Invariant) .*failed|invariant .*failed" $(MODEL_OUT)/home_pipeline_no_$*.log; then \
	  echo "pipeline rule $*: needed, $$(grep -m1 -oE '(Assertion failed|invariant).*' $(MODEL_OUT)/home_pipeline_no_$*.log)"; \
	else \
	  echo "pipeline rule $*: FAILED, no invariant broke without it"; exit 1; \
	fi

clean:
	rm -rf $(MODEL_OUT)
