rtl/hnl_pkg.sv
rtl/common/hnl_ram_pkg.sv
rtl/common/hnl_ram_1r1w.sv
rtl/common/hnl_ram_1rw.sv
rtl/common/hnl_clock_gate.sv
rtl/common/hnl_sync_fifo.sv
