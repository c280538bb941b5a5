# ASAP7 libraries and macros for synthesis and layout (RVT cells)
#
# FLOW_HOME is the flow folder of OpenROAD-flow-scripts, which holds the
# platform.

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Standard cells at the slow corner
ASAP7_SS_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Macros that the RAM wrappers can pick
ATL_MACROS := \
  fakeregfile_128x64 \
  fakeregfile_64x64 \
  fakeregfile_32x46 \
  fakeram_512x8 \
  fakeram7_256x32 \
  fakeram_256x64 \
  fakeram7_2048x39
ATL_MACRO_LIBS := $(patsubst %,$(ASAP7_LIB_DIR)/%.lib,$(ATL_MACROS))
ATL_MACRO_LEFS := $(patsubst %,$(ASAP7_DIR)/lef/%.lef,$(ATL_MACROS))
