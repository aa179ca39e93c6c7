# Top-level tests

# Core count of the subsystem under test, for example TOP_CORES=1 for quick runs
TOP_CORES ?= 8
TOP_BUILD := build/top$(if $(filter-out 8,$(TOP_CORES)),_$(TOP_CORES)cores)
TOP_RTL_LIST ?= rtl/hnl_scpcc_top.f
TOP_TB := -f $(TOP_RTL_LIST) dv/ctrl/hnl_tb_axil_master.sv dv/top/hnl_axi_mem_bfm.sv \
	dv/top/hnl_irq_monitor.sv dv/top/hnl_tb_call_pkg.sv dv/top/hnl_tb_slot_tracker.sv \
	dv/top/hnl_tb_call_monitor.sv dv/top/hnl_tb_slot_probe.sv dv/top/hnl_power_core_checks.sv dv/top/hnl_power_checks.sv \
	dv/top/hnl_axis_source.sv dv/top/hnl_fe_turn_checks.sv dv/top/hnl_top_tb.sv dv/top/hnl_order_checks.sv dv/top/hnl_cpl_ring_checks.sv dv/dma/hnl_wr_strobe_checks.sv
TOP_TB += +incdir+dv/top +incdir+dv/common
TOP_GEN := python3 dv/top/gen_top_case.py --out $(TOP_BUILD) --cores $(TOP_CORES)
TOP_CHECK := python3 dv/top/check_top_case.py
TOP_CASES := encode_default decode_default two_queues noiseless commit_errors job_errors abort \
	reset_traffic harq_punctured votes_no_change commit_race desc_error_inflight harq_retry \
	harq_saturation power_waves profiles abort_window reset_activity window_start_stall et_verdict_abort \
	profile_corners queue_limits bus_error_running overlap_copy overlap_stops overlap_reset \
	abort_job_change chain_ends_msc2 punctured_zero_weight noiseless_one_call perm_once \
	bus_error_input_read bus_error_block_write
TOP_CASES += feedback_decode feedback_mixed_core feedback_et feedback_abort_window feedback_profiles \
	feedback_commit_running feedback_reset feedback_corners feedback_next_job feedback_random
TOP_CASES += stream_decode_default stream_channels stream_framing stream_bus_error stream_abort stream_ring \
	stream_empty_tail stream_encode_bad stream_largest stream_punctured stream_harq stream_et stream_reset
TOP_RANDOM_STATES := 1 2

# Cases that once failed against the design run as tests of their own, top_<case>, so
# that each could be listed as a known issue without hiding the others
TOP_SOLO_CASES := harq_store_raw encode_profiles et_operating_point et_msc2 et_off_reverse

# Records written ahead of the head: written flags, failed record writes, halts, aborts,
# interrupts and reset
TOP_SOLO_CASES += cpl_flags_fill cpl_fail_ahead cpl_abort_failed cpl_enable_running \
	cpl_desc_error_running cpl_fail_far_ahead cpl_stale_flag cpl_ring_wrap cpl_irq_ahead cpl_reset_ahead

# A stream request that waits beside the other slot's work of its core, and channels that
# skip the chains of jobs that ended before their chain start
TOP_SOLO_CASES += stream_memory_beside_wait stream_memory_running_wait stream_two_channels_wait \
	stream_skip_chain stream_skip_length stream_skip_abort stream_skip_two stream_skip_abort_queued

# Completion entries kept for each queue while two or three queues hold theirs
TOP_SOLO_CASES += cpl_reserve cpl_reserve_high cpl_reserve_four

# The one Verilator build of the top records coverage, so that its runs serve
# both the Verilator test and coverage. The eight-core model is large: loops of
# more than four passes stay loops (COVERAGE_FLAGS), which cuts the C++ to a
# third. The code that runs every cycle is compiled with -O1 and the rest is not
# optimized. That doubles the build's processor time (610 s against 290 s), but
# the cases then run about six times faster (95 s against about 600 s for all
# of them). Neither option changes what is simulated.
TOP_VERILATOR_DIR := $(TOP_BUILD)/verilator
TOP_VERILATOR := $(TOP_VERILATOR_DIR)/Vhnl_top_tb
TOP_VERILATOR_FLAGS := $(VERILATOR_RUN_CXX)
TOP_VERILATOR_CASES := $(TOP_BUILD)/verilator_cases

