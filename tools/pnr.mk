# Layout: OpenROAD-flow-scripts from $(FLOW_HOME), run on laypnr

LAYPNR_EXE := $(shell command -v $(LAYPNR))
PNR_CORES ?= $(shell nproc)
PNR_CONFIG := $(ROOT)/syn/pnr/config.mk

# The virtual clock of the port delays follows the arrival of the clock tree.
# The flow's own switch for this had no effect under the stock scripts, so a
# hook after the floorplan sets it.
PNR_OPTIONS := POST_FLOORPLAN_TCL=$(ROOT)/tools/pnr_ports.tcl

# Folders of the flow inside a build's layout folder
pnr_results = $(1)/results/asap7/$(2)/base
pnr_reports = $(1)/reports/asap7/$(2)/base
pnr_logs = $(1)/logs/asap7/$(2)/base

# $(call pnr,BUILD,TOP,NETLIST,OUTDIR) lays out the synthesized NETLIST of
# BUILD from scratch, copies the routed netlist to OUTDIR/TOP.v and checks the
# sign-off figures
define pnr
	@test -f "$(3)" || { echo "no synthesized netlist at $(3)"; exit 1; }
	@test -n "$(LAYPNR_EXE)" || { echo "$(LAYPNR) is not on PATH"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no flow at '$(FLOW_HOME)': set FLOW_HOME"; exit 1; }
	rm -rf $(4); mkdir -p $(4)
	cd $(4) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(4) DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(3)) \
	  OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) $(PNR_OPTIONS) > $(4)/flow.log 2>&1 \
	  || { tail -30 $(4)/flow.log; exit 1; }
	cp $(call pnr_results,$(4),$(1))/6_final.v $(4)/$(2).v
	$(PYTHON) $(ROOT)/syn/pnr/pnr_report.py $(call pnr_reports,$(4),$(1)) $(call pnr_logs,$(4),$(1)) \
	  | tee $(4)/summary.txt; test $${PIPESTATUS[0]} -eq 0
endef
