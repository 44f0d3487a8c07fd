# coverage: line and branch coverage of the RTL, measured with Verilator on the four-slice top-level
# harness and the unit testbenches, merged and summed per RTL file

COV_BUILD := $(BUILD)/cov
COV_VERILATOR ?= verilator
COV_TOOL ?= verilator_coverage
COV_JOBS ?= 2
COV_FLAGS := --coverage-line --coverage-user
COV_EXCLUDE := dv/coverage/exclude.txt
COV_MIN_LINE ?= 90
COV_MIN_BRANCH ?= 90

# Coverage is counted per module and not per instance, so the four-slice build (every unit present, the 256
# buckets over four slices) counts the same lines as the full design. With 16 slices the counters made some
# 545 MB of C++. Modules stay classes of their own (-fno-inline), and loops of more than four passes stay
# loops, which halves the C++ to some 74 MB.
COV_TOP_PARAMS := $(TOP_PARAMS_four)
COV_TOP_DEFS := $(TOP_DEFS_four)
COV_UNROLL := --unroll-count 4 --unroll-stmts 64
COV_TOP_FLAGS := --cc --exe --top-module idl_top -O2 -fno-inline $(COV_UNROLL) --x-assign unique --x-initial unique \
  --assert $(COV_FLAGS)
COV_TOP_SV := dv/coverage/idl_cov_dump.sv
COV_TOP_CXX := $(abspath dv/coverage/cov_dump.cpp)

# Verilator writes the C++ and its makefile, and the compile runs under this make, so that it takes its
# slots from the job server of the run.
$(COV_BUILD)/top/Vidl_top.mk: $(TOP_DEPS) $(COV_TOP_SV) $(COV_TOP_CXX) | coverage-tools
	@rm -rf $(COV_BUILD)/top
	@mkdir -p $(COV_BUILD)/top
	$(COV_VERILATOR) $(COV_TOP_FLAGS) -f $(TOP_RTL_F) $(addprefix -f ,$(TOP_CHK_F)) $(TOP_TB_SV) $(COV_TOP_SV) \
	  $(COV_TOP_PARAMS) -Mdir $(COV_BUILD)/top -o tb $(TOP_CXX) $(COV_TOP_CXX) \
	  -CFLAGS "-I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath rtl/include) $(COV_TOP_DEFS)"

# The code run once at start is compiled without optimization, because gcc took over ten minutes of CPU time
# on one such file of the bucket map at -O1.
$(COV_BUILD)/top/tb: $(COV_BUILD)/top/Vidl_top.mk
	+$(MAKE) --no-print-directory -C $(COV_BUILD)/top -f Vidl_top.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Unit testbenches, each run by its own recipe with the simulator command replaced by the Verilator build
# and run. A recipe that does not build or pass leaves its status, and the target lists it and fails. Every
# unit testbench of the tree runs, except those listed in the exclusion file with their reasons.
COV_ALL_UNITS := $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))
COV_LEFT_OUT := $(shell sed -n 's/^unit:\([A-Za-z0-9_]*\).*/\1/p' $(COV_EXCLUDE))
COV_UNITS ?= $(filter-out $(COV_LEFT_OUT),$(COV_ALL_UNITS))

# Every top-level test of the four-slice build, longest first, but those that the exclusion file leaves out
# with their reasons. Each stops after COV_TOP_CPU seconds, the budget of the four-slice build's tests,
# which leaves room for a loaded machine (dv/top.mk).
COV_TOP_LEFT_OUT := $(shell sed -n 's/^test:\([A-Za-z0-9_]*\).*/\1/p' $(COV_EXCLUDE))
COV_TOP_TESTS ?= $(filter-out $(COV_TOP_LEFT_OUT),$(call top_order,four))
COV_TOP_CPU ?= $(TOP_TEST_CPU_four)

COV_TOP_RESULTS := $(patsubst %,$(COV_BUILD)/logs/%.rc,$(COV_TOP_TESTS))
COV_UNIT_RESULTS := $(patsubst %,$(COV_BUILD)/unit/%.rc,$(COV_UNITS))

.PHONY: coverage coverage-report coverage-tools $(COV_UNIT_RESULTS) $(COV_TOP_RESULTS)

coverage-tools:
	@for tool in $(COV_VERILATOR) $(COV_TOOL) python3; do \
	  command -v $$tool >/dev/null || { echo "coverage: $$tool not found"; exit 1; }; \
	done

