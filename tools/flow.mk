# Tool commands for the make targets

SIM_COCOTB := tools/sim_cocotb.sh
ELAB_CMD = gatesyn lint --top etq_top --rules chip --no-latches
LINT_VERILATOR = verilator --lint-only -Wall --top-module etq_top
LINT_SLANG = slang --top etq_top --quiet
