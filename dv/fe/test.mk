# Front-end tests

FE_TB := -f dv/fe/tb_fe.f
FE_BUILD := build/fe
FE_CASES := +cases=$(FE_BUILD)/cases.txt +throughput=$(FE_BUILD)/throughput.txt

TESTS += fe

# Write the cases, then run them in Verilator, in the simulator from a random start
# state, and with the macro models
fe_CMD = mkdir -p $(FE_BUILD)/verilator && \
	echo "fe: writing cases" && \
	python3 dv/fe/gen_fe_cases.py --seed 1 --out $(FE_BUILD)/cases.txt && \
	python3 dv/fe/gen_fe_cases.py --seed 2 --rounds 1 --throughput --out $(FE_BUILD)/throughput.txt && \
	echo "fe: Verilator build" && \
	{ $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(FE_TB) --top-module tb_fe -Mdir $(FE_BUILD)/verilator \
		> $(FE_BUILD)/verilator.log 2>&1 || { cat $(FE_BUILD)/verilator.log; false; }; } && \
	echo "fe: Verilator run" && \
	$(FE_BUILD)/verilator/Vtb_fe +seed=1 $(FE_CASES) && \
	echo "fe: simulator run" && \
	$(call sim_run,$(FE_TB) $(call sim_random_state,7,hnl_front_end),tb_fe,3,+seed=3 $(FE_CASES)) && \
	echo "fe: simulator run, macro view" && \
	$(call sim_run,$(MACRO_VIEW) $(FE_TB),tb_fe,4,+seed=4 $(FE_CASES))

.PHONY: test-fe
test-fe:
	@mkdir -p $(FE_BUILD)
	@$(fe_CMD)
