# Gate-level simulation of a build's netlist, with the build as $* of the make target

GATESIM_NETLIST = $(BUILD_DIR)/synth/$*/netlist.v

# Standard cell models where the platform keeps them, and the empty physical cells
GATESIM_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GATESIM_CELLS = $(sort $(wildcard $(GATESIM_CELL_DIR)/*RVT*.v)) $(GATESIM_CELL_DIR)/empty.v

# Zero-delay cells, four-state from X: no timing paths, checks or SDF
GATESIM_SIM_ARGS = -nospecify

# Synthesis of the build, as make synth-<build> runs it
GATESIM_SYNTH_CMD = $(SYNTH_CMD) $* rtl/etq_$*.f $(BUILD_DIR)/synth/$*
