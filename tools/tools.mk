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

# synthesis of one block of the full-size design with the settings of syn/synth.mk: folder, top,
# units kept inside it, units left as black boxes. The log goes to synth.log in the folder, the
# summary by unit to summary.txt.
SYNTH_TOOL ?= gatesyn
SYNTH_RUN = $(SYNTH_TOOL) tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(SYNTH_FILES) $(SYNTH_THREADS) \
  "$(3)" "$(4)" "$(SYNTH_CELL_LIBS)" "$(SYNTH_MACRO_LIBS)" "$(SYNTH_LEFS)" >$(1)/synth.log 2>&1 \
  || { tail -n 20 $(1)/synth.log; exit 1; }
SYNTH_REPORT = python3 tools/synth_report.py $(1)/synth.log $(1)/summary.txt $(2) $(3)
