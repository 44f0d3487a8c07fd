# top-level harness: one binary per build configuration, every named test run by name

TOP_BUILD := $(BUILD)/top
TOP_CONFIGS := small four full
TOP_PARAMS_small := -GNUM_SLICES=16 -GSETS=64
TOP_PARAMS_four := -GNUM_SLICES=4 -GSETS=64
TOP_PARAMS_full := -GNUM_SLICES=16 -GSETS=1024
TOP_DEFS_small := -DIDL_TB_SLICES=16 -DIDL_TB_SETS=64
TOP_DEFS_four := -DIDL_TB_SLICES=4 -DIDL_TB_SETS=64
TOP_DEFS_full := -DIDL_TB_SLICES=16 -DIDL_TB_SETS=1024

TOP_RTL_F ?= rtl/idl_top.f
TOP_CHK_F ?= $(wildcard rtl/idl_top_chk.f)
TOP_TB_SV := dv/tb/idl_tb_ecc_inject.sv
# The harness takes about 0.1% of a test's time, so its C++ is compiled at -O1, which takes 40% less
# compile time than -O2 and leaves the simulation time as it was.
TOP_CXX_OPT ?= -O1
TOP_CXX := $(abspath $(wildcard dv/tb/*.cpp dv/model/*.cpp))
TOP_DEPS := $(wildcard dv/tb/*.cpp dv/tb/*.h dv/tb/*.sv dv/model/*.cpp dv/model/*.h rtl/*.f rtl/*.sv rtl/*/*.sv)
# The C++ compile takes every core: the full-size build leads the longest chain of a CI run.
TOP_BUILD_JOBS ?= $(shell nproc)
TOP_SIM_FLAGS := --cc --exe --build -j $(TOP_BUILD_JOBS) --top-module idl_top -O2 --x-assign unique --x-initial unique --assert
TOP_KNOWN := dv/known_failures.txt

.PHONY: top-build top-tests $(addprefix top-build-,$(TOP_CONFIGS)) $(addprefix top-tests-,$(TOP_CONFIGS))

top-build: $(foreach c,$(TOP_CONFIGS),$(TOP_BUILD)/$(c)/tb)

$(addprefix top-build-,$(TOP_CONFIGS)): top-build-%: $(TOP_BUILD)/%/tb
	@true

$(TOP_BUILD)/%/tb: $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)/$*
	$(CXX_SIM) $(TOP_SIM_FLAGS) -f $(TOP_RTL_F) $(addprefix -f ,$(TOP_CHK_F)) $(TOP_TB_SV) $(TOP_PARAMS_$*) \
	  -Mdir $(TOP_BUILD)/$* -o tb $(TOP_CXX) \
	  -CFLAGS "$(TOP_CXX_OPT) -I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath rtl/include) $(TOP_DEFS_$*)"

# Every test is a target of its own, so that the tests share the make job slots with the rest of a
# run (make -jN) and no more than N processes compete for the cores. A test that missed only figures listed
# for it in the known failures is reported, but does not fail the target (dv/run_top_tests.sh). A test is stopped after a number of
# CPU seconds, and a wall-clock limit far beyond that stops only a test that no longer runs. The full-size
# limit is above the throughput test's 100,000 cycles. The reduced tests that pass did so under a limit
# of 1,800 s of wall-clock time, which bounds their CPU time, so a known failure that hangs stops there.
# CPU time grows with the load of the machine, since tests then share cores. In a CI run beside several
# synthesis and test runs (a load of about 16 on eight cores) power_down_atomic_in_mshr, which took about
# 730 s in the run that ordered the tests below, and deny_then_return were stopped at a budget of 900 s,
# and power_cycle_many went past 3,000 s. The budgets leave room for such a load.
TOP_TEST_CPU_full ?= 4800
TOP_TEST_CPU_small ?= 3600
TOP_TEST_CPU_four ?= 2400
TOP_TEST_TIMEOUT ?= 28800

# Tests with a budget of their own: the policy's rounds of short periods under traffic, and twelve power
# rounds with their returns.
TOP_TEST_CPU_policy_skew ?= 7200
TOP_TEST_CPU_power_cycle_many ?= 7200
top_cpu = $(or $(TOP_TEST_CPU_$(2)),$(TOP_TEST_CPU_$(1)))

