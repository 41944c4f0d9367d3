# Layout and equivalence commands for the make targets, one layout unit a call

PNR_CORES ?= 4

# Hand the platform settings of synth.mk to the scripts in the environment of their run only
PNR_SETTINGS = WC_LIB_FILES ADDITIONAL_LIBS TECH_LEF SC_LEF ADDITIONAL_LEFS DONT_USE_CELLS \
               VERILOG_DEFINES FLOW_HOME

PNR_ENV = env $(foreach name,$(PNR_SETTINGS),$(name)="$($(name))") PNR_CORES=$(PNR_CORES)

PNR_CMD = $(PNR_ENV) tools/pnr.sh
PNR_EQUIV_CMD = $(PNR_ENV) tools/pnr_equiv.sh