# Cases that failed on a seed of their own run again on it
TOP_SEEDED_CASES := harq_punctured:39

TESTS += top top_verilator top_throughput top_turnover top_turnover_short top_harq_throughput $(TOP_SOLO_CASES:%=top_%)
TESTS += top_turnover_staggered top_turnover_one_queue top_turnover_short_one_queue top_turnover_staggered_one_queue
TESTS += $(foreach pair,$(TOP_SEEDED_CASES),top_$(subst :,_seed,$(pair)))
$(foreach pair,$(TOP_SEEDED_CASES),$(eval top_$(subst :,_seed,$(pair))_CMD = \
	$$(MAKE) test-top-seeded CASE=$(word 1,$(subst :, ,$(pair))) SEED=$(word 2,$(subst :, ,$(pair)))))

# Each case is a part of its own: top_CASE in the simulator, on seeds from 11
# in list order, and top_verilator_CASE in Verilator, on seeds from 31. The
# cases of TOP_SIM_ONLY_CASES run in the simulator alone, because their coverage
# data added no line, branch or cover point to that of the other Verilator runs.
# Check the list against each run's data again when cases or RTL change. Note
# that abort_job_change, the longest Verilator run, must stay, because only it
# reaches two branches of the core's loader.
TOP_SIM_ONLY_CASES := encode_default decode_default noiseless harq_punctured votes_no_change \
	commit_race harq_retry profiles abort_window reset_activity et_verdict_abort profile_corners \
	bus_error_running overlap_copy overlap_reset punctured_zero_weight noiseless_one_call power_waves \
	bus_error_input_read bus_error_block_write feedback_decode feedback_mixed_core feedback_et \
	feedback_abort_window feedback_commit_running
TOP_COVERAGE_CASES = $(filter-out $(TOP_SIM_ONLY_CASES),$(TOP_CASES))
top_PARTS = $(TOP_CASES:%=top_%) top_random_init
top_verilator_PARTS = $(TOP_COVERAGE_CASES:%=top_verilator_%)
VERILATOR_RUNS += $(top_verilator_PARTS)
LONG_TESTS += top_turnover top_turnover_short top_verilator top_harq_throughput top_throughput top
LONG_TESTS += top_turnover_staggered top_turnover_one_queue top_turnover_short_one_queue \
	top_turnover_staggered_one_queue
top_throughput_CMD = $(MAKE) test-throughput
top_turnover_CMD = $(MAKE) test-turnover
top_turnover_short_CMD = $(MAKE) test-turnover-short
top_harq_throughput_CMD = $(MAKE) test-harq-throughput
top_turnover_staggered_CMD = $(MAKE) test-turnover-staggered
top_turnover_one_queue_CMD = $(MAKE) test-turnover-one-queue
top_turnover_short_one_queue_CMD = $(MAKE) test-turnover-short-one-queue
top_turnover_staggered_one_queue_CMD = $(MAKE) test-turnover-staggered-one-queue
$(foreach name,$(TOP_SOLO_CASES),$(eval top_$(name)_CMD = $$(MAKE) test-top-case-$(name)))

# Runs that took more than two minutes of processor time set LONG_RUN, for which
# the simulator builds the design in a way that pays only over a long run
TOP_LONG_RUNS := test-throughput test-turnover test-turnover-short test-turnover-staggered \
	test-turnover-one-queue test-turnover-short-one-queue test-turnover-staggered-one-queue \
	test-harq-throughput test-harq-throughput-stream test-et-throughput \
	test-top-case-cpl_flags_fill test-top-case-cpl_fail_far_ahead test-top-case-cpl_irq_ahead \
	$(TEST_DIR)/top_abort_job_change.result
$(TOP_LONG_RUNS): LONG_RUN := 1

# A seeded run writes its case again, so it waits for the run that shares the case folder
$(foreach pair,$(TOP_SEEDED_CASES),$(eval $(TEST_DIR)/top_$(subst :,_seed,$(pair)).result: \
	$(TEST_DIR)/top_$(word 1,$(subst :, ,$(pair))).result))

