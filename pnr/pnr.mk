# Layout, outside CI

PNR_DIR := build/pnr
PNR_SDC := syn/constraints.sdc
PNR_CORNERS := WC BC

# One core by default; any build of syn/synth.mk can be named
PNR_TOP ?= hnl_core

PNR_BUILD = $(PNR_DIR)/$(PNR_TOP)
PNR_NETLIST = $(PNR_BUILD)/synth/$(PNR_TOP).v
PNR_RESULTS = $(PNR_BUILD)/flow/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_BUILD)/flow/reports/asap7/$(PNR_TOP)/base
PNR_PERIOD = $(shell awk '$$1 == "set" && $$2 == "clock_period" { print $$3 }' $(PNR_SDC))

# Variables that pnr/config.mk reads; the recipe sets macros from the netlist
PNR_VARIABLES = PNR_TOP=$(PNR_TOP) PNR_NETLIST=$(abspath $(PNR_NETLIST)) \
	PNR_SDC=$(abspath $(PNR_SDC)) PNR_MACROS="$$macros"

.PHONY: pnr

# Synthesize, lay out, sign off and prove; each check runs where it can, and
# the target fails at the end if any failed
pnr:
	@if [ -z "$(SYNTH_LIST_$(PNR_TOP))" ]; then echo "pnr $(PNR_TOP): no such build"; exit 1; fi
	@rm -rf $(PNR_BUILD) && mkdir -p $(PNR_BUILD)
	@status=0; \
	echo "pnr $(PNR_TOP): synthesis started $$(date +%H:%M:%S)"; \
	if ! { $(call synth_run,$(PNR_TOP),$(SYNTH_LIST_$(PNR_TOP)),$(PNR_BUILD)/synth,$(PNR_BUILD)/synth/stages); } \
	    > $(PNR_BUILD)/synth.txt; then \
	  grep '^FAIL' $(PNR_BUILD)/synth.txt | sed 's/^/pnr $(PNR_TOP): synthesis /'; \
	  status=1; \
	fi; \
	if [ ! -f $(PNR_NETLIST) ]; then echo "pnr $(PNR_TOP): no netlist"; exit 1; fi; \
	macros="$$(awk '$$1 == "macro" { print $$2 }' $(PNR_BUILD)/synth/instances.txt | sort -u | tr '\n' ' ')"; \
	echo "pnr $(PNR_TOP): layout started $$(date +%H:%M:%S), log in $(PNR_BUILD)/flow.log"; \
	if ! $(call pnr_run,pnr/config.mk,$(PNR_BUILD)/flow,finish,$(PNR_VARIABLES)) \
	    > $(PNR_BUILD)/flow.log 2>&1; then \
	  tail -n 20 $(PNR_BUILD)/flow.log; \
	  if [ -f $(PNR_REPORTS)/5_route_drc.rpt ]; then \
	    echo "pnr $(PNR_TOP): router DRC violations $$(grep -c 'violation type' $(PNR_REPORTS)/5_route_drc.rpt)"; \
	  fi; \
	  echo "pnr $(PNR_TOP): FAIL (layout did not finish)"; \
	  exit 1; \
	fi; \
	echo "pnr $(PNR_TOP): sign-off started $$(date +%H:%M:%S)"; \
	$(call pnr_run,pnr/config.mk,$(PNR_BUILD)/flow,run,$(PNR_VARIABLES) \
	  RUN_SCRIPT=$(abspath pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff \
	  PNR_SIGNOFF_FILE=$(abspath $(PNR_BUILD)/signoff.txt) PNR_SIGNOFF_DIR=$(abspath $(PNR_BUILD))) \
	  > $(PNR_BUILD)/signoff.log 2>&1 || status=1; \
	python3 pnr/check_signoff.py --top $(PNR_TOP) --figures $(PNR_BUILD)/signoff.txt \
	  --report $(PNR_BUILD)/report.txt --period $(PNR_PERIOD) --corners $(PNR_CORNERS) || status=1; \
	echo "pnr $(PNR_TOP): equivalence started $$(date +%H:%M:%S)"; \
	if ! { $(call eq_reference,$(PNR_TOP),$(SYNTH_LIST_$(PNR_TOP)),$(PNR_BUILD)/reference/$(PNR_TOP).v) && \
	    $(call eq_run,$(PNR_TOP),$(PNR_BUILD)/reference/$(PNR_TOP).v,$(PNR_RESULTS)/6_final.v,$(PNR_BUILD)/synth/stages,$(PNR_BUILD)/equivalence); }; then \
	  status=1; \
	fi; \
	if [ $$status -eq 0 ]; then echo "pnr $(PNR_TOP): pass"; else echo "pnr $(PNR_TOP): FAIL"; fi; \
	exit $$status
