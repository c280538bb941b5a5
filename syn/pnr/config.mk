# Ashtabula-TL layout on ASAP7, one config for both builds
#
# The pnr target gives DESIGN_NAME, DESIGN_NICKNAME and SYNTH_NETLIST_FILES
# (the synthesized netlist of the build) on the command line.

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export SDC_FILE = $(PNR_DIR)atl_layout.sdc

# RAM macros picked by the RAM wrappers
ATL_LAYOUT_MACROS = \
  fakeregfile_128x64 \
  fakeregfile_64x64 \
  fakeregfile_32x46 \
  fakeram_512x8
export ADDITIONAL_LEFS = $(foreach macro,$(ATL_LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ATL_LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no GDS of their own
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
#
# A sparse core leaves the rows room for hold buffers. The macros block M1 to
# M4 and have their pins on one side, so the halo keeps a channel of cells
# and wires in front of those pins. The macros line the core edges, so the
# margin leaves the wide port buses a ring outside them to spread along
# before they cross the macro band.
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 10
export MACRO_PLACE_HALO ?= 4 4

# Placement
#
# A wide select crowds its wires into an area about 40 um square, and a lower
# density alone did not clear the overflow there. Global placement swells the
# cells of crowded areas until the busiest 1% of the routing grid is at 70%
# of its capacity.
export PLACE_DENSITY ?= 0.55
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
export GLOBAL_PLACEMENT_ARGS ?= -routability_target_rc_metric 0.7 -routability_max_inflation_ratio 5

export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
