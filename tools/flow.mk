# Tool commands for the make targets, with TOP set by the Makefile for each build

SIM_COCOTB := tools/sim_cocotb.sh
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches
LINT_VERILATOR = verilator --lint-only -Wall --top-module $(TOP)
LINT_SLANG = slang --top $(TOP) --quiet
