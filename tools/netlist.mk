# Netlist sign-off: eqcheck against the RTL unit by unit, and the netlist on Poppy

EQUIV_BUDGET_S ?= 3600
EQUIV_THREADS ?= 4
EQCHECK_MODE ?= reset
EQCHECK_REGISTERS ?= free
EQCHECK_RESET_CYCLES ?= 4

# $(call unit_reference,UNIT,FILELIST,OUTDIR,PARAMETERS,BOXES) is the command that
# writes the reference of one unit, read from the build's sources with the
# defines of synthesis and the parameters that the build gives the unit.
# Macros and the modules named in BOXES stay boxes.
unit_reference = $(GATESYN) ref --top $(1) $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ATL_MACRO_LIBS)) \
  -D ATL_SYNTH_MACROS --ignore-assertions $(addprefix -G ,$(4)) $(addprefix --blackbox ,$(5)) \
  --findings $(3)/$(1).findings \
  -o $(3)/$(1).v -f $(2) > $(3)/$(1).log 2>&1 || { tail -20 $(3)/$(1).log; exit 1; };

# Cells of the layout without pins (taps, fillers, decaps), which the Liberty
# files lack; a routed netlist that holds them has them dropped by the job
PHYSICAL_CELLS = $(sort $(shell sed -n 's/^module \([A-Za-z0-9_]*\);.*/\1/p' $(ASAP7_DIR)/verilog/stdcell/empty.v))

# $(call unit_equivalence,UNIT,NETLIST,REFDIR,WORKDIR) proves the unit module
# NETLIST equal to REFDIR/UNIT.v. eqcheck refuses inputs in its own folder
# and paths through links, so the job runs in the real folder with its inputs
# one level down. Only exit 0 passes; on a pass the hashes of both inputs are
# kept in WORKDIR/passed.
#
# Both designs are held in reset (rst_n low) for EQCHECK_RESET_CYCLES ticks
# before they are compared, so a pass covers the states reachable from reset
# and says nothing of other power-up states. The inner stages of synthesis are
# written for the whole build and do not name the nets of a unit alone, so the
# unit jobs run without hints.
define unit_equivalence
	@test -f "$(2)" || { echo "no netlist '$(2)' of $(1)"; exit 1; }
	@test -f $(3)/$(1).v || { echo "no reference of $(1) in $(3): run make synth"; exit 1; }
	@rm -rf $(4); mkdir -p $(4)/in
	@cp "$(2)" $(4)/in/net.v
	@cp $(3)/$(1).v $(4)/in/ref.v; cp $(3)/$(1).v.boxes $(4)/in/ref.v.boxes
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(ASAP7_SS_LIBS) $(ATL_MACRO_LIBS),'$(lib)'))]"; \
	  echo "mode: $(EQCHECK_MODE)"; \
	  echo "registers: $(EQCHECK_REGISTERS)"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: $(EQCHECK_RESET_CYCLES)"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  if grep -q -w -E '$(subst $(space),|,$(PHYSICAL_CELLS))' $(4)/in/net.v; then \
	    echo "ignored_cells: [$(subst $(space),$(comma)$(space),$(PHYSICAL_CELLS))]"; fi; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_BUDGET_S)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	} > $(4)/job.yaml
	@echo "equivalence of $(1): $(2)"
	@cd $$(realpath $(4)) && \
	  { /usr/bin/time -o time.txt -f '%e %M' $(EQCHECK) --config job.yaml > run.out 2>&1; status=$$?; \
	    grep -E 'Verdict|differ|diagnosis|undecided' run.out | cut -c1-400; \
	    echo "$(1) exit $$status, $$(tail -1 time.txt | awk '{printf "%.0f s, %.1f GB", $$1, $$2 / 1048576}')" | tee result.txt; \
	    if [ $$status -eq 0 ]; then sha256sum in/net.v in/ref.v > passed; fi; exit $$status; }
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
