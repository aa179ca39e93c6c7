# Simulation, elaboration and synthesis commands

# Simulator
SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps

# $(call sim_run,SOURCES,TOP,SEED,PLUSARGS)
sim_run = $(SIM) $(SIM_FLAGS) $(1) --top $(2) --seed $(3) $(4)

# $(call sim_random_state,SEED,MODULE) starts MODULE from a random two-state value
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# Elaboration check: latches, loops, undriven and multiply driven nets are
# refused. The clock gate is a black box because its latch is intended.
ELAB := gatesyn
ELAB_RULES := --rules chip --no-latches --blackbox hnl_clock_gate
ELAB_MACRO_VIEW := -D HNL_ASIC_MACROS \
	$(foreach file,$(MACRO_MODEL_FILES),--ours $(file)) \
	$(foreach cell,$(MACRO_CELLS),--blackbox $(cell))

# The run record, not the exit code alone, decides: its end must be pass.
# $(call elab_run,TOP,FILELIST,VIEW,RECORD)
elab_run = rm -f $(4) && \
	$(ELAB) --run-record $(4) lint --top $(1) $(ELAB_RULES) $(3) -f $(2) && \
	python3 -c 'import json, sys; record = json.load(open(sys.argv[1])); \
	sys.exit(0 if record["end"] == "pass" and record["exit_code"] == 0 else 1)' $(4)

# Full-size synthesis at the slow corner with the macros' own Liberty
SYNTH := gatesyn
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYNTH_LIBS := \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(foreach cell,$(filter fake%,$(MACRO_CELLS)),$(SYNTH_LIB_DIR)/$(cell).lib)

# $(call synth_run,TOP,FILELIST,OUTPUT_DIR)
synth_run = mkdir -p $(3) && rm -f $(3)/run.json && \
	$(SYNTH) --run-record $(3)/run.json tools/synth.tcl $(1) $(2) $(3) syn/constraints.sdc \
		$(JOBS) $(SYNTH_LIBS) && \
	python3 -c 'import json, sys; record = json.load(open(sys.argv[1])); \
	sys.exit(0 if record["end"] == "pass" and record["exit_code"] == 0 else 1)' $(3)/run.json && \
	python3 -c 'import sys; words = open(sys.argv[1]).read().split(); \
	slack = float(words[words.index("slack") + 1]); print("worst setup slack", slack, "ps"); \
	sys.exit(0 if slack >= 0 else 1)' $(3)/worst_slack.rpt
