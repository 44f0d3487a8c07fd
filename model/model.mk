MODEL_SOURCE_DIR := model
MODEL_BUILD_DIR := build/model
MODEL_NAMES := handoff slice_pipe drain_line
MODEL_THREADS ?= 2
MODEL_TIME_LIMIT := 300
RUMUR ?= rumur
MODEL_CC ?= cc

# the handoff model stops its stimulus before it checks progress, so a state
# without a successor is a hang; the pipeline models check progress as
# liveness instead
MODEL_FLAGS_handoff := --deadlock-detection stuck
MODEL_FLAGS_slice_pipe := --deadlock-detection off
MODEL_FLAGS_drain_line := --deadlock-detection off

MODEL_SOURCES := $(MODEL_NAMES:%=$(MODEL_BUILD_DIR)/%.c)
MODEL_VERIFIERS := $(MODEL_NAMES:%=$(MODEL_BUILD_DIR)/%)

.PHONY: model

$(MODEL_BUILD_DIR):
	mkdir -p $@

$(MODEL_SOURCES): $(MODEL_BUILD_DIR)/%.c: $(MODEL_SOURCE_DIR)/%.m model/model.mk | $(MODEL_BUILD_DIR)
	$(RUMUR) $(MODEL_FLAGS_$*) --threads $(MODEL_THREADS) --colour off --output $@ $<

$(MODEL_VERIFIERS): $(MODEL_BUILD_DIR)/%: $(MODEL_BUILD_DIR)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

# a run fails on any error, an unreached cover or the time limit
model: $(MODEL_VERIFIERS)
	@set -e; for name in $(MODEL_NAMES); do \
	  log=$(MODEL_BUILD_DIR)/$$name.log; \
	  echo "model $$name"; \
	  status=0; \
	  timeout $(MODEL_TIME_LIMIT) $(MODEL_BUILD_DIR)/$$name > $$log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ]; then \
	    echo "model $$name: over $(MODEL_TIME_LIMIT) s"; exit 1; \
	  fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $$log; then \
	    grep -v "liveness constraints proved" $$log | tail -60; \
	    echo "model $$name: failed, see $$log"; exit 1; \
	  fi; \
	  grep "rules fired in" $$log; \
	done
