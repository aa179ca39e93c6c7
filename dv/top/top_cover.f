-f dv/ctrl/ctrl_cover.f
-f dv/dma/dma_cover.f
-f dv/core/core_cover.f
dv/top/hnl_feedback_cover.sv
dv/top/hnl_stream_top_cover.sv
