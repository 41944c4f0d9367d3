# Gate-level simulation of the small build's netlist

GATESIM_NETLIST = $(BUILD_DIR)/synth/small/netlist.v

# Standard cell models where the platform keeps them, and the empty physical cells
GATESIM_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GATESIM_CELLS = $(sort $(wildcard $(GATESIM_CELL_DIR)/*RVT*.v)) $(GATESIM_CELL_DIR)/empty.v

# Zero-delay cells, four-state from X: no timing paths, checks or SDF
GATESIM_SIM_ARGS = -nospecify

# Synthesis of the small build, as make synth-small runs it
GATESIM_SYNTH_CMD = $(SYNTH_CMD) small rtl/etq_small.f $(BUILD_DIR)/synth/small
