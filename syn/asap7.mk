# Synthesis settings for ASAP7 at the slow corner.

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

SYN_TOP := htm_top
SYN_SDC := syn/htm_top.sdc
SYN_PERIOD_PS := 2083

# Standard cells, RVT, slow corner
SYN_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros that the RAM wrappers of rtl/common/asap7 can place
SYN_MACROS := \
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_MACRO_LIBS := $(foreach macro,$(SYN_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYN_MACRO_LEFS := $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)

# Cells the platform keeps out of synthesis
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
