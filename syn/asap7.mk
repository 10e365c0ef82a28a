# ASAP7 libraries of the reference flow, read from the flow's platform folder

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Slow corner, RVT only
ASAP7_WC_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# The two fakeram shapes that the RAM wrapper uses
ASAP7_MACROS := fakeram7_256x256 fakeram7_64x256
ASAP7_MACRO_LIBS := $(foreach m,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
ASAP7_MACRO_LEFS := $(foreach m,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(m).lef)

# Synthesis reads the macros last, because the first library sets the units
SYN_LIBS := $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)