.PHONY: test-top test-top-verilator test-throughput test-turnover test-turnover-short test-harq-throughput \
	test-top-seeded top-verilator test-turnover-staggered test-turnover-one-queue test-turnover-short-one-queue \
	test-turnover-staggered-one-queue

# $(call top_index,CASE) is the place of CASE in TOP_CASES, counted from 0
top_index = $(words $(call top_before,$(1),$(TOP_CASES)))
top_before = $(if $(2),$(if $(filter $(1),$(firstword $(2))),,\
	$(firstword $(2)) $(call top_before,$(1),$(wordlist 2,$(words $(2)),$(2)))))

# $(call top_sim_case,CASE,SEED,RUN,OPTIONS) runs one case in the simulator and checks
# what it recorded. The checker runs after a failed run too, and either failure counts.
top_sim_case = ( rm -f $(TOP_BUILD)/$(1)/observed_$(3).txt; \
	$(call sim_run,$(TOP_TB) $(call sim_parameter,CORES,$(TOP_CORES)) $(4),hnl_top_tb,$(2),+case_dir=$(TOP_BUILD)/$(1) +case=$(1) \
	+observed=$(TOP_BUILD)/$(1)/observed_$(3).txt) > $(TOP_BUILD)/$(1)/$(3).log 2>&1; run=$$?; \
	$(TOP_CHECK) $(TOP_BUILD)/$(1) --observed $(TOP_BUILD)/$(1)/observed_$(3).txt \
	>> $(TOP_BUILD)/$(1)/$(3).log 2>&1 && [ $$run -eq 0 ] )

# $(call top_verilator_case,CASE,SEED) does the same in the Verilator build, with
# its own copy of the case, and writes the coverage data. The run goes on past an
# assertion to report more, so any error in the log fails it.
top_verilator_case = ( rm -f $(TOP_VERILATOR_CASES)/$(1)/observed.txt $(COVERAGE_DIR)/top_verilator_$(1).dat; \
	mkdir -p $(COVERAGE_DIR); \
	$(TOP_VERILATOR) +verilator+coverage+file+$(COVERAGE_DIR)/top_verilator_$(1).dat \
	+case_dir=$(TOP_VERILATOR_CASES)/$(1) +case=$(1) +observed=$(TOP_VERILATOR_CASES)/$(1)/observed.txt \
	+verilator+seed+$(2) +verilator+error+limit+50 > $(TOP_VERILATOR_CASES)/$(1)/verilator.log 2>&1; run=$$?; \
	$(TOP_CHECK) $(TOP_VERILATOR_CASES)/$(1) --observed $(TOP_VERILATOR_CASES)/$(1)/observed.txt \
	>> $(TOP_VERILATOR_CASES)/$(1)/verilator.log 2>&1 && [ $$run -eq 0 ] && \
	! grep -q '%Error' $(TOP_VERILATOR_CASES)/$(1)/verilator.log )

# Count a run, and show the end of its log when it fails
top_tally = if $(1); then passed=$$((passed + 1)); echo "top $(2): pass"; else \
	failed=$$((failed + 1)); echo "top $(2): FAIL, last lines of $(3):"; \
	tail -n 15 $(3) | sed 's/^/    /'; fi

# The simulator's parts: each case, then the random start states on the seeds after them
$(foreach name,$(TOP_CASES),$(eval top_$(name)_CMD = $$(call top_sim_part,$(name))))
top_sim_part = passed=0; failed=0; seed=$$(( 11 + $(call top_index,$(1)) )); \
	echo "top $(1): generating the case"; \
	$(TOP_GEN) $(1); \
	echo "top $(1): seed $$seed"; \
	$(call top_tally,$(call top_sim_case,$(1),$$seed,sim),$(1),$(TOP_BUILD)/$(1)/sim.log); \
	[ $$failed -eq 0 ]