# test names by the build they need, from their registrations (true: full size, false: 16 slices, any: any
# slice count); the report checks them against --list
TOP_REGISTERED := $(shell sed -n 's/^IDL_TEST(\([A-Za-z0-9_]*\), *[0-9]*, *\([a-z]*\)).*/\1:\2/p' dv/tb/tests*.cpp)
TOP_TAG_full := true
TOP_TAG_small := false
TOP_TAG_four := any
TOP_LIST_full := full
TOP_LIST_small := sixteen
TOP_LIST_four := any
$(foreach c,$(TOP_CONFIGS),$(eval TOP_TESTS_$(c) := $(patsubst %:$(TOP_TAG_$(c)),%,$(filter %:$(TOP_TAG_$(c)),$(TOP_REGISTERED)))))

# Longest first, so that none of them starts last: the named tests lead, in the order of their CPU time in
# the last full run, then the known failures, which may run to their CPU budget, then the rest. The full-size
# throughput test and the full build before it are the longest chain of a run.
TOP_FIRST_full ?= throughput reconfig_under_traffic
# The policy test no longer waits out a first remap period of the reset length, so the power rounds lead.
TOP_FIRST_small ?= power_cycle_many policy_skew
# in the order of their CPU time on the four-slice build, about 730 s down to 130 s
TOP_FIRST_four ?= power_down_atomic_in_mshr dr13_wbb_turns move_rejected rsv_disable_under_traffic reset_mid_power_up \
  deny_then_return hitclass_reserve_lru reset_mid_power_down dr8_move_races_power_down rsv_enable_under_traffic \
  hitclass_normal atomic_ecc_lock_walk fw_walk_races_power_down walk_whole_slice drain_double_error rsv_enable_classes \
  ecc_evict_log atomic_reserve power_down_up hitclass access_after_flip dr4_walker_wbb_reserve hold_busy_bucket_return
TOP_KNOWN_NAMES := $(shell awk '{ print $$1 }' $(TOP_KNOWN))
top_named = $(foreach t,$(TOP_FIRST_$(1)),$(filter $(t),$(TOP_TESTS_$(1))))
top_known = $(filter-out $(TOP_FIRST_$(1)),$(filter $(TOP_KNOWN_NAMES),$(TOP_TESTS_$(1))))
top_order = $(call top_named,$(1)) $(call top_known,$(1)) \
  $(filter-out $(TOP_FIRST_$(1)) $(TOP_KNOWN_NAMES),$(TOP_TESTS_$(1)))
$(foreach c,$(TOP_CONFIGS),$(eval TOP_RESULTS_$(c) := $(patsubst %,$(TOP_BUILD)/logs/%.rc,$(call top_order,$(c)))))

.PHONY: $(foreach c,$(TOP_CONFIGS),$(TOP_RESULTS_$(c)))

define top_results_rule
$$(TOP_RESULTS_$(1)): $$(TOP_BUILD)/logs/%.rc: $$(TOP_BUILD)/$(1)/tb
	@dv/run_top_tests.sh run $$(TOP_BUILD) $(1) $$* $$(call top_cpu,$(1),$$*) $$(TOP_TEST_TIMEOUT)

top-tests-$(1): $$(TOP_RESULTS_$(1))
endef
$(foreach c,$(TOP_CONFIGS),$(eval $(call top_results_rule,$(c))))

top-tests: $(addprefix top-tests-,$(TOP_CONFIGS))

$(addprefix top-tests-,$(TOP_CONFIGS)): top-tests-%: $(TOP_BUILD)/%/tb
	@dv/run_top_tests.sh report $(TOP_BUILD) $* $(TOP_LIST_$*) $(TOP_KNOWN) $(TOP_TESTS_$*)

# one test of the four-slice build by name, failing when the test does not pass, a missed figure included, as
# a mutant row's named test; the tail of a failing test's log is printed, because the mutant runner keeps
# only make's output
top-four-%: $(TOP_BUILD)/four/tb
	@dv/run_top_tests.sh run $(TOP_BUILD) four $* $(call top_cpu,four,$*) $(TOP_TEST_TIMEOUT)
	@[ "$$(dv/run_top_tests.sh verdict $(TOP_BUILD) $* $(TOP_KNOWN))" = pass ] || \
	  { tail -n 12 $(TOP_BUILD)/logs/$*.log; exit 1; }
