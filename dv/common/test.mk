# Common blocks tests

RAM_TB := -f dv/common/ram_tb.f
FIFO_TB := -f dv/common/fifo_tb.f

TESTS += ram_sim ram_sim_macros ram_verilator ram_verilator_macros fifo_sim fifo_verilator
VERILATOR_RUNS += ram_verilator ram_verilator_macros fifo_verilator

ram_sim_CMD = $(call sim_run,$(RAM_TB),ram_tb,1,+four_state)
ram_sim_macros_CMD = $(call sim_run,$(MACRO_VIEW) $(RAM_TB),ram_tb,2,+four_state)
ram_verilator_CMD = $(call verilator_run,ram_verilator,$(RAM_TB),ram_tb,+verilator+seed+3)
ram_verilator_macros_CMD = $(call verilator_run,ram_verilator_macros,$(MACRO_VIEW) $(RAM_TB),ram_tb,\
	+verilator+seed+4)
fifo_sim_CMD = $(call sim_run,$(FIFO_TB),fifo_tb,5)
fifo_verilator_CMD = $(call verilator_run,fifo_verilator,$(FIFO_TB),fifo_tb,+verilator+seed+6)
