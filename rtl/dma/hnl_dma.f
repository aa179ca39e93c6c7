rtl/hnl_pkg.sv
rtl/dma/hnl_dma_pkg.sv
rtl/common/hnl_ram_pkg.sv
rtl/common/hnl_ram_1r1w.sv
rtl/common/hnl_sync_fifo.sv
rtl/dma/hnl_dma_ram_fifo.sv
rtl/dma/hnl_dma_arbiter.sv
rtl/dma/hnl_dma_realign.sv
rtl/dma/hnl_dma_rd_client.sv
rtl/dma/hnl_dma_rd.sv
rtl/dma/hnl_dma_bounds.sv
rtl/dma/hnl_dma_wr_client.sv
rtl/dma/hnl_dma_wr.sv
rtl/dma/hnl_dma_wr_mux.sv
rtl/dma/hnl_dma.sv