top_random_init_CMD = passed=0; failed=0; seed=$$(( 11 + $(words $(TOP_CASES)) )); \
	echo "top random_init: generating the case"; \
	$(TOP_GEN) random_init; \
	for state in $(TOP_RANDOM_STATES); do \
	  echo "top random_init: random start state $$state"; \
	  if [ -z "$(call sim_random_state,1,hnl_scpcc_top)" ]; then \
	    failed=$$((failed + 1)); echo "top random_init: FAIL, no sim_random_state recipe"; \
	  else \
	    $(call top_tally,$(call top_sim_case,random_init,$$seed,random_$$state,$(call \
	      sim_random_state,$$state,hnl_scpcc_top)),random_init from state $$state,$(TOP_BUILD)/random_init/random_$$state.log); \
	  fi; \
	  seed=$$((seed + 1)); \
	done; \
	echo "top random_init: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The Verilator parts, after the one build
$(foreach name,$(TOP_CASES),$(eval top_verilator_$(name)_CMD = $$(call top_verilator_part,$(name))))
top_verilator_part = passed=0; failed=0; seed=$$(( 31 + $(call top_index,$(1)) )); \
	build=$$(cat $(TOP_VERILATOR_DIR)/build.result 2>/dev/null || echo missing); \
	if [ "$$build" != pass ]; then echo "top $(1): no Verilator build ($$build)"; exit 1; fi; \
	echo "top $(1): generating the case"; \
	python3 dv/top/gen_top_case.py --out $(TOP_VERILATOR_CASES) --cores $(TOP_CORES) $(1); \
	echo "top $(1): Verilator, seed $$seed"; \
	$(call top_tally,$(call top_verilator_case,$(1),$$seed),$(1) in Verilator,$(TOP_VERILATOR_CASES)/$(1)/verilator.log); \
	[ $$failed -eq 0 ]

$(top_verilator_PARTS:%=$(TEST_DIR)/%.result): $(TOP_VERILATOR_DIR)/build.result

$(call test_parts,top)
$(call test_parts,top_verilator)

test-top:
	@$(call test_shown,top)

test-top-verilator:
	@$(call test_shown,top_verilator)

top-verilator: $(TOP_VERILATOR_DIR)/build.result
	@[ "$$(cat $<)" = pass ]

$(TOP_VERILATOR_DIR)/build.result: FORCE
	@mkdir -p $(TOP_VERILATOR_DIR)
	@echo "top: building the testbench in Verilator, with coverage"
	@start=$$(date +%s); \
	if $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) $(TOP_VERILATOR_FLAGS) -GCORES=$(TOP_CORES) \
	    $(TOP_TB) -f dv/top/top_cover.f --top-module hnl_top_tb -Mdir $(TOP_VERILATOR_DIR) \
	    > $(TOP_VERILATOR_DIR)/build.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "exit $$?" > $@; tail -n 40 $(TOP_VERILATOR_DIR)/build.log; \
	fi; \
	echo "top: Verilator build $$(cat $@), $$(( $$(date +%s) - start )) s"

# One case on its own in the simulator, for the cases in TOP_SOLO_CASES
test-top-case-%:
	@echo "top: generating case $*"
	@$(TOP_GEN) $*
	@passed=0; failed=0; \
	$(call top_tally,$(call top_sim_case,$*,51,sim),$*,$(TOP_BUILD)/$*/sim.log); \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# One case on a given seed in the simulator
test-top-seeded:
	@echo "top: generating case $(CASE)"
	@$(TOP_GEN) $(CASE)
	@passed=0; failed=0; \
	$(call top_tally,$(call top_sim_case,$(CASE),$(SEED),seed_$(SEED)),$(CASE) seed $(SEED),$(TOP_BUILD)/$(CASE)/seed_$(SEED).log); \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-throughput:
	@echo "top: generating the throughput case"
	@$(TOP_GEN) throughput
	@echo "top throughput: eight cores, 200-cycle latency, 30 % ready stalls, early termination off"
	@passed=0; failed=0; \
	$(call top_tally,$(call top_sim_case,throughput,5,sim),throughput,$(TOP_BUILD)/throughput/sim.log); \
	grep '^throughput:' $(TOP_BUILD)/throughput/sim.log || true; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Long runs of their own, so that they run beside the other tests. Each reports its
