# DMA tests

DMA_TB := -f dv/dma/tb_dma.f

# Verilator, then the simulator from a random start state and with the macro models
TESTS += dma
dma_PARTS := dma_verilator dma_sim dma_sim_macros
VERILATOR_RUNS += dma_verilator

dma_verilator_CMD = $(call verilator_run,dma_verilator,$(DMA_TB) -f dv/dma/dma_cover.f,tb_dma,+seed=1)
dma_sim_CMD = $(call sim_run,$(DMA_TB) $(call sim_random_state,5,hnl_dma),tb_dma,2,+seed=2)
dma_sim_macros_CMD = $(call sim_run,$(MACRO_VIEW) $(DMA_TB),tb_dma,3,+seed=3)

$(call test_parts,dma)

.PHONY: test-dma
test-dma:
	@$(call test_shown,dma)
