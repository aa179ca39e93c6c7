# Heinola-SCPCC build, lint and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD_DIR := build/infra
JOBS ?= $(shell nproc)

# A make that already has a job server passes it on, so nested makes and
# Verilator's C++ builds share its JOBS slots. Only an outermost make opens one.
PARALLEL = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

# Shipped builds as top:filelist
BUILDS := hnl_common_lint_top:lint/hnl_common_lint.f
BUILDS += hnl_engine:rtl/engine/hnl_engine.f
BUILDS += hnl_dma:rtl/dma/hnl_dma.f
BUILDS += hnl_front_end:rtl/fe/hnl_fe.f
BUILDS += hnl_stream_in:rtl/fe/hnl_stream.f
BUILDS += hnl_encoder:rtl/enc/hnl_enc.f
BUILDS += hnl_core:rtl/hnl_core.f
BUILDS += hnl_scpcc_top:rtl/hnl_scpcc_top.f
BUILDS += hnl_scpcc_top_1core:lint/hnl_scpcc_top_1core.f


# Simulation models of the PDK macros. The macro view defines HNL_ASIC_MACROS
# and reads these, while synthesis takes the macros from their Liberty.
MACRO_MODELS := rtl/hnl_macro_models.f
MACRO_MODEL_FILES := $(shell cat $(MACRO_MODELS))
MACRO_CELLS := $(basename $(notdir $(filter-out %/hnl_model_regfile.sv %/hnl_model_sram.sv,\
	$(MACRO_MODEL_FILES))))
MACRO_VIEW := +define+HNL_ASIC_MACROS -f $(MACRO_MODELS)

# Lint
VERILATOR := verilator
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --timing lint/verilator.vlt
SLANG_LINT := slang -q -Werror

VERILATOR_SIM_FLAGS = --binary --timing --assert -Wno-fatal --timescale 1ns/1ps $(PARALLEL) \
	lint/verilator.vlt

# The units' C++ is not optimized, because most unit runs take seconds. A unit
# whose run is long adds VERILATOR_RUN_CXX, which compiles the code that runs
# every cycle with -O1. The core's run then took about 80 s of processor time
# instead of 610 s, and its build about 120 s more.
VERILATOR_UNIT_CXX := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VERILATOR_RUN_CXX := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# $(call verilator_run,NAME,SOURCES,TOP,ARGUMENTS[,OPTIONS]) builds NAME with
# coverage in its own folder and runs it once. The run is both a test and the
# coverage data $(COVERAGE_DIR)/NAME.dat, which VERILATOR_RUNS lists.
VERILATOR_DIR := $(BUILD_DIR)/verilator
verilator_run = mkdir -p $(VERILATOR_DIR)/$(1) $(COVERAGE_DIR) && rm -f $(COVERAGE_DIR)/$(1).dat && \
	echo "$(1): Verilator build" && start=$$(date +%s) && \
	{ $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) $(VERILATOR_UNIT_CXX) $(5) $(2) --top-module $(3) \
		-Mdir $(VERILATOR_DIR)/$(1) > $(VERILATOR_DIR)/$(1)/build.log 2>&1 || \
		{ tail -n 30 $(VERILATOR_DIR)/$(1)/build.log; false; }; } && \
	echo "$(1): built in $$(( $$(date +%s) - start )) s, Verilator run" && \
	$(VERILATOR_DIR)/$(1)/V$(3) +verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat $(4)
VERILATOR_RUNS :=

# A testbench that several runs share is built once, by the rule of its
# $(VERILATOR_DIR)/BUILD/build.result, and each run waits for that result.
# $(call verilator_build,BUILD,SOURCES,TOP[,OPTIONS]) builds it and writes the result.
verilator_build = mkdir -p $(VERILATOR_DIR)/$(1) && rm -f $(VERILATOR_DIR)/$(1)/build.result && \
	echo "$(1): Verilator build" && start=$$(date +%s) && \
	if $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) $(VERILATOR_UNIT_CXX) $(4) $(2) --top-module $(3) \
		-Mdir $(VERILATOR_DIR)/$(1) > $(VERILATOR_DIR)/$(1)/build.log 2>&1; then \
	  echo pass > $(VERILATOR_DIR)/$(1)/build.result; \
	else \
	  echo "exit $$?" > $(VERILATOR_DIR)/$(1)/build.result; tail -n 30 $(VERILATOR_DIR)/$(1)/build.log; \
	fi; \
	echo "$(1): Verilator build $$(cat $(VERILATOR_DIR)/$(1)/build.result), $$(( $$(date +%s) - start )) s"