# interval rate and its whole-run rate.
test-turnover:
	@echo "top: generating the turnover case"
	@$(TOP_GEN) turnover
	@echo "top turnover: 48 jobs of 50 blocks on 16 slots, 200-cycle latency, 30 % ready stalls"
	@passed=0; failed=0; start=$$(date +%s); \
	$(call top_tally,$(call top_sim_case,turnover,7,sim),turnover,$(TOP_BUILD)/turnover/sim.log); \
	grep -E '^(throughput under job turnover|call monitor):' $(TOP_BUILD)/turnover/sim.log || true; \
	echo "top turnover: run took $$(( $$(date +%s) - start )) s"; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-turnover-short:
	@echo "top: generating the short-job turnover case"
	@$(TOP_GEN) turnover_short
	@echo "top turnover_short: 64 jobs of 12 blocks on 16 slots, 200-cycle latency, 30 % ready stalls"
	@passed=0; failed=0; start=$$(date +%s); \
	$(call top_tally,$(call top_sim_case,turnover_short,8,sim),turnover_short,$(TOP_BUILD)/turnover_short/sim.log); \
	grep -E '^(throughput under short-job turnover|call monitor):' $(TOP_BUILD)/turnover_short/sim.log || true; \
	echo "top turnover_short: run took $$(( $$(date +%s) - start )) s"; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# $(call top_rate_run,CASE,SEED,LABEL) runs a rate case in the simulator and prints its figures
top_rate_run = passed=0; failed=0; start=$$(date +%s); \
	$(call top_tally,$(call top_sim_case,$(1),$(2),sim),$(1),$(TOP_BUILD)/$(1)/sim.log); \
	grep -E '^($(3)|call monitor):' $(TOP_BUILD)/$(1)/sim.log || true; \
	echo "top $(1): run took $$(( $$(date +%s) - start )) s"; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Staggered chain lengths, and every job on one queue. Each run also reports the slot-cycles
# in which a slot had no job while a ready job waited behind another slot's running window.
test-turnover-staggered:
	@echo "top: generating the staggered turnover case"
	@$(TOP_GEN) turnover_staggered
	@echo "top turnover_staggered: 48 jobs of 50, 8, 36, 22, 43, 15 and 29 blocks in turn on 16 slots," \
		"200-cycle latency, 30 % ready stalls"
	@$(call top_rate_run,turnover_staggered,14,throughput under staggered turnover)

test-turnover-staggered-one-queue:
	@echo "top: generating the staggered one-queue turnover case"
	@$(TOP_GEN) turnover_staggered_one_queue
	@echo "top turnover_staggered_one_queue: the staggered jobs on queue 0 alone, 200-cycle latency, 30 % ready stalls"
	@$(call top_rate_run,turnover_staggered_one_queue,17,throughput under staggered one-queue turnover)

test-turnover-one-queue:
	@echo "top: generating the one-queue turnover case"
	@$(TOP_GEN) turnover_one_queue
	@echo "top turnover_one_queue: 32 jobs of 50 blocks on queue 0 alone, 200-cycle latency, 30 % ready stalls"
	@$(call top_rate_run,turnover_one_queue,15,throughput under one-queue turnover)

test-turnover-short-one-queue:
	@echo "top: generating the one-queue short-job turnover case"
	@$(TOP_GEN) turnover_short_one_queue
	@echo "top turnover_short_one_queue: 48 jobs of 12 blocks on queue 0 alone, 200-cycle latency, 30 % ready stalls"
	@$(call top_rate_run,turnover_short_one_queue,16,throughput under one-queue short-job turnover)

test-harq-throughput:
	@echo "top: generating the HARQ throughput case"
	@$(TOP_GEN) harq_throughput
	@echo "top harq_throughput: 32 jobs of 24 blocks, each combining and storing"
	@passed=0; failed=0; start=$$(date +%s); \
	$(call top_tally,$(call top_sim_case,harq_throughput,9,sim),harq_throughput,$(TOP_BUILD)/harq_throughput/sim.log); \
	grep -E '^(HARQ throughput|call monitor):' $(TOP_BUILD)/harq_throughput/sim.log || true; \
	echo "top harq_throughput: run took $$(( $$(date +%s) - start )) s"; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Early termination at its operating point on every slot. The run records every engine
