-f rtl/engine/hnl_engine.f
dv/engine/tb_engine.sv
