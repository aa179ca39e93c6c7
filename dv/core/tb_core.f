-f rtl/hnl_core.f
dv/core/tb_core.sv
