# ASAP7 settings for synthesis at the slow corner

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR ?= $(PLATFORM_DIR)/lib/NLDM

# Slow corner, RVT standard cells
WC_LIB_FILES = $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
               $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# RAM macros of the queues and the envelope banks
ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib \
                  $(LIB_DIR)/fakeram7_256x256.lib
ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef

TECH_LEF = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SC_LEF = $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SET_RC_TCL = $(PLATFORM_DIR)/setRC.tcl

DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

DESIGN_NAME = etq_top
SDC_FILE = syn/etq.sdc

# The RAM wrappers instantiate the macros under this define
VERILOG_DEFINES = -DETQ_MACROS
