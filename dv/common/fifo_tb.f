-f rtl/hnl_common.f
+incdir+dv/common
dv/common/fifo_check.sv
dv/common/fifo_tb.sv
