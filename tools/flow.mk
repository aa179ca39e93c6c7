# Simulation, elaboration and synthesis commands

# Simulator. Each run holds one job slot of make, so it simulates on one
# thread, because a thread for each processor cost the turnover case two thirds
# more processor time and was no faster. A second thread that recompiles the
# design for the whole run (--build-threads 1) about doubled the processor time
# of a top-level case of a minute, but a run of three minutes took a fifth more
# without it, so only runs with LONG_RUN set keep it. Runs of one build share
# their compiled designs in SIM_CACHE, keyed by the design and options, so that
# a changed source is compiled again and runs that start together on a cold
# cache wait for one compile. A run ends at its 50th error, as the top-level
# Verilator runs do, because a fault that stops progress can otherwise fill the
# log with the same assertion for millions of cycles. The run fails either way.
# With FIRST_FAILURE set it ends at its first error.
SIM := poppy sim
SIM_CACHE ?= build/sim_cache
SIM_FLAGS := --timescale 1ns/1ps --threads 1 --repeat --cache $(SIM_CACHE)

# Netlists run with the cell models untimed
SIM_NETLIST_FLAGS := -nospecify

# $(call sim_run,SOURCES,TOP,SEED,PLUSARGS)
sim_run = $(SIM) $(SIM_FLAGS) --build-threads $(if $(LONG_RUN),1,0) \
	--stop-after-errors $(if $(FIRST_FAILURE),1,50) $(1) --top $(2) --seed $(3) $(4) $(FIRST_FAILURE_PLUSARGS)

# $(call sim_parameter,NAME,VALUE) sets a parameter of the top
sim_parameter = -G$(1)=$(2)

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

# Summary checks of each run, set by the caller
SYNTH_SUMMARY_FLAGS ?=

# Clock gates on register enables, for a power check only: set to 1. A run that
# writes stages for the layout and the equivalence check never gates.
SYNTH_CLOCK_GATING ?= 0

# The synthesis log goes to the output folder, and the run passes only if its
# record ends in pass and the summary finds every section and no miss.
# $(call synth_run,TOP,FILELIST,OUTPUT_DIR[,STAGES_DIR])
synth_run = mkdir -p $(3) && rm -f $(3)/run.json $(3)/report.txt $(3)/registers.txt && \
	{ SYNTH_CLOCK_GATING=$(if $(4),0,$(SYNTH_CLOCK_GATING)) \
		$(SYNTH) --run-record $(3)/run.json tools/synth.tcl $(1) $(2) $(3) syn/constraints.sdc \
		$(JOBS) $(or $(4),-) $(SYNTH_LIBS) > $(3)/synth.log 2>&1 || true; } && \
	python3 tools/synth_report.py --top $(1) --output-dir $(3) $(SYNTH_SUMMARY_FLAGS)

# Equivalence reference: the RTL as word-level cells, macros and the clock
# gate cell kept as library cells
# $(call eq_reference,TOP,FILELIST,OUTPUT_FILE)
eq_reference = mkdir -p $(dir $(3)) && rm -f $(3).run.json && \
	$(SYNTH) --run-record $(3).run.json ref --top $(1) -D HNL_ASIC_MACROS -f $(2) \
		$(foreach lib,$(SYNTH_LIBS),--lib $(lib)) --findings $(3).findings -o $(3) \
		> $(3).log 2>&1 && \
	python3 -c 'import json, sys; record = json.load(open(sys.argv[1])); \
	sys.exit(0 if record["end"] == "pass" and record["exit_code"] == 0 else 1)' $(3).run.json

# Equivalence of a netlist with the reference; only exit code 0 passes
EQCHECK := eqcheck
# $(call eq_run,TOP,REFERENCE,NETLIST,STAGES_DIR,WORK_DIR)
eq_run = python3 tools/eqcheck_run.py --top $(1) --reference $(2) --netlist $(3) \
	--stages $(4) --work-dir $(5) --clock i_clk --threads $(JOBS) --eqcheck $(EQCHECK) \
	$(foreach lib,$(SYNTH_LIBS),--lib $(lib))

