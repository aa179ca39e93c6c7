rtl/hnl_pkg.sv
rtl/common/hnl_ram_pkg.sv
rtl/common/hnl_ram_1rw.sv
rtl/fe/hnl_stream_pkg.sv
rtl/fe/hnl_stream_table.sv
rtl/fe/hnl_stream_rx.sv
rtl/fe/hnl_stream_buffer.sv
rtl/fe/hnl_stream_in.sv
