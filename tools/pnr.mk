# Layout: OpenROAD-flow-scripts from $(FLOW_HOME), run on laypnr

LAYPNR_EXE := $(shell command -v $(LAYPNR))
PNR_CONFIG := $(ROOT)/syn/pnr/config.mk

# Threads of one layout. Several layouts run side by side, and most steps
# use one thread anyway.
PNR_CORES ?= 4

# The virtual clock of the port delays follows the arrival of the clock tree.
# The flow's own switch for this had no effect under the stock scripts, so a
# hook after the floorplan sets it.
PNR_OPTIONS := POST_FLOORPLAN_TCL=$(ROOT)/tools/pnr_ports.tcl

# Folders of the flow inside a layout folder
pnr_results = $(1)/results/asap7/$(2)/base
pnr_reports = $(1)/reports/asap7/$(2)/base
pnr_logs = $(1)/logs/asap7/$(2)/base

# $(call pnr_unit,BUILD,UNIT,NETLIST,OUTDIR) lays out the netlist of one unit
# from scratch, copies the routed netlist to OUTDIR/UNIT.v and writes the
# sign-off figures to OUTDIR/summary.txt. A run that ends before its reports
# fails here, and the figures decide later, in the table of all units.
define pnr_unit
	@test -f "$(3)" || { echo "no netlist of $(2) at $(3)"; exit 1; }
	@test -n "$(LAYPNR_EXE)" || { echo "$(LAYPNR) is not on PATH"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no flow at '$(FLOW_HOME)': set FLOW_HOME"; exit 1; }
	rm -rf $(4); mkdir -p $(4)
	cd $(4) && $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(4) DESIGN_NAME=$(2) DESIGN_NICKNAME=$(2) PNR_BUILD=$(1) SYNTH_NETLIST_FILES=$(abspath $(3)) \
	  OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) $(PNR_OPTIONS) > $(4)/flow.log 2>&1 \
	  || { tail -30 $(4)/flow.log; echo "layout of $(2) ($(1)) ended early, log $(4)/flow.log"; exit 1; }
	cp $(call pnr_results,$(4),$(2))/6_final.v $(4)/$(2).v
	$(PYTHON) $(ROOT)/syn/pnr/pnr_report.py unit $(4) $(2) > $(4)/summary.txt || true
	@cat $(4)/summary.txt
endef
