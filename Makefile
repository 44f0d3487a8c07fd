# Idabel-LLC build and test entry points

SHELL := /bin/bash
BUILD ?= build
TOP ?= idl_top

include tools/tools.mk

RTL_F := rtl/idl_top.f
CHK_F := rtl/idl_top_chk.f

# shipped builds: full size, the two-slice proof build and the reduced layout slice
BUILDS := full proof layout macros
PARAMS_full :=
PARAMS_proof := -GNUM_SLICES=2 -GSETS=4
PARAMS_layout := -GSETS=64

# the layout build with the arrays on SRAM macros, whose simulation models come first
PARAMS_macros := -GSETS=64 -DIDL_RAM_MACROS
FILES_macros := -f rtl/ram_macros.f

# Verilator -O0 skips the optimization passes, which add no lint findings (the same
# warnings on every build) but doubled the time of the full build.
VERILATOR_LINT := verilator --lint-only -Wall -O0 lint/verilator.vlt
SLANG_LINT := slang --quiet --error-limit=0 -Werror -Wwidth-trunc -Wwidth-expand -Wimplicit-conv

# units whose mutants run; a unit joins once its own tests pass
MUTANT_UNITS := ingress bucket_map mem_port regs tag_pipe mshr wbb data_array walker reconfig atomic hold_queue rsv_store slice
MUTANT_JOBS ?= $(shell nproc)
# wall-clock limit of one mutant's test run; the unit testbenches' own watchdogs end a hung run sooner
MUTANT_LIMIT ?= 1500

.PHONY: all check lint elab test unit top mutants clean

all: check

check: lint test elab formal mutants

# lint: both linters on every shipped build, with the bound checkers
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	$(VERILATOR_LINT) --top-module $(TOP) $(FILES_$*) -f $(RTL_F) -f $(CHK_F) $(PARAMS_$*)

lint-slang-%:
	$(SLANG_LINT) --top $(TOP) $(FILES_$*) -f $(RTL_F) -f $(CHK_F) $(PARAMS_$*)

# elab: synthesis reads the full design, without the checkers
elab:
	$(call ELAB,$(TOP),$(RTL_F))

# test: unit tests, then the top-level tests once their harness is there
UNIT_MK := $(wildcard dv/unit/*/unit.mk)
include $(UNIT_MK)
UNIT_TARGETS := $(patsubst dv/unit/%/unit.mk,unit-%,$(UNIT_MK))

unit: $(UNIT_TARGETS)

-include dv/top.mk

test: unit $(if $(wildcard dv/top.mk),top-tests)

top: top-tests

# mutants: deliberate one-line faults in copies of the tree, each against its unit's test
# the rows' own tests must pass on the tree before any mutant is run against them
MUTANT_TESTS := $(sort $(shell awk -F'\t' '!/^#/ && $$1 != "id" {print $$7}' dv/mutants/mutants.tsv))

# under make -jN the rows take their slots from make's job server, so that they share the cores with the
# top-level tests instead of adding MUTANT_JOBS processes to them
MAKE_JOBSERVER = $(patsubst --jobserver-auth=fifo:%,%,$(filter --jobserver-auth=fifo:%,$(MAKEFLAGS)))

mutants: $(MUTANT_TESTS)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL BUILD=$(BUILD) \
	  dv/mutants/run.sh -j $(MUTANT_JOBS) $(addprefix -s ,$(MAKE_JOBSERVER)) -t $(MUTANT_LIMIT) \
	  dv/mutants/mutants.tsv $(MUTANT_UNITS)

-include model/model.mk

# synth: the full-size design for ASAP7, not part of check. Each unit is synthesized alone, then the
# top with the units as black boxes; synth-whole builds the whole design at once with the units kept.
-include syn/synth.mk

# pnr: the units placed and routed at reduced sizes, outside check
-include pnr/pnr.mk

# gate-level tests of the synthesized netlist, outside check
-include dv/gl/gl.mk

.PHONY: synth synth-whole synth-top synth-check-flow $(addprefix synth-,$(SYNTH_UNITS))
synth: $(addprefix synth-,$(SYNTH_UNITS)) synth-top
	cat $(foreach b,$(SYNTH_UNITS) top,$(SYNTH_DIR)/$(b)/summary.txt) >$(SYNTH_DIR)/summary.txt

synth-check-flow:
	$(if $(FLOW_HOME),,$(error synth needs FLOW_HOME, the OpenROAD flow scripts folder with the asap7 platform))

$(addprefix synth-,$(SYNTH_UNITS)): synth-%: synth-check-flow
	@mkdir -p $(SYNTH_DIR)/$*
	$(call SYNTH_RUN,$(SYNTH_DIR)/$*,$*,,)
	$(call SYNTH_REPORT,$(SYNTH_DIR)/$*,$*,)

synth-top: synth-check-flow
	@mkdir -p $(SYNTH_DIR)/top
	$(call SYNTH_RUN,$(SYNTH_DIR)/top,$(TOP),,$(SYNTH_UNITS))
	$(call SYNTH_REPORT,$(SYNTH_DIR)/top,$(TOP),)

synth-whole: synth-check-flow
	@mkdir -p $(SYNTH_DIR)/whole
	$(call SYNTH_RUN,$(SYNTH_DIR)/whole,$(TOP),$(SYNTH_UNITS),)
	$(call SYNTH_REPORT,$(SYNTH_DIR)/whole,$(TOP),$(SYNTH_UNITS))

clean:
	rm -rf $(BUILD)

# formal: every proof job as a target of its own, so that make -j runs them side by side. A job passes
# only when the tool ends with PASS; a failed, undecided or timed-out proof or a tool error fails it.
# FORMAL_LIMIT is the wall-clock limit of one job, in seconds, beside the time-out in its .sby file.
FORMAL_JOBS ?= hold_queue.prove bucket_map.prove_0 bucket_map.prove_1 bucket_map.prove_255 handoff.bmc_1 \
  handoff.cover_1 mem_chan.bmc mem_chan.cover mshr.index mshr.reset replay_free.prove rr_grouped.prove
FORMAL_LIMIT ?= 660
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_JOBS))

.PHONY: formal formal-force

formal: $(FORMAL_TARGETS)
	@cat $(foreach job,$(FORMAL_JOBS),$(BUILD)/formal/$(job).result)

# a pattern rule is not searched for a phony target, so each job depends on a phony one instead
formal-%: formal-force
	@mkdir -p $(BUILD)/formal
	@file=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); dir=$(abspath $(BUILD))/formal/$*; \
	  rm -rf $$dir $(BUILD)/formal/$*.result; start=$$(date +%s); \
	  (cd formal && TMPDIR=/tmp timeout $(FORMAL_LIMIT) sby -f $$file.sby $$task -d $$dir) >$$dir.log 2>&1; \
	  rc=$$?; status=$$(cat $$dir/status 2>/dev/null | cut -d' ' -f1); took=$$(($$(date +%s) - start)); \
	  [ $$rc -eq 124 ] && status="TIMEOUT (wall clock)"; \
	  echo "formal $$file $$task: $${status:-no status} in $${took}s" | tee $(BUILD)/formal/$*.result; \
	  [ $$rc -eq 0 ] && [ "$$status" = PASS ] || { tail -n 20 $$dir.log; exit 1; }

formal-force:

include dv/coverage/coverage.mk
