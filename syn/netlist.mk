# Simulation of a synthesized netlist, outside CI

# Netlist of the top from make synth, run with the kit's cell models and our
# macro models. The clock gate cell comes from the kit here, not from our model.
NETLIST_SYNTH_DIR ?= $(SYNTH_DIR)/$(SYNTH_TOP)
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
	@if [ ! -f $(NETLIST_SYNTH_DIR)/$(SYNTH_TOP).v ]; then \
	  echo "netlist: $(NETLIST_SYNTH_DIR)/$(SYNTH_TOP).v is missing, run make synth first"; exit 1; fi
	@printf '%s\n' rtl/hnl_pkg.sv $(NETLIST_MACRO_MODELS) $(NETLIST_CELL_MODELS) \
	  $(NETLIST_SYNTH_DIR)/$(SYNTH_TOP).v > $(NETLIST_LIST)

# Leave reset from unknown state with every valid, ready and interrupt known
netlist-reset: netlist-list
	@echo "netlist reset: simulating $(NETLIST_SYNTH_DIR)/$(SYNTH_TOP).v"
	@$(call sim_run,$(SIM_NETLIST_FLAGS) -f $(NETLIST_LIST) syn/hnl_netlist_reset_tb.sv,hnl_netlist_reset_tb,1,) \
	  > $(NETLIST_DIR)/reset.log 2>&1 || { tail -n 20 $(NETLIST_DIR)/reset.log; echo "netlist reset: FAIL"; exit 1; }
	@grep '^netlist reset' $(NETLIST_DIR)/reset.log
	@grep -q '^netlist reset: pass' $(NETLIST_DIR)/reset.log || { echo "netlist reset: FAIL"; exit 1; }

# One top-level decode case on the netlist, with the top testbench and checker
netlist-decode: netlist-list
	@$(MAKE) test-top-case-$(NETLIST_CASE) TOP_RTL_LIST=$(NETLIST_LIST) TOP_BUILD=$(NETLIST_DIR)/top \
	  SIM_FLAGS="$(SIM_FLAGS) $(SIM_NETLIST_FLAGS)"
