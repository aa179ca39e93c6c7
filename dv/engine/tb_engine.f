-f rtl/engine/hnl_engine.f
+incdir+dv/common
dv/engine/hnl_engine_fb_cover.sv
dv/engine/tb_engine.sv
