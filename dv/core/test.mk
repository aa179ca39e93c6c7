# Decoder core test

CORE_BUILD := build/core
CORE_TB := -f dv/core/tb_core.f

TESTS += core

# Write the cases from the model, then run them in Verilator and in the simulator
core_CMD = mkdir -p $(CORE_BUILD)/verilator && \
	echo "core: writing cases" && \
	python3 dv/core/gen_core_case.py --out $(CORE_BUILD)/cases && \
	echo "core: Verilator build" && \
	{ $(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-lint -Wno-style \
		-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" $(CORE_TB) --top-module tb_core \
		-Mdir $(CORE_BUILD)/verilator > $(CORE_BUILD)/verilator.log 2>&1 \
		|| { cat $(CORE_BUILD)/verilator.log; false; }; } && \
	echo "core: Verilator run" && \
	$(CORE_BUILD)/verilator/Vtb_core +verilator+seed+1 +cases=$(CORE_BUILD)/cases && \
	echo "core: simulator run" && \
	$(call sim_run,$(CORE_TB) $(call sim_random_state,7,hnl_core),tb_core,2,+cases=$(CORE_BUILD)/cases)

.PHONY: test-core
test-core:
	@mkdir -p $(CORE_BUILD)
	@$(core_CMD)
