# coverage: line and branch coverage of the RTL, measured with Verilator on the reduced top-level
# harness and the unit testbenches that build under it, merged and summed per RTL file

COV_BUILD := $(BUILD)/cov
COV_VERILATOR ?= verilator
COV_TOOL ?= verilator_coverage
COV_JOBS ?= 2
COV_FLAGS := --coverage-line --coverage-user
COV_EXCLUDE := dv/coverage/exclude.txt
COV_MIN_LINE ?= 90
COV_MIN_BRANCH ?= 90

# reduced top-level build, with a bound module that writes the counts when the harness ends the model
# Modules are kept as classes of their own (-fno-inline), because with every slice inlined the counters
# made hundreds of C++ files of up to 8 MB each, too large to compile in useful time.
COV_TOP_FLAGS := --cc --exe --build -j $(COV_JOBS) --top-module idl_top -O2 -fno-inline --x-assign unique --x-initial unique \
  --assert $(COV_FLAGS)
COV_TOP_SV := dv/coverage/idl_cov_dump.sv
COV_TOP_CXX := $(abspath dv/coverage/cov_dump.cpp)

$(COV_BUILD)/top/tb: $(TOP_DEPS) $(COV_TOP_SV) $(COV_TOP_CXX)
	@mkdir -p $(COV_BUILD)/top
	$(COV_VERILATOR) $(COV_TOP_FLAGS) -f $(TOP_RTL_F) $(addprefix -f ,$(TOP_CHK_F)) $(TOP_TB_SV) $(COV_TOP_SV) \
	  $(TOP_PARAMS_small) -Mdir $(COV_BUILD)/top -o tb $(TOP_CXX) $(COV_TOP_CXX) \
	  -CFLAGS "-O2 -I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath rtl/include) $(TOP_DEFS_small)"

# unit testbenches, each run by its own recipe; one that does not build or pass under Verilator fails the target
COV_UNITS ?= atomic bucket_map data_array ingress mem_port mshr ram reconfig regs rsv_store slice tag_pipe wbb

# Reduced top-level tests that pass, from every unit's area, chosen for about 4,200 CPU seconds in all by
# the times of the ordinary build; coverage counting adds to that. Each stops after COV_TOP_CPU seconds.
COV_TOP_TESTS ?= hitclass power_down_up random_reserve busy_line_writes fw_move move_rejected dr1 \
  ecc_reserve_move drain_hot_line_reads ecc_lock_victim_address walk_bucket_mask walk_refused_busy dr2 \
  dr5_walk_fence random atomics dr3 smoke registers_reconfig
COV_TOP_CPU ?= 1800

COV_TOP_RESULTS := $(patsubst %,$(COV_BUILD)/logs/%.rc,$(COV_TOP_TESTS))
COV_UNIT_RUNS := $(addprefix coverage-unit-,$(COV_UNITS))

.PHONY: coverage coverage-tools $(COV_UNIT_RUNS) $(COV_TOP_RESULTS)

coverage-tools:
	@for tool in $(COV_VERILATOR) $(COV_TOOL) python3; do \
	  command -v $$tool >/dev/null || { echo "coverage: $$tool not found"; exit 1; }; \
	done

$(COV_BUILD)/top/tb: | coverage-tools

# the simulator command of each unit recipe is replaced by the Verilator build and run
$(COV_UNIT_RUNS): coverage-unit-%: coverage-tools
	rm -f $(COV_BUILD)/unit/$*/*/coverage.dat
	$(MAKE) --no-print-directory unit-$* SV_SIM="dv/coverage/unit_sim.sh $(COV_BUILD)/unit/$*" \
	  SV_SIM_TOP=--top SV_SIM_SEED=--seed SV_SIM_RANDOM_INIT=--random-init

# a test that fails still leaves its counts, one stopped by its CPU limit leaves none
$(COV_TOP_RESULTS): $(COV_BUILD)/logs/%.rc: $(COV_BUILD)/top/tb
	@mkdir -p $(COV_BUILD)/data
	@rm -f $(COV_BUILD)/data/$*.dat
	@IDL_COV_FILE=$(abspath $(COV_BUILD))/data/$*.dat \
	  dv/run_top_tests.sh run $(COV_BUILD) top $* $(COV_TOP_CPU) $(TOP_TEST_TIMEOUT)
	@echo "coverage run $* exit $$(cat $@), $$(cat $(COV_BUILD)/logs/$*.cpu) s of CPU"

coverage: $(COV_TOP_RESULTS) $(COV_UNIT_RUNS)
	@set -e; missing=; \
	for name in $(COV_TOP_TESTS); do [ -s $(COV_BUILD)/data/$$name.dat ] || missing="$$missing $$name"; done; \
	for unit in $(COV_UNITS); do ls $(COV_BUILD)/unit/$$unit/*/coverage.dat >/dev/null 2>&1 || missing="$$missing $$unit"; done; \
	[ -z "$$missing" ] || { echo "coverage: no counts from$$missing"; exit 1; }
	$(COV_TOOL) --write $(COV_BUILD)/merged.dat $(COV_TOP_TESTS:%=$(COV_BUILD)/data/%.dat) \
	  $(foreach unit,$(COV_UNITS),$(wildcard $(COV_BUILD)/unit/$(unit)/*/coverage.dat))
	$(COV_TOOL) --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	@python3 dv/coverage/summary.py --design $(TOP_RTL_F) --exclude $(COV_EXCLUDE) --min-line $(COV_MIN_LINE) \
	  --min-branch $(COV_MIN_BRANCH) $(COV_BUILD)/merged.dat $(COV_BUILD)/merged.info >$(COV_BUILD)/summary.txt; \
	  status=$$?; cat $(COV_BUILD)/summary.txt; exit $$status
