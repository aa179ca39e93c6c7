# Line, branch and cover-point coverage

COVERAGE_DIR := build/coverage
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_LIMIT ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_POINTS := dv/coverage/cover_points.txt

# Several builds run at once, so each compiles its C++ with two jobs, and the
# top level, which takes longest, with four. Loops of more than four passes
# stay loops and the C++ is not optimized, as in the top-level test, to keep
# the builds short. Neither changes what is simulated.
COVERAGE_FLAGS := --coverage-line --coverage-user -j 2 --unroll-count 4 -fno-dfg
COVERAGE_FAST := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Unit builds, each run once: NAME:TOP. Their sources, build options and run
# arguments follow. A run writes NAME.dat.
COVERAGE_UNITS := ram:ram_tb ram_macros:ram_tb fifo:fifo_tb core:tb_core \
	ctrl_profile:tb_ctrl_profile ctrl_jobs:tb_ctrl_jobs dma:tb_dma enc:enc_tb \
	engine:tb fe:tb_fe
COVERAGE_UNIT_NAMES := $(foreach unit,$(COVERAGE_UNITS),$(firstword $(subst :, ,$(unit))))
coverage_top = $(word 2,$(subst :, ,$(filter $(1):%,$(COVERAGE_UNITS))))

ram_COV_SOURCES = $(RAM_TB)
ram_macros_COV_SOURCES = $(MACRO_VIEW) $(RAM_TB)
fifo_COV_SOURCES = $(FIFO_TB)
core_COV_SOURCES = $(CORE_TB) -f dv/core/core_cover.f
ctrl_profile_COV_SOURCES = $(CTRL_PROFILE_TB) -f dv/ctrl/ctrl_cover.f
ctrl_jobs_COV_SOURCES = $(CTRL_JOBS_TB) -f dv/ctrl/ctrl_cover.f
dma_COV_SOURCES = $(DMA_TB) -f dv/dma/dma_cover.f
enc_COV_SOURCES = $(ENC_TB)
engine_COV_SOURCES = $(ENGINE_TB)
fe_COV_SOURCES = $(FE_TB) -f dv/dma/dma_cover.f

core_COV_OPTIONS = -Wno-lint -Wno-style

core_COV_PREPARE = python3 dv/core/gen_core_case.py --out $(COVERAGE_DIR)/core/cases
enc_COV_PREPARE = python3 dv/enc/gen_enc_case.py --out $(COVERAGE_DIR)/enc/cases
engine_COV_PREPARE = python3 dv/engine/gen_vectors.py --out $(COVERAGE_DIR)/engine/vectors
fe_COV_PREPARE = python3 dv/fe/gen_fe_cases.py --seed 1 --out $(COVERAGE_DIR)/fe/cases.txt && \
	python3 dv/fe/gen_fe_cases.py --seed 2 --rounds 1 --throughput \
		--out $(COVERAGE_DIR)/fe/throughput.txt

ram_COV_ARGS = +verilator+seed+3
ram_macros_COV_ARGS = +verilator+seed+4
fifo_COV_ARGS = +verilator+seed+6
core_COV_ARGS = +verilator+seed+1 +cases=$(COVERAGE_DIR)/core/cases
ctrl_profile_COV_ARGS = +verilator+seed+21 +seed=21
ctrl_jobs_COV_ARGS = +verilator+seed+22 +seed=22
dma_COV_ARGS = +seed=1
enc_COV_ARGS = +verilator+seed+11 +cases=$(COVERAGE_DIR)/enc/cases/list.txt
engine_COV_ARGS = +verilator+seed+11 +verilator+error+limit+1000 \
	+cases=$(COVERAGE_DIR)/engine/vectors/cases.txt
fe_COV_ARGS = +seed=1 +cases=$(COVERAGE_DIR)/fe/cases.txt \
	+throughput=$(COVERAGE_DIR)/fe/throughput.txt

# The top level is built once, with the core count of the top-level test, and
# runs every case of that test
COVERAGE_TOP_SOURCES = $(TOP_TB) -f dv/top/top_cover.f
COVERAGE_TOP_CASES = $(TOP_CASES)

COVERAGE_RUNS = $(COVERAGE_UNIT_NAMES) $(COVERAGE_TOP_CASES:%=top_%)

