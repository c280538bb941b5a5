# Ashtabula-TL layout on ASAP7, one unit at a time
#
# The layout targets give DESIGN_NAME and DESIGN_NICKNAME (the unit's module),
# PNR_BUILD (the build) and SYNTH_NETLIST_FILES (the unit's netlist) on the
# command line.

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
# A setting X takes X_<unit>_<build> where the layout of that build has one,
# then X_<unit>, and the default below otherwise. PNR_BUILD names the build.
unit_setting = $(if $(filter undefined,$(origin $(1)_$(DESIGN_NAME)_$(PNR_BUILD))),$(if $(filter undefined,$(origin $(1)_$(DESIGN_NAME))),$(2),$($(1)_$(DESIGN_NAME))),$($(1)_$(DESIGN_NAME)_$(PNR_BUILD)))

# Units with many macros get a sparser core and a lower density, which leaves
# the rows room for hold buffers and the router room around the macros.
CORE_UTILIZATION_atl_ort = 30
CORE_UTILIZATION_atl_ingress = 30
CORE_UTILIZATION_atl_rob = 35
PLACE_DENSITY_atl_ingress = 0.50
PLACE_DENSITY_atl_ort = 0.50
PLACE_DENSITY_atl_rob = 0.50

# The link interface has over 6,500 ports. Its pins also go on M6 and M7,
# because on M4 and M5 alone they would size the die, and the wider clock
# tree would need far more hold buffers at the ports.
CORE_UTILIZATION_atl_link = 30
IO_PLACER_H_atl_link = M4 M6
IO_PLACER_V_atl_link = M5 M7

# Floorplan
#
# Cells fill the default core to 40%, which leaves the rows room for hold
# buffers. Every macro has its 209 or so pins on M4 along one side. The halo
# keeps 10 um in front of them free of cells and rows, so free of rails and
# of the vias from the rails up to the M5 straps, for the wires out of the
# pins, and the hook snaps each macro to the track grid (see macro_grid.tcl).
export CORE_UTILIZATION = $(call unit_setting,CORE_UTILIZATION,40)
export CORE_ASPECT_RATIO = $(call unit_setting,CORE_ASPECT_RATIO,1)
export CORE_MARGIN = $(call unit_setting,CORE_MARGIN,2)
export IO_PLACER_H = $(call unit_setting,IO_PLACER_H,M4)
export IO_PLACER_V = $(call unit_setting,IO_PLACER_V,M5)
export MACRO_PLACE_HALO = $(call unit_setting,MACRO_PLACE_HALO,10 4)
export MACRO_ROWS_HALO_X = $(call unit_setting,MACRO_ROWS_HALO_X,10)
export POST_MACRO_PLACE_TCL = $(PNR_DIR)macro_grid.tcl

# The clock pin is placed at the middle of the top edge. The pin placer can
# put it near a corner, and the deeper tree from there widens the port
# clock's latency spread.
export IO_CONSTRAINTS = $(call unit_setting,IO_CONSTRAINTS,$(PNR_DIR)clock_pin.tcl)

# Every pin column gets an M5 fence before routing (see macro_pins.tcl),
# because the router leaves violations at the pin columns of mirrored macros
# and between the vias of neighbouring pins. A unit can take
# MACRO_PIN_FENCE_<unit> = mirrored to fence the mirrored ones only.
export PRE_GLOBAL_ROUTE_TCL = $(PNR_DIR)macro_pins.tcl
export MACRO_PIN_FENCE = $(call unit_setting,MACRO_PIN_FENCE,all)

# Placement
export PLACE_DENSITY = $(call unit_setting,PLACE_DENSITY,0.60)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(call unit_setting,CELL_PAD_IN_SITES_GLOBAL_PLACEMENT,1)
export GLOBAL_PLACEMENT_ARGS = $(call unit_setting,GLOBAL_PLACEMENT_ARGS,-routability_target_rc_metric 0.7 -routability_max_inflation_ratio 5)

# Clock tree and sign-off
#
# Routing after repair takes a few picoseconds of hold back from these units,
# so hold repair aims 20 ps past zero. The completer's cpl_data outputs take
# the most padding, and routing also moves the port clock's latest arrival on
# after repair, so it gets 60 ps.
HOLD_SLACK_MARGIN_atl_ort = 20
HOLD_SLACK_MARGIN_atl_link = 20
HOLD_SLACK_MARGIN_atl_rob = 20
HOLD_SLACK_MARGIN_atl_completer = 60
HOLD_SLACK_MARGIN_atl_health = 20
HOLD_SLACK_MARGIN_atl_ingress = 20
export HOLD_SLACK_MARGIN = $(call unit_setting,HOLD_SLACK_MARGIN,0)

# Routing leaves a path straight through the completer (to inb.ready) and
# the link interface (to cpl_data.ready) a few picoseconds short of setup
# unless repair aims 20 ps past zero.
SETUP_SLACK_MARGIN_atl_completer = 20
SETUP_SLACK_MARGIN_atl_link = 20
export SETUP_SLACK_MARGIN = $(call unit_setting,SETUP_SLACK_MARGIN,0)
export POST_CTS_TCL = $(PNR_DIR)hold.tcl

# Hold repair after the clock tree may add buffers up to this share of the
# cells. The ingress is small beside its 2,800 ports, so it may add as many
# buffers as it has cells.
HOLD_BUFFER_PERCENT_atl_ingress = 100
export HOLD_BUFFER_PERCENT = $(call unit_setting,HOLD_BUFFER_PERCENT,60)
export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
