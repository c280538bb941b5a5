# Top-level tests of the requester build

TB_DIRS := dv/tb dv/model

# $(call tb_run,NAME,BUILD,TEST_MODULE,EXTRA) runs a test module on the top of
# BUILD (requester or bridge) with its checkers bound. Every target of one
# build shares a Verilator model.
tb_run = $(call cocotb_run,$(1),$(TOP_$(2)),$(FLIST_$(2)),$(3),$(TB_DIRS),$(CHECKERS_$(2)) $(TB_COVERS) $(4),tb_$(2))

# Coverage builds add the plan's cover points
TB_COVERS = $(if $(ATL_COVERAGE),-f dv/coverage/atl_covers.f)

# Verilator model of one build without running a test, for make coverage
.PHONY: $(addprefix tb_model_,$(BUILDS))
$(addprefix tb_model_,$(BUILDS)): tb_model_%:
	$(call verilator_build,$(call verilator_model,,tb_$*),$(TOP_$*),$(FLIST_$*),$(CHECKERS_$*) $(TB_COVERS))

.PHONY: test_model test_top test_top_random_init perf

test_model:
	@mkdir -p $(BUILD)/model
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=$(BUILD)/model/results_model.xml

test_top:
	$(call tb_run,tb_top,requester,test_top)

# The same random traffic with every register and RAM bit starting random
test_top_random_init: COCOTB_ENV += COCOTB_TEST_FILTER=test_random_traffic
test_top_random_init:
	$(call tb_run,tb_top_random_init,requester,test_top,$(call random_init,$(TOP_requester)))

perf:
	$(call tb_run,tb_perf,requester,test_perf)

TB_TESTS += test_model test_top test_top_random_init perf
