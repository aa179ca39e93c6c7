# Front-end tests

FE_TB := -f dv/fe/tb_fe.f
FE_BUILD := build/fe

# Each part writes its own cases: Verilator, the simulator from a random start
# state, and the simulator with the macro models
TESTS += fe
fe_PARTS := fe_verilator fe_sim fe_sim_macros
VERILATOR_RUNS += fe_verilator

fe_cases = mkdir -p $(FE_BUILD)/$(1) && echo "fe: writing cases" && \
	python3 dv/fe/gen_fe_cases.py --seed 1 --out $(FE_BUILD)/$(1)/cases.txt && \
	python3 dv/fe/gen_fe_cases.py --seed 2 --rounds 1 --throughput --out $(FE_BUILD)/$(1)/throughput.txt
fe_inputs = +cases=$(FE_BUILD)/$(1)/cases.txt +throughput=$(FE_BUILD)/$(1)/throughput.txt

fe_verilator_CMD = $(call fe_cases,fe_verilator) && \
	$(call verilator_run,fe_verilator,$(FE_TB) -f dv/dma/dma_cover.f,tb_fe,+seed=1 $(call fe_inputs,fe_verilator))
fe_sim_CMD = $(call fe_cases,fe_sim) && \
	$(call sim_run,$(FE_TB) $(call sim_random_state,7,hnl_front_end),tb_fe,3,+seed=3 $(call fe_inputs,fe_sim))
fe_sim_macros_CMD = $(call fe_cases,fe_sim_macros) && \
	$(call sim_run,$(MACRO_VIEW) $(FE_TB),tb_fe,4,+seed=4 $(call fe_inputs,fe_sim_macros))

$(call test_parts,fe)

.PHONY: test-fe
test-fe:
	@$(call test_shown,fe)