# $(call coverage_build,NAME,TOP,SOURCES,OPTIONS) builds into NAME/obj
coverage_build = mkdir -p $(COVERAGE_DIR)/$(1) && \
	echo "coverage $(1): Verilator build" && \
	{ $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) $(COVERAGE_FAST) $(4) $(3) \
		--top-module $(2) -Mdir $(COVERAGE_DIR)/$(1)/obj > $(COVERAGE_DIR)/$(1)/build.log 2>&1 || \
		{ tail -n 30 $(COVERAGE_DIR)/$(1)/build.log; false; }; }

.PHONY: coverage coverage-runs coverage-report

coverage:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_DIR)/*.dat $(COVERAGE_DIR)/*.result $(COVERAGE_DIR)/top.built
	@start=$$(date +%s); \
	$(MAKE) -j $(COVERAGE_JOBS) coverage-runs || true; \
	echo "coverage: runs took $$(( $$(date +%s) - start )) s"
	@$(MAKE) coverage-report

coverage-report:
	@python3 dv/coverage/coverage_report.py --out $(COVERAGE_DIR) \
		--exclusions $(COVERAGE_EXCLUSIONS) --points $(COVERAGE_POINTS) \
		--known-issues $(KNOWN_ISSUES) --limit $(COVERAGE_LIMIT) \
		$(foreach run,$(COVERAGE_RUNS),--run $(run))

# The top-level build is the longest, so it starts first
coverage-runs: $(COVERAGE_DIR)/top.built $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/%.result)

# Unit runs: prepare, build, run
$(COVERAGE_UNIT_NAMES:%=$(COVERAGE_DIR)/%.result): $(COVERAGE_DIR)/%.result: FORCE
	@echo "coverage $*: started"
	@mkdir -p $(COVERAGE_DIR)/$*
	@if ( $(if $($*_COV_PREPARE),echo "coverage $*: writing cases" && $($*_COV_PREPARE) &&) \
	  $(call coverage_build,$*,$(call coverage_top,$*),$($*_COV_SOURCES),$($*_COV_OPTIONS)) && \
	  echo "coverage $*: run" && \
	  timeout $(TEST_TIMEOUT) $(COVERAGE_DIR)/$*/obj/V$(call coverage_top,$*) \
	    +verilator+coverage+file+$(COVERAGE_DIR)/$*.dat $($*_COV_ARGS) ) \
	  > $(COVERAGE_DIR)/$*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "exit $$?" > $@; \
	fi
	@echo "coverage $*: $$(cat $@)"

# Top level: one build, then each case with the top-level checker
$(COVERAGE_DIR)/top.built:
	@echo "coverage top: writing cases and building"
	@mkdir -p $(COVERAGE_DIR)/top
	@if ( python3 dv/top/gen_top_case.py --out $(COVERAGE_DIR)/top --cores $(TOP_CORES) \
	    $(COVERAGE_TOP_CASES) && \
	  $(call coverage_build,top,hnl_top_tb,$(COVERAGE_TOP_SOURCES),$(TOP_VERILATOR_FLAGS) -GCORES=$(TOP_CORES) -j 4) ) \
	  > $(COVERAGE_DIR)/top.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "exit $$?" > $@; \
	fi
	@echo "coverage top build: $$(cat $@)"

$(COVERAGE_TOP_CASES:%=$(COVERAGE_DIR)/top_%.result): $(COVERAGE_DIR)/top_%.result: \
		$(COVERAGE_DIR)/top.built FORCE
	@echo "coverage top_$*: started"
	@if [ "$$(cat $(COVERAGE_DIR)/top.built)" != pass ]; then \
	  echo "no build" > $@; \
	elif ( timeout $(TEST_TIMEOUT) $(COVERAGE_DIR)/top/obj/Vhnl_top_tb \
	    +verilator+coverage+file+$(COVERAGE_DIR)/top_$*.dat \
	    +case_dir=$(COVERAGE_DIR)/top/$* +case=$* \
	    +observed=$(COVERAGE_DIR)/top/$*/observed.txt +verilator+seed+31 +verilator+error+limit+50 && \
	  $(TOP_CHECK) $(COVERAGE_DIR)/top/$* --observed $(COVERAGE_DIR)/top/$*/observed.txt ) \
	  > $(COVERAGE_DIR)/top_$*.log 2>&1 && ! grep -q '%Error' $(COVERAGE_DIR)/top_$*.log; then \
	  echo pass > $@; \
	else \
	  echo "failed" > $@; \
	fi
	@echo "coverage top_$*: $$(cat $@)"
