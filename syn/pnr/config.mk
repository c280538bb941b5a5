# Ashtabula-TL layout on ASAP7, one unit at a time
#
# The layout targets give DESIGN_NAME (the unit's module), DESIGN_NICKNAME
# (the build) and SYNTH_NETLIST_FILES (the unit's netlist) on the command line.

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

# Per-unit settings
#
# A setting X takes X_<unit> where the unit has one and the default below
# otherwise.
unit_setting = $(if $(filter undefined,$(origin $(1)_$(DESIGN_NAME))),$(2),$($(1)_$(DESIGN_NAME)))

# Floorplan
#
# Cells fill the default core to 40%, which leaves the rows room for hold
# buffers. Units with many macros get a sparser core, because the macros
# block M1 to M4 and the cells between them need the channels. The halo keeps
# a channel of cells and wires in front of the macro pins.
export CORE_UTILIZATION = $(call unit_setting,CORE_UTILIZATION,40)
export CORE_ASPECT_RATIO = $(call unit_setting,CORE_ASPECT_RATIO,1)
export CORE_MARGIN = $(call unit_setting,CORE_MARGIN,2)
export MACRO_PLACE_HALO = $(call unit_setting,MACRO_PLACE_HALO,4 4)

# Placement
export PLACE_DENSITY = $(call unit_setting,PLACE_DENSITY,0.60)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(call unit_setting,CELL_PAD_IN_SITES_GLOBAL_PLACEMENT,1)

export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
