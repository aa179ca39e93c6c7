+incdir+dv/common
dv/core/hnl_core_cover.sv
dv/core/hnl_block_cover.sv
dv/core/hnl_slot_cover.sv
