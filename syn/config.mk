# Layout settings for the ASAP7 flow

# The make call names the top and its netlist
export PLATFORM = asap7
export DESIGN_NAME ?= vol_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(SYN_DIR)platform.mk
export PLATFORM_DIR

export SDC_FILE = $(abspath $(SYN_DIR)layout.sdc)

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers, which have no GDS of their own
export ADDITIONAL_LEFS
export ADDITIONAL_LIBS
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement, with the settings of single units below
PARTITION_DESIGNS := vol_trellis vol_trellis_search vol_trellis_array
ifeq ($(filter $(DESIGN_NAME),$(PARTITION_DESIGNS)),)
  export CORE_UTILIZATION ?= 40
  export CORE_ASPECT_RATIO ?= 1
  export CORE_MARGIN = 2
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 2 2

# Settings of single units. The macro columns of layout_macros.tcl keep each
# macro's pin edge facing the cells, and the core must be high enough for them.
# The ports of vol_dma stay off the left edge, behind its column, because their
# nets would come down over the macros into the strip in front of the pins.
ifeq ($(DESIGN_NAME),vol_dma)
  export CORE_UTILIZATION = 35
  export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR)layout_macros.tcl)
  export PLACE_PINS_ARGS = -exclude left:*
endif
ifeq ($(DESIGN_NAME),vol_chol)
  export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR)layout_macros.tcl)
endif

# The lane ports of vol_sweep need a longer die edge than 40% gives
ifeq ($(DESIGN_NAME),vol_sweep)
  export CORE_UTILIZATION = 30
endif

# Partitioned layout of vol_trellis. The top routes in the channels between
# the blocks. The array block routes up to M6 and the search block, whose macro
# columns leave few vertical tracks, up to M7. The grid of the top takes the
# supply pins of each block on the layer above its top layer. Every
# origin and size is a multiple of 5.76 um, the pitch of the supply straps and a
# multiple of every track pitch up to M7, so that the pins of layout_pins.tcl
# meet the pins that face them and miss the straps of either grid.
ifneq ($(filter $(DESIGN_NAME),$(PARTITION_DESIGNS)),)
  PARTITION_BLOCK_HEIGHT := 604.80
  PARTITION_HEIGHT := $(PARTITION_BLOCK_HEIGHT)
  PARTITION_MARGIN := 17.28
  PARTITION_GAP := 11.52
  PARTITION_SEARCH_WIDTH := 288.00
  PARTITION_ARRAY_WIDTH := 207.36
  ifeq ($(DESIGN_NAME),vol_trellis_search)
    PARTITION_WIDTH := $(PARTITION_SEARCH_WIDTH)
    export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR)layout_macros.tcl)
    export MAX_ROUTING_LAYER = M7
    export PLACE_DENSITY = 0.50
    # Keep the cells 5 um from the pin edges of the macros, where the router
    # left its violations with the shared halo of 2 um
    export MACRO_PLACE_HALO = 5 2
    export MACRO_ROWS_HALO_X = 5
    export MACRO_ROWS_HALO_Y = 2
    # Hand what global routing leaves over at the macro edges to the router,
    # whose violations are the figure that counts
    export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion
  endif
  ifeq ($(DESIGN_NAME),vol_trellis_array)
    PARTITION_WIDTH := $(PARTITION_ARRAY_WIDTH)
    export MAX_ROUTING_LAYER = M6
  endif
  ifeq ($(DESIGN_NAME),vol_trellis)
    PARTITION_WIDTH := $(shell echo "2 * $(PARTITION_MARGIN) + $(PARTITION_GAP) + $(PARTITION_SEARCH_WIDTH) + $(PARTITION_ARRAY_WIDTH)" | bc)
    PARTITION_HEIGHT := $(shell echo "2 * $(PARTITION_MARGIN) + $(PARTITION_BLOCK_HEIGHT)" | bc)
    PARTITION_BLOCKS := vol_trellis_search vol_trellis_array
    PARTITION_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/$(block)/base
    export ADDITIONAL_LEFS += $(foreach block,$(PARTITION_BLOCKS),$(PARTITION_RESULTS)/$(block).lef)
    export ADDITIONAL_GDS += $(foreach block,$(PARTITION_BLOCKS),$(PARTITION_RESULTS)/6_final.gds)
    PARTITION_WC_LIBS = $(foreach block,$(PARTITION_BLOCKS),$(PARTITION_RESULTS)/$(block)_WC.lib)
    PARTITION_BC_LIBS = $(foreach block,$(PARTITION_BLOCKS),$(PARTITION_RESULTS)/$(block)_BC.lib)
    export ADDITIONAL_LIBS += $(PARTITION_WC_LIBS)
    export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out $(PARTITION_WC_LIBS),$(ADDITIONAL_LIBS)) $(PARTITION_BC_LIBS)
    export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR)layout_blocks.tcl)
    export MAX_ROUTING_LAYER = M7
    export MACRO_PLACE_HALO = 2.88 2.88
    export MACRO_ROWS_HALO_X = 2.88
    export MACRO_ROWS_HALO_Y = 2.88
    export POST_PDN_TCL = $(abspath $(SYN_DIR)layout_grid_check.tcl)
    # The IR-drop analysis of the final report refuses the straps on M8, which
    # has no resistance in the platform, so the top skips it. The grid check
    # after the grid step still checks that every block and cell is joined.
    export PWR_NETS_VOLTAGES =
    export GND_NETS_VOLTAGES =
  endif
  export DIE_AREA = 0 0 $(PARTITION_WIDTH) $(PARTITION_HEIGHT)
  export CORE_AREA = 2.16 2.16 $(shell echo "$(PARTITION_WIDTH) - 2.16" | bc) $(shell echo "$(PARTITION_HEIGHT) - 2.16" | bc)
  export FOOTPRINT_TCL = $(abspath $(SYN_DIR)layout_pins.tcl)
  export PDN_TCL = $(abspath $(SYN_DIR)layout_grid.tcl)
  export PARTITION_MARGIN PARTITION_GAP PARTITION_BLOCK_HEIGHT
endif

# Time the reset pins from the clock tree on, once placement has buffered the reset net
export PRE_CTS_TCL = $(abspath $(SYN_DIR)layout_reset.tcl)

# Write the setup slack of the slow corner and the hold slack of the fast corner
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)layout_corners.tcl)
