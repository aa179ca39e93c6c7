# Simulation of a synthesized netlist, outside CI

# One-core netlist from make synth SYNTH_TOPS=hnl_scpcc_top_1core, run with the
# kit's cell models and our macro models under the top's own name. The clock
# gate cell comes from the kit here, not from our model.
NETLIST_TOP ?= hnl_scpcc_top_1core
NETLIST_SYNTH_DIR ?= $(SYNTH_DIR)/$(NETLIST_TOP)
NETLIST_FILE = $(NETLIST_SYNTH_DIR)/$(NETLIST_TOP).v
NETLIST_DIR := build/netlist
NETLIST_CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
NETLIST_MACRO_MODELS := $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(MACRO_MODEL_FILES))
NETLIST_LIST := $(NETLIST_DIR)/netlist.f
NETLIST_CASE ?= decode_default

.PHONY: netlist-list netlist-reset netlist-decode

# List the netlist and its models; fails when the netlist is missing
netlist-list:
	@mkdir -p $(NETLIST_DIR)
	@if [ ! -f $(NETLIST_FILE) ]; then \
	  echo "netlist: $(NETLIST_FILE) is missing, run make synth SYNTH_TOPS=$(NETLIST_TOP) first"; exit 1; fi
	@printf '%s\n' +incdir+lint rtl/hnl_pkg.sv rtl/fe/hnl_stream_pkg.sv $(NETLIST_MACRO_MODELS) $(NETLIST_CELL_MODELS) \
	  $(NETLIST_FILE) syn/hnl_netlist_top_1core.sv > $(NETLIST_LIST)

# Leave reset from unknown state with every valid, ready and interrupt known
netlist-reset: netlist-list
	@echo "netlist reset: simulating $(NETLIST_FILE)"
	@$(call sim_run,$(SIM_NETLIST_FLAGS) -f $(NETLIST_LIST) +incdir+dv/top syn/hnl_netlist_reset_tb.sv,hnl_netlist_reset_tb,1,) \
	  > $(NETLIST_DIR)/reset.log 2>&1 || { tail -n 20 $(NETLIST_DIR)/reset.log; echo "netlist reset: FAIL"; exit 1; }
	@grep '^netlist reset' $(NETLIST_DIR)/reset.log
	@grep -q '^netlist reset: pass' $(NETLIST_DIR)/reset.log || { echo "netlist reset: FAIL"; exit 1; }

# One top-level decode case on the netlist, with the top testbench and checker.
# The power checks and the per-call checks are bound to the RTL's inner nets and
# modules, which a netlist does not keep, so they are left out.
NETLIST_TB = -f $(NETLIST_LIST) $(filter-out -f $(TOP_RTL_LIST) dv/top/hnl_power_% dv/top/hnl_fe_turn_checks.sv,$(TOP_TB))

netlist-decode: netlist-list
	@$(MAKE) test-top-case-$(NETLIST_CASE) TOP_CORES=1 TOP_TB="$(NETLIST_TB)" TOP_BUILD=$(NETLIST_DIR)/top \
	  SIM_FLAGS="$(SIM_FLAGS) $(SIM_NETLIST_FLAGS) +define+HNL_TB_NETLIST"