# call, and the checker reports the engine's busy share and its idle cycles around verdicts.
TESTS += top_et_throughput
LONG_TESTS += top_et_throughput
top_et_throughput_CMD = $(MAKE) test-et-throughput
.PHONY: test-et-throughput

test-et-throughput:
	@echo "top: generating the early-termination throughput case"
	@$(TOP_GEN) et_throughput
	@echo "top et_throughput: 32 jobs of 50 blocks on 16 slots at 3.741 dB, chosen profile, 200-cycle latency, 30 % ready stalls"
	@passed=0; failed=0; start=$$(date +%s); \
	$(call top_tally,$(call top_sim_case,et_throughput,13,sim),et_throughput,$(TOP_BUILD)/et_throughput/sim.log); \
	grep -E '^(early-termination throughput|call monitor):' $(TOP_BUILD)/et_throughput/sim.log || true; \
	echo "top et_throughput: run took $$(( $$(date +%s) - start )) s"; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The throughput case again with the decision-feedback profile, whose calls keep the definite timing
TESTS += top_throughput_feedback
LONG_TESTS += top_throughput_feedback
top_throughput_feedback_CMD = $(MAKE) test-throughput-feedback
.PHONY: test-throughput-feedback

test-throughput-feedback:
	@echo "top: generating the feedback throughput case"
	@$(TOP_GEN) throughput_feedback
	@echo "top throughput_feedback: feedback profile, eight cores, 200-cycle latency, 30 % ready stalls," \
		"early termination off"
	@passed=0; failed=0; \
	$(call top_tally,$(call top_sim_case,throughput_feedback,18,sim),throughput_feedback,$(TOP_BUILD)/throughput_feedback/sim.log); \
	grep -E '^(throughput|call monitor):' $(TOP_BUILD)/throughput_feedback/sim.log | sed 's/^/feedback /' || true; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Feedback decodes from the random start states, on seeds of their own
TESTS += top_feedback_random_init
top_feedback_random_init_CMD = passed=0; failed=0; seed=61; \
	echo "top feedback_random_init: generating the case"; \
	$(TOP_GEN) feedback_random_init; \
	for state in $(TOP_RANDOM_STATES); do \
	  echo "top feedback_random_init: random start state $$state"; \
	  if [ -z "$(call sim_random_state,1,hnl_scpcc_top)" ]; then \
	    failed=$$((failed + 1)); echo "top feedback_random_init: FAIL, no sim_random_state recipe"; \
	  else \
	    $(call top_tally,$(call top_sim_case,feedback_random_init,$$seed,random_$$state,$(call \
	      sim_random_state,$$state,hnl_scpcc_top)),feedback_random_init from state $$state,$(TOP_BUILD)/feedback_random_init/random_$$state.log); \
	  fi; \
	  seed=$$((seed + 1)); \
	done; \
	echo "top feedback_random_init: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The throughput case with every job on the stream, one channel a slot, 30 % source gaps
TESTS += top_throughput_stream
LONG_TESTS += top_throughput_stream
top_throughput_stream_CMD = $(MAKE) test-throughput-stream
.PHONY: test-throughput-stream

test-throughput-stream:
	@echo "top: generating the stream throughput case"
	@$(TOP_GEN) throughput_stream
	@echo "top throughput_stream: eight cores, 16 stream channels, 200-cycle latency, 30 % ready stalls," \
		"30 % source gaps, early termination off"
	@$(call top_rate_run,throughput_stream,19,throughput)

# The same with HARQ combining and storing on every job, reported without a target
TESTS += top_harq_throughput_stream
LONG_TESTS += top_harq_throughput_stream
top_harq_throughput_stream_CMD = $(MAKE) test-harq-throughput-stream
.PHONY: test-harq-throughput-stream

test-harq-throughput-stream:
	@echo "top: generating the HARQ stream throughput case"
	@$(TOP_GEN) harq_throughput_stream
	@echo "top harq_throughput_stream: the stream throughput case with every job combining and storing"
	@$(call top_rate_run,harq_throughput_stream,20,throughput)
