# Line, branch and cover-point coverage

COVERAGE_DIR := build/coverage
COVERAGE_LIMIT ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_POINTS := dv/coverage/cover_points.txt

# Every Verilator run of the tests is built with coverage and writes
# COVERAGE_DIR/NAME.dat, so coverage needs no builds or runs of its own. Loops
# of more than four passes stay loops, to keep the builds short, which does not
# change what is simulated.
COVERAGE_FLAGS := --coverage-line --coverage-user --unroll-count 4 -fno-dfg

COVERAGE_RUNS = $(VERILATOR_RUNS)

.PHONY: coverage coverage-runs coverage-report

coverage:
	@start=$$(date +%s); \
	$(MAKE) $(PARALLEL) coverage-runs || true; \
	echo "coverage: runs took $$(( $$(date +%s) - start )) s"
	@$(MAKE) coverage-report

# The top-level build is the longest, so it starts first
coverage-runs: $(TOP_VERILATOR_DIR)/build.result $(COVERAGE_RUNS:%=$(TEST_DIR)/%.result)

coverage-report:
	@python3 dv/coverage/coverage_report.py --out $(COVERAGE_DIR) --results $(TEST_DIR) \
		--exclusions $(COVERAGE_EXCLUSIONS) --points $(COVERAGE_POINTS) \
		--known-issues $(KNOWN_ISSUES) --limit $(COVERAGE_LIMIT) \
		$(foreach run,$(COVERAGE_RUNS),--run $(run))
