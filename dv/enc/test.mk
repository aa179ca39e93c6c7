# Encoder tests

ENC_BUILD := build/enc
ENC_TB := -f dv/enc/enc_tb.f

# The cases come from the model, and each part writes its own copy. The
# simulator runs share theirs, because writing them takes longer than a run.
TESTS += enc
enc_PARTS := enc_verilator enc_sim
VERILATOR_RUNS += enc_verilator

enc_cases = echo "enc: writing cases" && python3 dv/enc/gen_enc_case.py --out $(ENC_BUILD)/$(1)/cases
enc_case_list = +cases=$(ENC_BUILD)/$(1)/cases/list.txt

enc_verilator_CMD = $(call enc_cases,enc_verilator) && \
	$(call verilator_run,enc_verilator,$(ENC_TB),enc_tb,+verilator+seed+11 $(call enc_case_list,enc_verilator))

enc_sim_CMD = $(call enc_cases,enc_sim) && \
	echo "enc: simulator run" && \
	$(call sim_run,$(ENC_TB),enc_tb,12,$(call enc_case_list,enc_sim)) && \
	echo "enc: simulator run with the macro models" && \
	$(call sim_run,$(MACRO_VIEW) $(ENC_TB),enc_tb,13,$(call enc_case_list,enc_sim)) && \
	echo "enc: simulator run from a random initial state" && \
	$(call sim_run,$(ENC_TB) $(call sim_random_state,5,hnl_encoder),enc_tb,14,$(call enc_case_list,enc_sim))

$(call test_parts,enc)

.PHONY: test-enc
test-enc:
	@$(call test_shown,enc)
