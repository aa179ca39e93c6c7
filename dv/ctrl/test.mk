# Control plane tests

CTRL_PROFILE_TB := -f dv/ctrl/tb_ctrl_profile.f
CTRL_JOBS_TB := -f dv/ctrl/tb_ctrl_jobs.f

# Both testbenches in Verilator and in the simulator; the profile store also
# with the RAM macros' models, since its permutations go behind them. The ring
# index wrap case passes over a million cycles and has parts of its own. Its
# Verilator run takes minutes, but it reaches a line of the queue registers
# that the other runs of the job testbench miss. The Q_CTRL write races, the
# late record responses and the resets in a register write run in the simulator
# only, each as a case of its own.
TESTS += ctrl
ctrl_PARTS := ctrl_profile_verilator ctrl_jobs_verilator ctrl_jobs_wrap_verilator ctrl_profile_sim \
	ctrl_profile_sim_macros ctrl_jobs_sim ctrl_jobs_wrap_sim ctrl_jobs_races_sim ctrl_jobs_late_sim \
	ctrl_jobs_reset_sim
VERILATOR_RUNS += ctrl_profile_verilator ctrl_jobs_verilator ctrl_jobs_wrap_verilator

ctrl_profile_verilator_CMD = $(call verilator_run,ctrl_profile_verilator,\
	$(CTRL_PROFILE_TB) -f dv/ctrl/ctrl_cover.f,tb_ctrl_profile,+verilator+seed+21 +seed=21)
ctrl_jobs_verilator_CMD = $(call verilator_run,ctrl_jobs_verilator,\
	$(CTRL_JOBS_TB) -f dv/ctrl/ctrl_cover.f,tb_ctrl_jobs,+verilator+seed+22 +seed=22)

# The wrap case runs the binary that ctrl_jobs_verilator has just built, to save
# a second build of the same sources. It fails unless that part's log shows the
# build, so that it never runs a binary left from an earlier build.
$(TEST_DIR)/ctrl_jobs_wrap_verilator.result: $(TEST_DIR)/ctrl_jobs_verilator.result
ctrl_jobs_wrap_verilator_CMD = mkdir -p $(COVERAGE_DIR) && rm -f $(COVERAGE_DIR)/ctrl_jobs_wrap_verilator.dat && \
	{ grep -q '^ctrl_jobs_verilator: built in' $(TEST_DIR)/ctrl_jobs_verilator.log || \
		{ echo "ctrl_jobs_wrap_verilator: no fresh build of ctrl_jobs_verilator"; false; }; } && \
	$(VERILATOR_DIR)/ctrl_jobs_verilator/Vtb_ctrl_jobs \
		+verilator+coverage+file+$(COVERAGE_DIR)/ctrl_jobs_wrap_verilator.dat \
		+verilator+seed+26 +seed=26 +case=wrap

ctrl_profile_sim_CMD = $(call sim_run,$(CTRL_PROFILE_TB),tb_ctrl_profile,23,+seed=23)
ctrl_profile_sim_macros_CMD = $(call sim_run,$(MACRO_VIEW) $(CTRL_PROFILE_TB),tb_ctrl_profile,25,+seed=25)
ctrl_jobs_sim_CMD = $(call sim_run,$(CTRL_JOBS_TB),tb_ctrl_jobs,24,+seed=24)
ctrl_jobs_wrap_sim_CMD = $(call sim_run,$(CTRL_JOBS_TB),tb_ctrl_jobs,26,+seed=26 +case=wrap)
ctrl_jobs_races_sim_CMD = $(call sim_run,$(CTRL_JOBS_TB),tb_ctrl_jobs,28,+seed=28 +case=ctrl_races)

# Enables retried while a late record response or a dropped job is outstanding,
# and resets swept over a register write
ctrl_jobs_late_sim_CMD = $(call sim_run,$(CTRL_JOBS_TB),tb_ctrl_jobs,29,+seed=29 +case=late_response)
ctrl_jobs_reset_sim_CMD = $(call sim_run,$(CTRL_JOBS_TB),tb_ctrl_jobs,30,+seed=30 +case=reset_in_write)

$(call test_parts,ctrl)

# A job staged above a failed record write while a slot frees, as a test of its
# own so that it can be listed as a known issue apart from the rest
TESTS += ctrl_drop_mark
ctrl_drop_mark_CMD = $(call sim_run,$(CTRL_JOBS_TB),tb_ctrl_jobs,27,+seed=27 +case=drop_mark)

.PHONY: test-ctrl
test-ctrl:
	@$(call test_shown,ctrl)
