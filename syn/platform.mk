# ASAP7 libraries for synthesis and layout

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR ?= $(PLATFORM_DIR)/lib/NLDM

# Slow corner, RVT cells only
SLOW_CORNER_LIBS := \
	$(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

TECH_LEF ?= $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
CELL_LEFS := $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# Every macro shape that the RAM wrappers can choose. The macro libraries
# have a single corner in nanoseconds, so they are read after the cells.
RAM_MACROS := \
	fakeram7_64x256 \
	fakeram7_256x256 \
	fakeram7_128x64 \
	fakeram7_256x32 \
	fakeram7_2048x39 \
	fakeregfile_32x46 \
	fakeregfile_64x64 \
	fakeregfile_128x64
ADDITIONAL_LEFS += $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
ADDITIONAL_LIBS += $(foreach macro,$(RAM_MACROS),$(LIB_DIR)/$(macro).lib)

# Cells that the platform keeps out of every netlist
DONT_USE_CELLS ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
