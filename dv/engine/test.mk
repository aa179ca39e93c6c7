# Threshold engine tests

ENGINE_TB := -f dv/engine/tb_engine.f
ENGINE_BUILD := build/engine

# $(call engine_vectors,FOLDER) writes the model's vectors and case list
engine_vectors = python3 dv/engine/gen_vectors.py --out $(ENGINE_BUILD)/$(1)
engine_cases = +cases=$(ENGINE_BUILD)/$(1)/cases.txt
engine_fb_cases = +cases=$(ENGINE_BUILD)/$(1)/cases_feedback.txt

# The definite runs check the latency and the back-to-back rate of a default call
engine_timing := +check_timing

TESTS += engine engine_sim engine_fb engine_fb_sim
VERILATOR_RUNS += engine engine_fb

# Both Verilator runs share one build of the testbench
ENGINE_VERILATOR_RESULT := $(VERILATOR_DIR)/engine_tb/build.result
$(TEST_DIR)/engine.result $(TEST_DIR)/engine_fb.result: $(ENGINE_VERILATOR_RESULT)

$(ENGINE_VERILATOR_RESULT): FORCE
	@$(call verilator_build,engine_tb,$(ENGINE_TB),tb)

engine_CMD = $(call engine_vectors,vectors_verilator) && \
	$(call verilator_shared_run,engine_tb,engine,tb,+verilator+seed+11 +verilator+error+limit+1000 \
		$(engine_timing) $(call engine_cases,vectors_verilator))

engine_sim_CMD = $(call engine_vectors,vectors_sim) && \
	echo "engine: simulator run from a random initial state" && \
	$(call sim_run,$(ENGINE_TB) $(call sim_random_state,3,hnl_engine),tb,12,$(engine_timing) \
		$(call engine_cases,vectors_sim)) && \
	echo "engine: simulator run from X" && \
	$(call sim_run,$(ENGINE_TB),tb,13,$(engine_timing) $(call engine_cases,vectors_sim))

engine_fb_CMD = $(call engine_vectors,vectors_fb_verilator) && \
	$(call verilator_shared_run,engine_tb,engine_fb,tb,+verilator+seed+17 +verilator+error+limit+1000 \
		$(call engine_fb_cases,vectors_fb_verilator))

engine_fb_sim_CMD = $(call engine_vectors,vectors_fb_sim) && \
	echo "engine_fb: simulator run from a random initial state" && \
	$(call sim_run,$(ENGINE_TB) $(call sim_random_state,5,hnl_engine),tb,14,$(call engine_fb_cases,vectors_fb_sim))

.PHONY: test-engine test-engine-sim test-engine-fb test-engine-fb-sim

test-engine:
	@$(call test_shown,engine)

test-engine-sim:
	@$(call test_shown,engine_sim)

test-engine-fb:
	@$(call test_shown,engine_fb)

test-engine-fb-sim:
	@$(call test_shown,engine_fb_sim)
