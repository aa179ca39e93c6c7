# DMA tests

DMA_TB := -f dv/dma/tb_dma.f
DMA_BUILD := build/dma

TESTS += dma

# Build and run in Verilator, then in the simulator from a random start state and
# with the macro models
dma_CMD = mkdir -p $(DMA_BUILD)/verilator && \
	echo "dma: Verilator build" && \
	{ $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(DMA_TB) --top-module tb_dma -Mdir $(DMA_BUILD)/verilator \
		> $(DMA_BUILD)/verilator.log 2>&1 || { cat $(DMA_BUILD)/verilator.log; false; }; } && \
	echo "dma: Verilator run" && \
	$(DMA_BUILD)/verilator/Vtb_dma +seed=1 && \
	echo "dma: simulator run" && \
	$(call sim_run,$(DMA_TB) $(call sim_random_state,5,hnl_dma),tb_dma,2,+seed=2) && \
	echo "dma: simulator run, macro view" && \
	$(call sim_run,$(MACRO_VIEW) $(DMA_TB),tb_dma,3,+seed=3)

.PHONY: test-dma
test-dma:
	@mkdir -p $(DMA_BUILD)
	@$(dma_CMD)
