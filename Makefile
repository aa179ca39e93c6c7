# Heinola-SCPCC build, lint and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD_DIR := build/infra
JOBS ?= $(shell nproc)

# Shipped builds as top:filelist
BUILDS := hnl_common_lint_top:lint/hnl_common_lint.f
BUILDS += hnl_engine:rtl/engine/hnl_engine.f
BUILDS += hnl_dma:rtl/dma/hnl_dma.f
BUILDS += hnl_front_end:rtl/fe/hnl_fe.f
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

# $(call verilator_run,NAME,SOURCES,TOP,SEED,PLUSARGS) builds in its own folder, then runs
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal --timescale 1ns/1ps -j $(JOBS) \
	lint/verilator.vlt
verilator_run = mkdir -p $(BUILD_DIR)/verilator/$(1) && \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(2) --top-module $(3) -Mdir $(BUILD_DIR)/verilator/$(1) && \
	$(BUILD_DIR)/verilator/$(1)/V$(3) +verilator+seed+$(4) $(5)

# Tests. Each dv/<unit>/test.mk adds names to TESTS and gives each name a
# command in <name>_CMD. A test passes when its command exits with 0.
TESTS :=
TEST_DIR := $(BUILD_DIR)/tests
TEST_JOBS ?= $(JOBS)
TEST_TIMEOUT ?= 3600
KNOWN_ISSUES := dv/known_issues.txt

include tools/flow.mk
include $(sort $(wildcard dv/*/test.mk))
include dv/model/study.mk syn/synth.mk pnr/pnr.mk
include formal/formal.mk dv/coverage/coverage.mk

.PHONY: ci lint test elab synth clean help list-tests run-tests FORCE

help:
	@echo "make ci       lint, elab, mutants, formal, coverage and test, as CI runs them"
	@echo "make formal   the ordering proofs of the job manager and the DMA"
	@echo "make lint     Verilator and slang on every build, both views"
	@echo "make elab     synthesis elaboration check on every build, both views"
	@echo "make test     every test in TESTS (TESTS='a b' for some)"
	@echo "make coverage line, branch and cover-point coverage of the Verilator runs"
	@echo "make synth    full-size synthesis at the slow corner (SYNTH_TOPS=units for each unit)"
	@echo "make pnr      layout of one core at both corners, with the equivalence check"
	@echo "make study-fixed, make study-et, make study-taps: the model studies"
	@echo "make list-tests, make clean"

# Units whose share of the mutant table runs in CI: each joined when its own tests passed
MUTANT_UNITS := engine core ctrl dma fe enc

# Run every check even after a failure, and fail at the end. The tests run last, so
# their closing count is the last line.
ci:
	@status=0; \
	$(MAKE) lint || status=1; \
	$(MAKE) elab || status=1; \
	$(MAKE) mutants || status=1; \
	$(MAKE) mutant-proofs || status=1; \
	$(MAKE) formal || status=1; \
	$(MAKE) coverage || status=1; \
	$(MAKE) test || status=1; \
	exit $$status

lint:
	@failed=0; \
	for build in $(BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  for view in register macro; do \
	    if [ $$view = macro ]; then extra="$(MACRO_VIEW)"; else extra=""; fi; \
	    for tool in verilator slang; do \
	      if [ $$tool = verilator ]; then \
	        command="$(VERILATOR_LINT) $$extra -f $$list --top-module $$top"; \
	      else \
	        command="$(SLANG_LINT) $$extra -f $$list --top $$top"; \
	      fi; \
	      if $$command > $(BUILD_DIR)/lint.log 2>&1; then \
	        echo "lint $$top ($$view view, $$tool): pass"; \
	      else \
	        cat $(BUILD_DIR)/lint.log; \
	        echo "lint $$top ($$view view, $$tool): FAIL"; \
	        failed=$$((failed + 1)); \
	      fi; \
	    done; \
	  done; \
	done; \
	[ $$failed -eq 0 ]

elab:
	@failed=0; \
	for build in $(BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  for view in register macro; do \
	    record=$(BUILD_DIR)/elab_$${top}_$$view.json; \
	    if [ $$view = macro ]; then \
	      ok=0; ( $(call elab_run,$$top,$$list,$(ELAB_MACRO_VIEW),$$record) ) \
	        > $(BUILD_DIR)/elab.log 2>&1 || ok=1; \
	    else \
	      ok=0; ( $(call elab_run,$$top,$$list,,$$record) ) > $(BUILD_DIR)/elab.log 2>&1 || ok=1; \
	    fi; \
	    if [ $$ok -eq 0 ]; then \
	      echo "elab $$top ($$view view): pass"; \
	    else \
	      cat $(BUILD_DIR)/elab.log; \
	      echo "elab $$top ($$view view): FAIL"; \
	      failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	[ $$failed -eq 0 ]

list-tests:
	@for name in $(TESTS); do echo $$name; done

# Each test writes its log and a result file, and never stops make itself
test:
	@if [ -z "$(strip $(TESTS))" ]; then echo "no tests listed"; echo "0 passed, 1 failed"; exit 1; fi
	@if [ ! -f $(KNOWN_ISSUES) ]; then echo "$(KNOWN_ISSUES) is missing"; exit 1; fi
	@rm -f $(TESTS:%=$(TEST_DIR)/%.result)
	@$(MAKE) -j $(TEST_JOBS) run-tests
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

run-tests: $(TESTS:%=$(TEST_DIR)/%.result)

$(TEST_DIR)/%.result: FORCE
	$(file > $(TEST_DIR)/$*.sh,$($*_CMD))
	@echo "test $*: started"
	@$(if $(strip $($*_CMD)),\
	if timeout $(TEST_TIMEOUT) bash -eo pipefail $(TEST_DIR)/$*.sh > $(TEST_DIR)/$*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "exit $$?" > $@; \
	fi,\
	echo "no command in $*_CMD" > $(TEST_DIR)/$*.log; echo "no command" > $@)
	@echo "test $*: $$(cat $@)"

FORCE:

clean:
	rm -rf build
