-f rtl/hnl_scpcc_top.f
lint/hnl_scpcc_top_1core.sv
