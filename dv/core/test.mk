# Decoder core test

CORE_BUILD := build/core
CORE_TB := -f dv/core/tb_core.f

# The cases come from the model, and each part writes its own copy
TESTS += core
core_PARTS := core_verilator core_sim core_sim_four_state
VERILATOR_RUNS += core_verilator

core_cases = echo "core: writing cases" && python3 dv/core/gen_core_case.py --out $(CORE_BUILD)/$(1)/cases

core_verilator_CMD = $(call core_cases,core_verilator) && \
	$(call verilator_run,core_verilator,$(CORE_TB) -f dv/core/core_cover.f,tb_core,\
		+verilator+seed+1 +cases=$(CORE_BUILD)/core_verilator/cases,-Wno-lint -Wno-style $(VERILATOR_RUN_CXX))

core_sim_CMD = $(call core_cases,core_sim) && \
	echo "core: simulator run" && \
	$(call sim_run,$(CORE_TB) $(call sim_random_state,7,hnl_core),tb_core,2,+cases=$(CORE_BUILD)/core_sim/cases)

# The run above starts the core from a random two-state value, so none of its checks
# sees an unknown bit. This one starts it from X.
core_sim_four_state_CMD = $(call core_cases,core_sim_four_state) && \
	echo "core: simulator run from X" && \
	$(call sim_run,$(CORE_TB),tb_core,3,+cases=$(CORE_BUILD)/core_sim_four_state/cases)

$(call test_parts,core)

.PHONY: test-core
test-core:
	@$(call test_shown,core)
