# asap7 libraries and memory macros, shared by synthesis and layout
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# slow corner, rvt; the first file sets the units
FLO_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz)

# technology and cell views, for timing models of the units
FLO_TECH_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# macros that the ram wrappers can instantiate
FLO_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64
FLO_MACRO_LEFS = $(foreach macro,$(FLO_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
FLO_MACRO_LIBS = $(foreach macro,$(FLO_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# the platform's own list, so that synthesis and layout use the same cells
FLO_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
