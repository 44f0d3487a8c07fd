# tool commands, included by the top Makefile
# The rest of the build names only these variables, so a change of tools stays in this folder.

# simulator: SystemVerilog testbenches, compile and run in one step, exit 1 on $error or a failed assertion
SV_SIM ?= poppy sim
SV_SIM_SEED = --seed
SV_SIM_TOP = --top

# simulator: C++ harness build, Verilator-compatible options
CXX_SIM ?= poppy verilate
