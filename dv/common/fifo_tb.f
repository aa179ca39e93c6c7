-f rtl/hnl_common.f
dv/common/fifo_check.sv
dv/common/fifo_tb.sv
