rtl/hnl_pkg.sv
rtl/fe/hnl_fe_pkg.sv
rtl/common/hnl_ram_pkg.sv
rtl/common/hnl_ram_1r1w.sv
rtl/common/hnl_sync_fifo.sv
rtl/dma/hnl_dma_arbiter.sv
rtl/fe/hnl_fe_context.sv
rtl/fe/hnl_fe_setup.sv
rtl/fe/hnl_fe_reader.sv
rtl/fe/hnl_fe_groups.sv
rtl/fe/hnl_fe_datapath.sv
rtl/fe/hnl_fe_packer.sv
rtl/fe/hnl_fe_done.sv
rtl/fe/hnl_front_end.sv
