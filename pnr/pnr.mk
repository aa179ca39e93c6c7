# Layout, outside CI

PNR_DIR := build/pnr
PNR_SDC := syn/constraints.sdc
PNR_CORNERS := WC BC
PNR_PERIOD = $(shell awk '$$1 == "set" && $$2 == "clock_period" { print $$3 }' $(PNR_SDC))

# Builds to lay out: names of syn/synth.mk builds, or "units" for every unit.
# Each runs in its own folder, PNR_PARALLEL at a time with PNR_JOBS threads.
PNR_TOPS ?= units
PNR_PARALLEL ?= 2
PNR_JOBS ?= 2
pnr_selected = $(patsubst units,$(SYNTH_UNITS),$(PNR_TOPS))

# Folders and files of one build
pnr_build = $(PNR_DIR)/$(1)
pnr_netlist = $(PNR_DIR)/$(1)/synth/$(1).v
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/flow/reports/asap7/$(1)/base

# Variables that pnr/config.mk reads; the recipe sets macros from the netlist
pnr_variables = PNR_TOP=$(1) PNR_NETLIST=$(abspath $(call pnr_netlist,$(1))) \
	PNR_SDC=$(abspath $(PNR_SDC)) PNR_MACROS="$$macros" NUM_CORES=$(PNR_JOBS)

.PHONY: pnr pnr-summary

# Lay out every selected build, then tabulate them all; fails if any failed
pnr:
	@status=0; \
	$(MAKE) -k -j $(PNR_PARALLEL) $(addprefix pnr-,$(pnr_selected)) JOBS=$(PNR_JOBS) || status=1; \
	$(MAKE) pnr-summary || status=1; \
	exit $$status

pnr-summary:
	@python3 pnr/check_signoff.py summary --output $(PNR_DIR)/summary.txt \
	  $(foreach top,$(pnr_selected),$(call pnr_build,$(top)))

# Synthesize, lay out, sign off and prove one build; each check runs where it
# can, and the target fails at the end if any failed
pnr-%:
	@if [ -z "$(SYNTH_LIST_$*)" ]; then echo "pnr $*: no such build"; exit 1; fi
	@rm -rf $(call pnr_build,$*) && mkdir -p $(call pnr_build,$*)
	@status=0; build=$(call pnr_build,$*); \
	echo "pnr $*: synthesis started $$(date +%H:%M:%S)"; \
	if ! { $(call synth_run,$*,$(SYNTH_LIST_$*),$$build/synth,$$build/synth/stages); } \
	    > $$build/synth.txt; then \
	  grep '^FAIL' $$build/synth.txt | sed 's/^/pnr $*: synthesis /'; \
	  status=1; \
	fi; \
	if [ ! -f $(call pnr_netlist,$*) ]; then echo "pnr $*: no netlist" | tee $$build/report.txt; exit 1; fi; \
	macros="$$(awk '$$1 == "macro" { print $$2 }' $$build/synth/instances.txt | sort -u | tr '\n' ' ')"; \
	echo "pnr $*: layout started $$(date +%H:%M:%S), log in $$build/flow.log"; \
	if ! $(call pnr_run,pnr/config.mk,$$build/flow,finish,$(call pnr_variables,$*)) \
	    > $$build/flow.log 2>&1; then \
	  { echo "Layout of $*"; echo ""; \
	    if [ -f $(call pnr_reports,$*)/5_route_drc.rpt ]; then \
	      echo "router DRC violations    $$(grep -c 'violation type' $(call pnr_reports,$*)/5_route_drc.rpt)"; \
	    fi; \
	    echo ""; echo "FAIL: layout did not finish (log in $$build/flow.log)"; } | tee $$build/report.txt; \
	  echo "pnr $*: FAIL"; \
	  exit 1; \
	fi; \
	echo "pnr $*: sign-off started $$(date +%H:%M:%S)"; \
	$(call pnr_run,pnr/config.mk,$$build/flow,run,$(call pnr_variables,$*) \
	  RUN_SCRIPT=$(abspath pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff \
	  PNR_SIGNOFF_FILE=$(abspath $(call pnr_build,$*))/signoff.txt \
	  PNR_SIGNOFF_DIR=$(abspath $(call pnr_build,$*))) \
	  > $$build/signoff.log 2>&1 || status=1; \
	echo "pnr $*: equivalence started $$(date +%H:%M:%S)"; \
	equivalence=fail; \
	if $(call eq_reference,$*,$(SYNTH_LIST_$*),$$build/reference/$*.v) && \
	    $(call eq_run,$*,$$build/reference/$*.v,$(call pnr_results,$*)/6_final.v,$$build/synth/stages,$$build/equivalence) \
	    > $$build/equivalence.txt 2>&1; then \
	  equivalence=pass; \
	fi; \
	python3 pnr/check_signoff.py unit --top $* --figures $$build/signoff.txt \
	  --instances $$build/synth/instances.txt \
	  --equivalence $$equivalence --report $$build/report.txt --period $(PNR_PERIOD) \
	  --corners $(PNR_CORNERS) > /dev/null || status=1; \
	sed 's/^/pnr $*: /' $$build/report.txt; \
	if [ $$status -eq 0 ]; then echo "pnr $*: pass"; else echo "pnr $*: FAIL"; fi; \
	exit $$status
