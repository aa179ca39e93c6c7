dv/dma/hnl_dma_cover.sv