# $(call verilator_shared_run,BUILD,NAME,TOP,ARGUMENTS) runs the shared build as run NAME,
# which writes the coverage data $(COVERAGE_DIR)/NAME.dat
verilator_shared_run = build=$$(cat $(VERILATOR_DIR)/$(1)/build.result 2>/dev/null || echo missing); \
	if [ "$$build" != pass ]; then echo "$(2): no Verilator build of $(1) ($$build)"; exit 1; fi; \
	mkdir -p $(COVERAGE_DIR) && rm -f $(COVERAGE_DIR)/$(2).dat && \
	echo "$(2): Verilator run of $(1)" && \
	$(VERILATOR_DIR)/$(1)/V$(3) +verilator+coverage+file+$(COVERAGE_DIR)/$(2).dat $(4)

# Tests. Each dv/<unit>/test.mk adds names to TESTS and gives each name a
# command in <name>_CMD. A test passes when its command exits with 0. A test
# can instead name parts in <name>_PARTS: tests of their own, not in TESTS,
# that run in parallel, and the test passes when every part passes.
TESTS :=
TEST_DIR := $(BUILD_DIR)/tests
TEST_TIMEOUT ?= 3600
KNOWN_ISSUES := dv/known_issues.txt

# FIRST_FAILURE=1 ends each simulation at its first error, for runs whose
# verdict alone counts, such as the mutant runs
FIRST_FAILURE ?=
FIRST_FAILURE_PLUSARGS := $(if $(FIRST_FAILURE),+first_failure)

# Tests that take longest, which start first
LONG_TESTS :=

# $(call test_parts,NAME) makes test NAME wait for NAME_PARTS and report them
test_parts = $(eval $(TEST_DIR)/$(1).result: $$($(1)_PARTS:%=$(TEST_DIR)/%.result))$\
	$(eval $(1)_CMD = $$(call parts_passed,$(1)))
parts_passed = failed=0; \
	for part in $($(1)_PARTS); do \
	  result=$$(cat $(TEST_DIR)/$$part.result 2>/dev/null || echo missing); \
	  echo "$(1) part $$part: $$result"; \
	  if [ "$$result" != pass ]; then \
	    failed=$$((failed + 1)); \
	    tail -n 20 $(TEST_DIR)/$$part.log 2>/dev/null | sed 's/^/    /' || true; \
	  fi; \
	done; \
	echo "$(1): $$(( $(words $($(1)_PARTS)) - failed )) parts passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# $(call test_shown,NAME) runs test NAME, then prints the logs of its parts or its own
test_shown = status=0; $(MAKE) test TESTS=$(1) || status=$$?; \
	cat $(foreach name,$(or $($(1)_PARTS),$(1)),$(TEST_DIR)/$(name).log); exit $$status

# The proofs take their job count from JOBS too
FORMAL_JOBS ?= $(JOBS)

