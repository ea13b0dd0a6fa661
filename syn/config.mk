# Layout settings, the small build whole or one unit of the large build

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME ?= vt_top
export DESIGN_NICKNAME ?= vt_small
export SDC_FILE ?= $(SYN_DIR)/vt_top.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros, each with one Liberty view for both corners
MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62

# Give the register block a die large enough for its 1,625 pins, which need more
# than the perimeter of a die at the common utilization
ifeq ($(DESIGN_NAME),vt_regs)
  export CORE_UTILIZATION = 25
endif

# Place the rate monitor's 12 register files by hand, in back-to-back pairs with
# each pin edge facing open rows. Each has some 200 pins at 0.144 um on one M4
# edge. The pins are put on M4 tracks and halfway between M5 tracks, so that the
# router reaches them by M4 wires, since vias that it dropped on pins under M5
# tracks left hundreds of violations against the macros' own blockages.
ifeq ($(DESIGN_NAME),vt_mon)
  export CORE_UTILIZATION = 30
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)/vt_mon_macros.tcl
endif

# Repair hold with 20 ps to spare. The extracted wires of the routed layout give
# less hold slack at the fast corner than the estimates that repair works from.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(SYN_DIR)/hold.tcl

# Keep the logic of timing repair as synthesis built it. Pin swapping rebuilds cones of
# logic and was seen to share one gate between two copies of a three-copy cell, which the
# copy check refuses.
export SKIP_PIN_SWAP = 1

# Time data pins alone until the reset tree is buffered
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/pre_place.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/pre_place.tcl

# Sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
