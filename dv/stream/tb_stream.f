-f rtl/fe/hnl_stream.f
formal/hnl_stream_props.sv
formal/hnl_stream_bind.sv
+incdir+dv/common
dv/stream/hnl_tb_stream_source.sv
dv/stream/hnl_stream_port_checks.sv
dv/stream/hnl_stream_cover.sv
dv/stream/tb_stream.sv
