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
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN = 2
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

# Time the reset pins from the clock tree on, once placement has buffered the reset net
export PRE_CTS_TCL = $(abspath $(SYN_DIR)layout_reset.tcl)

# Write the setup slack of the slow corner and the hold slack of the fast corner
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)layout_corners.tcl)
