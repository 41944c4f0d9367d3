# Synthesis commands for the make targets

include syn/platform.mk

SYNTH_THREADS ?= $(shell nproc)

# Hand the settings to the synthesis script in the environment of its run only, with the
# top module of the build
SYNTH_SETTINGS = WC_LIB_FILES SC_LEF TECH_LEF ADDITIONAL_LIBS ADDITIONAL_LEFS SET_RC_TCL \
                 DONT_USE_CELLS SDC_FILE VERILOG_DEFINES SYNTH_THREADS

SYNTH_CMD = env $(foreach name,$(SYNTH_SETTINGS),$(name)="$($(name))") DESIGN_NAME="$(TOP)" tools/synth.sh
