-f rtl/dma/hnl_dma.f
rtl/fe/hnl_fe_pkg.sv
rtl/fe/hnl_stream_pkg.sv
rtl/common/hnl_ram_1rw.sv
rtl/fe/hnl_fe_context.sv
rtl/fe/hnl_fe_setup.sv
rtl/fe/hnl_fe_reader.sv
rtl/fe/hnl_fe_groups.sv
rtl/fe/hnl_fe_datapath.sv
rtl/fe/hnl_fe_packer.sv
rtl/fe/hnl_fe_done.sv
rtl/fe/hnl_stream_table.sv
rtl/fe/hnl_stream_rx.sv
rtl/fe/hnl_stream_buffer.sv
rtl/fe/hnl_stream_in.sv
rtl/fe/hnl_front_end.sv
+incdir+dv/dma
+incdir+dv/common
dv/dma/hnl_axi_mem.sv
dv/fe/tb_fe.sv
