-f rtl/hnl_scpcc_top.f
+incdir+lint
lint/hnl_scpcc_top_1core.sv
