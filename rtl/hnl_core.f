rtl/hnl_pkg.sv
rtl/common/hnl_ram_pkg.sv
rtl/common/hnl_ram_1r1w.sv
rtl/common/hnl_ram_1rw.sv
rtl/common/hnl_clock_gate.sv
rtl/common/hnl_sync_fifo.sv
rtl/engine/hnl_engine_pkg.sv
rtl/engine/hnl_engine_ring.sv
rtl/engine/hnl_engine_window.sv
rtl/engine/hnl_engine_ctrl.sv
rtl/engine/hnl_engine_gearbox.sv
rtl/engine/hnl_engine_member.sv
rtl/engine/hnl_engine_syndrome.sv
rtl/engine/hnl_engine_check.sv
rtl/engine/hnl_engine_message.sv
rtl/engine/hnl_engine_feedback.sv
rtl/engine/hnl_engine_vote.sv
rtl/engine/hnl_engine_outbox.sv
rtl/engine/hnl_engine.sv
rtl/core/hnl_core_pkg.sv
rtl/core/hnl_core_window.sv
rtl/core/hnl_core_loader.sv
rtl/core/hnl_core_crc_check.sv
rtl/core/hnl_core_slot.sv
rtl/core/hnl_core_perm.sv
rtl/core/hnl_core_xhat.sv
rtl/core/hnl_core_read.sv
rtl/core/hnl_core_delay.sv
rtl/core/hnl_core_write.sv
rtl/core/hnl_core_stores.sv
rtl/core/hnl_core_par.sv
rtl/core/hnl_core_output.sv
rtl/core/hnl_core_count.sv
rtl/core/hnl_core.sv