include tools/flow.mk
include $(sort $(wildcard dv/*/test.mk))
include dv/model/study.mk syn/synth.mk pnr/pnr.mk
include formal/formal.mk dv/coverage/coverage.mk

TEST_PARTS := $(sort $(foreach name,$(TESTS),$($(name)_PARTS)))

.PHONY: ci ci-runs ci-low-priority ci-other-runs lint lint-runs lint-summary elab elab-runs elab-summary \
	test test-summary synth clean help list-tests list-parts run-tests FORCE

help:
	@echo "make ci       lint, elab, mutants, formal, coverage and test, as CI runs them"
	@echo "make formal   the ordering proofs of the job manager and the DMA"
	@echo "make lint     Verilator and slang on every build, both views"
	@echo "make elab     synthesis elaboration check on every build, both views"
	@echo "make test     every test in TESTS (TESTS='a b' for some)"
	@echo "make coverage line, branch and cover-point coverage of the Verilator runs"
	@echo "make synth    full-size synthesis at the slow corner (SYNTH_TOPS=units for each unit)"
	@echo "make pnr      layout of every unit at both corners, with the equivalence check"
	@echo "make study-fixed, make study-et, make study-taps: the model studies"
	@echo "make list-tests, make list-parts, make clean"
	@echo "JOBS=n (the processor count by default) sets how many jobs run at once"

# Units whose share of the mutant table runs in CI: each joined when its own tests passed
MUTANT_UNITS := engine core ctrl dma fe enc

# $(call check_run,LABEL,STEM,COMMAND) runs COMMAND into STEM.log and writes
# STEM.result, and never fails itself
check_run = if ( $(3) ) > $(2).log 2>&1; then \
	  echo pass > $(2).result; echo "$(1): pass"; \
	else \
	  echo "exit $$?" > $(2).result; cat $(2).log; echo "$(1): FAIL"; \
	fi

# $(call tally,STEP,RESULT_FILES) names each run that did not pass, counts
# them and fails if there is one
tally = failed=0; \
	for file in $(2); do \
	  result=$$(cat $$file 2>/dev/null || echo missing); \
	  if [ "$$result" != pass ]; then \
	    failed=$$((failed + 1)); echo "$(1) $$(basename $$file .result): $$result"; \
	  fi; \
	done; \
	echo "$(1): $$(( $(words $(2)) - failed )) of $(words $(2)) passed"; \
	[ $$failed -eq 0 ]

# Every step of CI runs under one job server, the longest runs first. Each
# step then reports in turn, and the tests come last, so that their count is
# the last line. A failed step never stops the others.
ci:
	@rm -f $(BUILD_DIR)/formal.result $(MUTANT_DIR)/run.result $(MUTANT_PROOFS:%=$(MUTANT_PROOF_DIR)/%.result) \
		$(LINT_RUNS:%=$(LINT_DIR)/%.result) $(ELAB_RUNS:%=$(ELAB_DIR)/%.result) \
		$(TESTS:%=$(TEST_DIR)/%.result) $(TEST_PARTS:%=$(TEST_DIR)/%.result)
	@start=$$(date +%s); \
	$(MAKE) $(PARALLEL) -k ci-runs || echo "ci: a run stopped make"; \
	echo "ci: runs took $$(( $$(date +%s) - start )) s"
	@status=0; \
	$(MAKE) lint-summary || status=1; \
	$(MAKE) elab-summary || status=1; \
	$(MAKE) mutants-summary || status=1; \
	$(MAKE) mutant-proofs-summary || status=1; \
	formal=$$(cat $(BUILD_DIR)/formal.result 2>/dev/null || echo missing); \
	echo "formal: $$formal (log $(BUILD_DIR)/formal.log)"; \
	[ "$$formal" = pass ] || status=1; \
	$(MAKE) coverage-report || status=1; \
	$(MAKE) test-summary || status=1; \
	exit $$status

# The proofs have wall-clock limits, so they keep the normal priority and the
# other runs take a lower one. A proof then runs about as fast as it would
# alone, and the other runs take the processors that the proofs leave.
ci-runs: $(BUILD_DIR)/formal.result ci-low-priority

ci-low-priority:
	@nice -n 10 $(MAKE) -k ci-other-runs

ci-other-runs: $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(filter $(TESTS),$(LONG_TESTS)))) \
	mutants-runs mutant-proof-runs run-tests lint-runs elab-runs

# The proofs as one step of CI, with their own report kept in the log
$(BUILD_DIR)/formal.result: FORCE
	@if $(MAKE) formal 2>&1 | tee $(BUILD_DIR)/formal.log; then echo pass > $@; else echo fail > $@; fi

# Lint and elaboration, one run per build, view and tool, as TOP.VIEW.TOOL
BUILD_TOPS := $(foreach build,$(BUILDS),$(firstword $(subst :, ,$(build))))
VIEWS := register macro
LINT_DIR := $(BUILD_DIR)/lint
LINT_RUNS := $(foreach top,$(BUILD_TOPS),$(foreach view,$(VIEWS),$(top).$(view).verilator $(top).$(view).slang))
ELAB_DIR := $(BUILD_DIR)/elab
ELAB_RUNS := $(foreach top,$(BUILD_TOPS),$(foreach view,$(VIEWS),$(top).$(view)))

comma := ,
run_top = $(word 1,$(subst ., ,$(1)))
run_view = $(word 2,$(subst ., ,$(1)))
run_tool = $(word 3,$(subst ., ,$(1)))
build_list = $(patsubst $(1):%,%,$(filter $(1):%,$(BUILDS)))

LINT_VIEW_register :=
LINT_VIEW_macro = $(MACRO_VIEW)
ELAB_VIEW_register :=
ELAB_VIEW_macro = $(ELAB_MACRO_VIEW)

# $(call lint_TOOL,TOP,VIEW_OPTIONS,FILELIST)
lint_verilator = $(VERILATOR_LINT) $(2) -f $(3) --top-module $(1)
lint_slang = $(SLANG_LINT) $(2) -f $(3) --top $(1)

lint:
	@$(MAKE) $(PARALLEL) lint-runs
	@$(MAKE) lint-summary

lint-runs: $(LINT_RUNS:%=$(LINT_DIR)/%.result)

lint-summary:
	@$(call tally,lint,$(LINT_RUNS:%=$(LINT_DIR)/%.result))

$(LINT_DIR)/%.result: FORCE
	@mkdir -p $(LINT_DIR)
	@$(call check_run,lint $(call run_top,$*) ($(call run_view,$*) view$(comma) $(call run_tool,$*)),$\
		$(LINT_DIR)/$*,$(call lint_$(call run_tool,$*),$(call run_top,$*),$\
		$(LINT_VIEW_$(call run_view,$*)),$(call build_list,$(call run_top,$*))))

elab:
	@$(MAKE) $(PARALLEL) elab-runs
	@$(MAKE) elab-summary

elab-runs: $(ELAB_RUNS:%=$(ELAB_DIR)/%.result)

elab-summary:
	@$(call tally,elab,$(ELAB_RUNS:%=$(ELAB_DIR)/%.result))

$(ELAB_DIR)/%.result: FORCE
	@mkdir -p $(ELAB_DIR)
	@$(call check_run,elab $(call run_top,$*) ($(call run_view,$*) view),$(ELAB_DIR)/$*,$\
		$(call elab_run,$(call run_top,$*),$(call build_list,$(call run_top,$*)),$\
		$(ELAB_VIEW_$(call run_view,$*)),$(ELAB_DIR)/$*.json))

list-tests:
	@for name in $(TESTS); do echo $$name; done

list-parts:
	@for name in $(TEST_PARTS); do echo $$name; done

# Each test writes its log and a result file, and never stops make itself
test:
	@if [ -z "$(strip $(TESTS))" ]; then echo "no tests listed"; echo "0 passed, 1 failed"; exit 1; fi
	@if [ ! -f $(KNOWN_ISSUES) ]; then echo "$(KNOWN_ISSUES) is missing"; exit 1; fi
	@rm -f $(TESTS:%=$(TEST_DIR)/%.result) $(TEST_PARTS:%=$(TEST_DIR)/%.result)
	@$(MAKE) $(PARALLEL) run-tests
	@$(MAKE) test-summary

test-summary:
	@if [ ! -f $(KNOWN_ISSUES) ]; then echo "$(KNOWN_ISSUES) is missing"; exit 1; fi
	@passed=0; failed=0; known=0; \
	for name in $(TESTS); do \
	  result=$$(cat $(TEST_DIR)/$$name.result 2>/dev/null || echo missing); \
	  reason=$$(awk -v name="$$name" '$$1 == name { $$1 = ""; sub(/^ +/, ""); print; exit }' \
	    $(KNOWN_ISSUES)); \
	  if [ "$$result" = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ -n "$$reason" ]; then echo "$$name passes but is listed as a known issue"; fi; \
	  elif [ -n "$$reason" ]; then \
	    known=$$((known + 1)); \
	    echo "$$name: known issue ($$reason)"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "$$name: FAIL ($$result), last lines of $(TEST_DIR)/$$name.log:"; \
	    tail -n 20 $(TEST_DIR)/$$name.log 2>/dev/null | sed 's/^/    /' || true; \
	  fi; \
	done; \
	echo "$$known known issues"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(shell mkdir -p $(TEST_DIR))

run-tests: $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(filter $(TESTS),$(LONG_TESTS)) \
	$(filter-out $(LONG_TESTS),$(TESTS))))

$(TEST_DIR)/%.result: FORCE
	$(file > $(TEST_DIR)/$*.sh,$($*_CMD))
	@rm -f $@
	@echo "test $*: started"
	@start=$$(date +%s); \
	$(if $(strip $($*_CMD)),\
	if timeout $(TEST_TIMEOUT) bash -eo pipefail $(TEST_DIR)/$*.sh > $(TEST_DIR)/$*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "exit $$?" > $@; \
	fi,\
	echo "no command in $*_CMD" > $(TEST_DIR)/$*.log; echo "no command" > $@); \
	echo "test $*: $$(cat $@) ($$(( $$(date +%s) - start )) s)"

FORCE:

clean:
	rm -rf build
