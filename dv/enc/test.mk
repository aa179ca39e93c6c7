# Encoder tests

ENC_BUILD := build/enc
ENC_CASES := $(ENC_BUILD)/cases/list.txt
ENC_TB := -f dv/enc/enc_tb.f

TESTS += enc

# Write the cases from the model, then run them in Verilator and in the simulator
enc_CMD = echo "enc: writing cases" && \
	python3 dv/enc/gen_enc_case.py --out $(ENC_BUILD)/cases && \
	echo "enc: Verilator build" && \
	mkdir -p $(ENC_BUILD)/verilator && \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(ENC_TB) --top-module enc_tb -Mdir $(ENC_BUILD)/verilator \
		> $(ENC_BUILD)/verilator.log 2>&1 && \
	echo "enc: Verilator run" && \
	$(ENC_BUILD)/verilator/Venc_tb +verilator+seed+11 +cases=$(ENC_CASES) && \
	echo "enc: simulator run" && \
	$(call sim_run,$(ENC_TB),enc_tb,12,+cases=$(ENC_CASES)) && \
	echo "enc: simulator run with the macro models" && \
	$(call sim_run,$(MACRO_VIEW) $(ENC_TB),enc_tb,13,+cases=$(ENC_CASES)) && \
	echo "enc: simulator run from a random initial state" && \
	$(call sim_run,$(ENC_TB) $(call sim_random_state,5,hnl_encoder),enc_tb,14,+cases=$(ENC_CASES))

.PHONY: test-enc
test-enc:
	@mkdir -p $(ENC_BUILD)
	@$(enc_CMD)
