# Stream input unit tests

STREAM_TB := -f dv/stream/tb_stream.f

# Verilator, then the simulator from a random start state and with the macro models
TESTS += stream
stream_PARTS := stream_verilator stream_sim stream_sim_macros
VERILATOR_RUNS += stream_verilator

stream_verilator_CMD = $(call verilator_run,stream_verilator,$(STREAM_TB),tb_stream,+seed=1)
stream_sim_CMD = $(call sim_run,$(STREAM_TB) $(call sim_random_state,11,hnl_stream_in),tb_stream,2,+seed=2)
stream_sim_macros_CMD = $(call sim_run,$(MACRO_VIEW) $(STREAM_TB),tb_stream,3,+seed=3)

$(call test_parts,stream)

.PHONY: test-stream
test-stream:
	@$(call test_shown,stream)
