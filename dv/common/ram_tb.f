-f rtl/hnl_common.f
+incdir+dv/common
dv/common/ram_1r1w_check.sv
dv/common/ram_1rw_check.sv
dv/common/ram_tb.sv
