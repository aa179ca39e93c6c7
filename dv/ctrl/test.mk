# Control plane tests

CTRL_BUILD := build/ctrl
CTRL_PROFILE_TB := -f dv/ctrl/tb_ctrl_profile.f
CTRL_JOBS_TB := -f dv/ctrl/tb_ctrl_jobs.f

# Build without C++ optimization: the compile takes most of the time, and
# each run stays near two seconds.
CTRL_VERILATOR_MAKE := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += ctrl

# $(call ctrl_verilator,TOP,SOURCES,SEED) builds TOP in its own folder and runs it
ctrl_verilator = echo "ctrl: Verilator build of $(1)" && mkdir -p $(CTRL_BUILD)/$(1) && \
	{ $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(CTRL_VERILATOR_MAKE) $(2) --top-module $(1) \
		-Mdir $(CTRL_BUILD)/$(1) > $(CTRL_BUILD)/$(1).log 2>&1 || \
		{ tail -n 30 $(CTRL_BUILD)/$(1).log; false; }; } && \
	echo "ctrl: Verilator run of $(1)" && \
	$(CTRL_BUILD)/$(1)/V$(1) +verilator+seed+$(3) +seed=$(3)

# $(call ctrl_sim,TOP,SOURCES,SEED) runs TOP in the simulator
ctrl_sim = echo "ctrl: simulator run of $(1)" && $(call sim_run,$(2),$(1),$(3),+seed=$(3))

# Both testbenches in Verilator and in the simulator; the profile store also
# with the RAM macros' models, since its permutations go behind them
ctrl_CMD = $(call ctrl_verilator,tb_ctrl_profile,$(CTRL_PROFILE_TB),21) && \
	$(call ctrl_verilator,tb_ctrl_jobs,$(CTRL_JOBS_TB),22) && \
	$(call ctrl_sim,tb_ctrl_profile,$(CTRL_PROFILE_TB),23) && \
	$(call ctrl_sim,tb_ctrl_profile,$(MACRO_VIEW) $(CTRL_PROFILE_TB),25) && \
	$(call ctrl_sim,tb_ctrl_jobs,$(CTRL_JOBS_TB),24)

.PHONY: test-ctrl

test-ctrl:
	@mkdir -p $(CTRL_BUILD)
	@$(ctrl_CMD)
