# Threshold engine tests

ENGINE_TB := -f dv/engine/tb_engine.f
ENGINE_BUILD := build/engine

# $(call engine_vectors,FOLDER) writes the model's vectors and case list
engine_vectors = python3 dv/engine/gen_vectors.py --out $(ENGINE_BUILD)/$(1)
engine_cases = +cases=$(ENGINE_BUILD)/$(1)/cases.txt

TESTS += engine engine_sim

# Build the simulation without C++ optimization: the compile takes most of this
# test's time, and the run itself stays near a second.
ENGINE_VERILATOR_MAKE := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

engine_CMD = $(call engine_vectors,vectors_verilator) && \
	mkdir -p $(ENGINE_BUILD)/verilator && \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(ENGINE_VERILATOR_MAKE) $(ENGINE_TB) --top-module tb \
		-Mdir $(ENGINE_BUILD)/verilator && \
	$(ENGINE_BUILD)/verilator/Vtb +verilator+seed+11 +verilator+error+limit+1000 \
		$(call engine_cases,vectors_verilator)

engine_sim_CMD = $(call engine_vectors,vectors_sim) && \
	$(call sim_run,$(ENGINE_TB) $(call sim_random_state,3,hnl_engine),tb,12,$(call engine_cases,vectors_sim))

.PHONY: test-engine test-engine-sim

test-engine:
	$(engine_CMD)

test-engine-sim:
	$(engine_sim_CMD)
