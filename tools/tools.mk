# tool commands, included by the top Makefile
# The rest of the build names only these variables, so a change of tools stays in this folder.

# simulator: SystemVerilog testbenches, compile and run in one step, exit 1 on $error or a failed assertion
SV_SIM ?= poppy sim
SV_SIM_SEED = --seed
SV_SIM_TOP = --top

# simulator: the same command line, compiled and elaborated but not run
SV_SIM_BUILD_ONLY ?= poppy sim --lint-only

# simulator: C++ harness build, Verilator-compatible options
CXX_SIM ?= poppy verilate

# synthesis lint of the whole design: refuses latches, combinational loops, undriven and multiply driven
# nets, also in logic that no output reads (portable); the clock gate wrapper stays a black box
ELAB_TOOL ?= gatesyn
ELAB = $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches --portable --blackbox idl_clock_gate -f $(2)

# simulator: start every flop of a module and its children from a random value of the given seed
SV_SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)