# Layout: the stock OpenROAD flow, with laypnr taking openroad's place. The
# flow's own make must not see this make's flags or job server. A hook at
# the start of each step has the port clock of the constraints follow the
# tree's latency, so port budgets count from the clock at the registers; the
# flow's own switch for this is cleared with the other variables of a step.
# The hook before macro placement keeps every macro's full halo, an option that
# laypnr's macro placer has and OpenROAD's lacks.
PNR_EXE := $(shell command -v laypnr)
PNR_HOOK := $(abspath tools/pnr_align_clocks.tcl)
PNR_HOOK_STEPS := FLOORPLAN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT GLOBAL_PLACE RESIZE \
	DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL \
	DENSITY_FILL FINAL_REPORT SIGNOFF
PNR_TOOL_VARIABLES := $(foreach step,$(PNR_HOOK_STEPS),PRE_$(step)_TCL=$(PNR_HOOK)) \
	PRE_MACRO_PLACE_TCL=$(abspath tools/pnr_macro_halo.tcl)
# $(call pnr_run,CONFIG,WORK_DIR,TARGETS,VARIABLES)
pnr_run = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
	make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
		OPENROAD_EXE=$(PNR_EXE) $(PNR_TOOL_VARIABLES) $(4) $(3)

# Mutant proofs: synthesis whose run record must end in pass, with timing not
# judged, and equivalence of two netlists of one top. The inputs go one folder
# below the working folder as real files, and only exit code 0 passes.
EQ_PAIR_WALL ?= 1800
EQ_PAIR_strict := --paired
EQ_PAIR_reset := --mode reset --reset i_rst_n=0 --reset-cycles 1
# $(call synth_proof_run,TOP,FILELIST,OUTPUT_DIR)
synth_proof_run = mkdir -p $(3) && rm -f $(3)/run.json && \
	{ $(SYNTH) --run-record $(3)/run.json tools/synth.tcl $(1) $(2) $(3) syn/constraints.sdc \
		$(JOBS) - $(SYNTH_LIBS) > $(3)/synth.log 2>&1 || true; } && \
	python3 -c 'import json, sys; record = json.load(open(sys.argv[1])); print(record["native"]); \
	sys.exit(0 if record["end"] == "pass" and record["exit_code"] == 0 else 1)' $(3)/run.json
# $(call synth_boxed_run,TOP,FILELIST,OUTPUT_DIR,MODULES) keeps the modules as
# black boxes and adds their ports to the netlist, so that a check compares
# them at their pins
synth_boxed_run = mkdir -p $(3) && rm -f $(3)/run.json $(3)/ref.run.json && \
	$(SYNTH) --run-record $(3)/run.json --top $(1) -D HNL_ASIC_MACROS -f $(2) \
		$(foreach lib,$(SYNTH_LIBS),--lib $(lib)) --sdc syn/constraints.sdc \
		$(foreach module,$(4),--blackbox $(module)) -o $(3)/body.v > $(3)/synth.log 2>&1 && \
	$(SYNTH) --run-record $(3)/ref.run.json ref --top $(1) -D HNL_ASIC_MACROS -f $(2) \
		$(foreach lib,$(SYNTH_LIBS),--lib $(lib)) $(foreach module,$(4),--blackbox $(module)) \
		-o $(3)/ref.v > $(3)/ref.log 2>&1 && \
	python3 -c 'import json, sys; records = [json.load(open(path)) for path in sys.argv[1:]]; \
	print(records[0]["native"]); \
	sys.exit(0 if all(r["end"] == "pass" and r["exit_code"] == 0 for r in records) else 1)' \
		$(3)/run.json $(3)/ref.run.json && \
	cat $(3)/body.v $(3)/ref.v.boxes > $(3)/$(1).v
# $(call eq_pair_run,TOP,GOLDEN_NETLIST,CANDIDATE_NETLIST,WORK_DIR,strict|reset)
eq_pair_run = rm -rf $(4) && mkdir -p $(4)/in && cp $(2) $(4)/in/golden.v && cp $(3) $(4)/in/candidate.v && \
	cd $(4) && $(EQCHECK) in/golden.v in/candidate.v --top $(1) $(EQ_PAIR_$(5)) --clock i_clk \
		$(foreach lib,$(SYNTH_LIBS),--lib $(lib)) --threads $(JOBS) --wall $(EQ_PAIR_WALL) \
		--report report.json --log eqcheck.log
