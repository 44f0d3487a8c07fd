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

# synthesis lint of the whole design, in two passes; any warning that is not waived fails it.
# The first pass refuses latches, combinational loops, undriven and multiply driven nets, also in logic
# that no output reads (portable), with the clock gate wrapper as a black box. The second builds the
# wrapper, whose latch the first would refuse, and so sees the clock behind it.
#
# Waived in the first pass: SV-258 in the Q-channel controller. The box hides the wrapper's latch, so the
# lint takes the gate enable (the slice's powered, from the stopped flag) as reaching the slice clock
# at once and calls it a race with the registers of the same edge. The latch holds the enable while the
# clock is high, so a change at one edge gates the next edge and nothing races. The second pass, which
# builds the latch, must report no warning at all, so a real race anywhere still fails.
ELAB_TOOL ?= gatesyn
ELAB_WAIVED := '\[SV-258\] rtl/reconfig/idl_qch_ctrl\.sv:'
ELAB = mkdir -p $(BUILD) && set -o pipefail && \
  $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches --portable --blackbox idl_clock_gate -f $(2) 2>&1 \
    | tee $(BUILD)/elab_boxed.log && \
  $(ELAB_TOOL) lint --top $(1) --rules chip --portable -f $(2) 2>&1 | tee $(BUILD)/elab_built.log && \
  { ! grep '^Warning' $(BUILD)/elab_boxed.log | grep -v $(ELAB_WAIVED) && ! grep '^Warning' $(BUILD)/elab_built.log; } \
  || { echo "elab: the synthesis lint failed or gave a warning that is not waived"; exit 1; }

# simulator: start every flop of a module and its children from a random value of the given seed
SV_SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# synthesis of one block of the design with the settings of syn/synth.mk: folder, top, units kept
# inside it, units left as black boxes, and parameters of the top (NAME=VALUE, full size if none).
# The log goes to synth.log in the folder, the summary by unit to summary.txt.
SYNTH_TOOL ?= gatesyn
SYNTH_RUN = $(SYNTH_TOOL) tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(SYNTH_FILES) $(SYNTH_THREADS) \
  "$(3)" "$(4)" "$(SYNTH_CELL_LIBS)" "$(SYNTH_MACRO_LIBS)" "$(SYNTH_LEFS)" "$(5)" >$(1)/synth.log 2>&1 \
  || { tail -n 20 $(1)/synth.log; exit 1; }
SYNTH_REPORT = python3 tools/synth_report.py $(if $(4),--size="$(4)") $(1)/synth.log $(1)/summary.txt $(2) $(3)