# Verilator flattens the crossbar benches of the bucket map into one class of some 60 MB of C++, which did not
# compile in 18 minutes. With the modules kept as classes and no optimization, the full-size crossbar bench
# compiled in under three CPU minutes and ran in two and a half.
COV_SIM_FLAGS_bucket_map := -fno-inline
COV_OPT_bucket_map := -O0

$(COV_UNIT_RESULTS): $(COV_BUILD)/unit/%.rc: | coverage-tools
	@mkdir -p $(COV_BUILD)/unit/$*
	@rm -f $@ $(COV_BUILD)/unit/$*/*/coverage.dat
	@TIMEFORMAT='%U %S'; { time COV_SIM_FLAGS='$(COV_SIM_FLAGS_$*)' COV_OPT='$(or $(COV_OPT_$*),-O1)' \
	  $(MAKE) --no-print-directory unit-$* BUILD=$(BUILD) \
	  SV_SIM="dv/coverage/unit_sim.sh $(COV_BUILD)/unit/$*" SV_SIM_TOP=--top SV_SIM_SEED=--seed \
	  'SV_SIM_RANDOM_INIT=--random-init' >$(COV_BUILD)/unit/$*.log 2>&1; } 2>$(COV_BUILD)/unit/$*.time; \
	  status=$$?; echo $$status >$@; \
	  awk '{ printf "%.0f\n", $$1 + $$2 }' $(COV_BUILD)/unit/$*.time >$(COV_BUILD)/unit/$*.cpu; \
	  echo "coverage unit $* exit $$status, $$(cat $(COV_BUILD)/unit/$*.cpu) s of CPU with its builds"; \
	  tail -n 3 $(COV_BUILD)/unit/$*.log || true

# A test that fails its checks still leaves its counts, one stopped by a limit leaves none. A test that
# missed only figures ends with the status 3, which the report counts as a known failure when every
# figure is listed for it.
$(COV_TOP_RESULTS): $(COV_BUILD)/logs/%.rc: $(COV_BUILD)/top/tb
	@mkdir -p $(COV_BUILD)/data
	@rm -f $(COV_BUILD)/data/$*.dat
	@IDL_COV_FILE=$(abspath $(COV_BUILD))/data/$*.dat \
	  dv/run_top_tests.sh run $(COV_BUILD) top $* $(COV_TOP_CPU) $(TOP_TEST_TIMEOUT)
	@echo "coverage run $* exit $$(cat $@), $$(cat $(COV_BUILD)/logs/$*.cpu) s of CPU"

# The report merges the counts that the runs left, and the summary fails on a run that did not pass or left
# none. coverage-report gives it again from the results of earlier runs, without running anything.
define cov_report
	@rm -f $(COV_BUILD)/merged.dat $(COV_BUILD)/merged.info $(COV_BUILD)/summary.txt
	@for name in $(COV_TOP_TESTS); do \
	  dv/run_top_tests.sh verdict $(COV_BUILD) $$name $(TOP_KNOWN) >$(COV_BUILD)/logs/$$name.verdict; \
	done
	@counts=$$(ls $(COV_TOP_TESTS:%=$(COV_BUILD)/data/%.dat) $(COV_UNITS:%=$(COV_BUILD)/unit/%/*/coverage.dat) \
	  2>/dev/null); [ -n "$$counts" ] || { echo "coverage: no counts from any run"; exit 1; }; \
	  $(COV_TOOL) --write $(COV_BUILD)/merged.dat $$counts && \
	  $(COV_TOOL) --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	@python3 dv/coverage/summary.py --design $(TOP_RTL_F) --exclude $(COV_EXCLUDE) --min-line $(COV_MIN_LINE) \
	  --min-branch $(COV_MIN_BRANCH) --build "$(COV_TOP_PARAMS)" --all-units "$(COV_ALL_UNITS)" \
  --all-tests "$(TOP_TESTS_four)" \
	  --run-data $(COV_BUILD)/data \
	  $(foreach name,$(COV_TOP_TESTS),--verdict $(name)=$(COV_BUILD)/logs/$(name).verdict) \
	  $(foreach unit,$(COV_UNITS),--unit $(unit)=$(COV_BUILD)/unit/$(unit).rc) \
	  $(foreach name,$(COV_TOP_TESTS),--run $(name)=$(COV_BUILD)/logs/$(name).rc) \
	  $(COV_BUILD)/merged.dat $(COV_BUILD)/merged.info >$(COV_BUILD)/summary.txt; \
	  status=$$?; cat $(COV_BUILD)/summary.txt; exit $$status
endef

coverage: $(COV_TOP_RESULTS) $(COV_UNIT_RESULTS)
	$(cov_report)

coverage-report: | coverage-tools
	$(cov_report)
