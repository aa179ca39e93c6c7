# Full-size synthesis, outside CI

# A run with clock gates, a power check only, has a folder of its own
SYNTH_DIR := $(if $(filter 1,$(SYNTH_CLOCK_GATING)),build/syn_gated,build/syn)

# File list of each build. Units without a list of their own are read from
# the top's list.
SYNTH_TOP := hnl_scpcc_top
SYNTH_CONTROL_UNITS := hnl_regs hnl_profile_store hnl_job_mgr hnl_power_ctrl
SYNTH_UNITS := hnl_engine hnl_core hnl_dma hnl_front_end hnl_encoder $(SYNTH_CONTROL_UNITS)

SYNTH_LIST_hnl_scpcc_top := rtl/hnl_scpcc_top.f
SYNTH_LIST_hnl_scpcc_top_1core := lint/hnl_scpcc_top_1core.f
SYNTH_LIST_hnl_core := rtl/hnl_core.f
SYNTH_LIST_hnl_engine := rtl/engine/hnl_engine.f
SYNTH_LIST_hnl_dma := rtl/dma/hnl_dma.f
SYNTH_LIST_hnl_front_end := rtl/fe/hnl_fe.f
SYNTH_LIST_hnl_encoder := rtl/enc/hnl_enc.f
SYNTH_LIST_hnl_stream_in := rtl/fe/hnl_stream.f
$(foreach unit,$(SYNTH_CONTROL_UNITS),$(eval SYNTH_LIST_$(unit) := rtl/hnl_scpcc_top.f))

# Builds to run: top names, or "units" for every unit
SYNTH_TOPS ?= $(SYNTH_TOP)
synth_selected = $(patsubst units,$(SYNTH_UNITS),$(SYNTH_TOPS))

# Each core instance must hold the macros of the budget table in the
# architecture guide, memory by memory, and the memories outside the cores
# must match the guide's second table. A unit build is checked against the
# rows under its instance in the top.
SYNTH_UNIT_PATHS := hnl_front_end=u_front_end hnl_dma=u_dma hnl_encoder=u_encoder \
	hnl_profile_store=u_profile_store hnl_job_mgr=u_job_mgr hnl_regs=u_regs \
	hnl_power_ctrl=u_power_ctrl
SYNTH_SUMMARY_FLAGS := --core-top hnl_core --core-prefix g_core --cores-top $(SYNTH_TOP) \
	--macro-budget doc/architecture.rst --outside-budget doc/architecture.rst \
	$(foreach pair,$(SYNTH_UNIT_PATHS),--unit-path $(pair)) \
	--top-wrapper hnl_scpcc_top_1core=u_top

.PHONY: synth

# Run every selected build, then fail if any run failed
synth:
	@failed=""; \
	$(foreach top,$(synth_selected),$(if $(SYNTH_LIST_$(top)),\
	echo "synth $(top): started"; \
	if $(call synth_run,$(top),$(SYNTH_LIST_$(top)),$(SYNTH_DIR)/$(top)); then \
	  echo "synth $(top): pass (report in $(SYNTH_DIR)/$(top)/report.txt)"; \
	else \
	  echo "synth $(top): FAIL (log in $(SYNTH_DIR)/$(top)/synth.log)"; \
	  failed="$$failed $(top)"; \
	fi;,\
	echo "synth $(top): no such build"; failed="$$failed $(top)";)) \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi

include syn/netlist.mk
