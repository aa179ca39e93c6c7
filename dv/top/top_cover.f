-f dv/ctrl/ctrl_cover.f
-f dv/dma/dma_cover.f
-f dv/core/core_cover.f
