# Netlist sign-off: eqcheck against the RTL, and the netlist on Poppy

EQCHECK_BUDGET_S ?= 3600
EQCHECK_THREADS ?= $(JOBS)
EQCHECK_MODE ?= reset
EQCHECK_REGISTERS ?= free
EQCHECK_RESET_CYCLES ?= 4

# $(call equivalence,BUILD,TOP,NETLIST) proves NETLIST equal to the reference
# and stages that tools/synth.tcl wrote for BUILD. eqcheck refuses inputs in
# its own folder and paths through links, so the job runs in the real folder
# with its inputs one level down. Only exit 0 passes.
#
# Both designs are held in reset (rst_n low) for EQCHECK_RESET_CYCLES ticks
# before they are compared, so a pass covers the states reachable from reset
# and says nothing of other power-up states.
define equivalence
	@test -f "$(3)" || { echo "no netlist '$(3)': run make synth or set NETLIST_$(1)"; exit 1; }
	@test -f $(BUILD)/synth/$(1)/ref.v -a -d $(BUILD)/synth/$(1)/stages || \
	  { echo "no reference or stages in $(BUILD)/synth/$(1): run make synth_$(1)"; exit 1; }
	@rm -rf $(BUILD)/eqcheck/$(1); mkdir -p $(BUILD)/eqcheck/$(1)/in
	cp "$(3)" $(BUILD)/eqcheck/$(1)/in/net.v
	cp $(BUILD)/synth/$(1)/ref.v $(BUILD)/synth/$(1)/ref.v.boxes $(BUILD)/eqcheck/$(1)/in/
	cp -r $(BUILD)/synth/$(1)/stages $(BUILD)/eqcheck/$(1)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(2)'"; \
	  echo "verilog_design2_top: '$(2)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(ASAP7_SS_LIBS) $(ATL_MACRO_LIBS),'$(lib)'))]"; \
	  echo "mode: $(EQCHECK_MODE)"; \
	  echo "registers: $(EQCHECK_REGISTERS)"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: $(EQCHECK_RESET_CYCLES)"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQCHECK_THREADS)"; \
	  echo "budget_wall_s: $(EQCHECK_BUDGET_S)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	} > $(BUILD)/eqcheck/$(1)/job.yaml
	cd $$(realpath $(BUILD)/eqcheck/$(1)) && \
	  { /usr/bin/time -f 'wall %e s, peak %M kB' $(EQCHECK) --config job.yaml > run.out 2>&1; status=$$?; \
	    tail -15 run.out; echo "eqcheck exit $$status"; exit $$status; }
endef

comma := ,

# Cell models at the typical corner, functional only, and our own macro models
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v

# $(call netlist_sim,NAME,TOP,NETLIST) runs the netlist tests on Poppy from its
# four-state start
define netlist_sim
	@test -f "$(3)" || { echo "no netlist '$(3)'"; exit 1; }
	@test -n "$(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)" || \
	  { echo "no ASAP7 cell models at '$(ASAP7_DIR)': set FLOW_HOME"; exit 1; }
	$(call cocotb_poppy,$(1),$(2),dv/gls/macros.f,test_gls,dv/gls dv/tb dv/model,-nospecify $(ASAP7_CELL_MODELS) $(3))
endef
