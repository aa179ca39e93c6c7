+incdir+dv/common
dv/ctrl/hnl_commit_cover.sv
dv/ctrl/hnl_queue_cover.sv
dv/ctrl/hnl_fetch_cover.sv
dv/ctrl/hnl_dispatch_cover.sv
dv/ctrl/hnl_completion_cover.sv
