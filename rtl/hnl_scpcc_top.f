rtl/hnl_pkg.sv
rtl/common/hnl_ram_pkg.sv
rtl/common/hnl_ram_1r1w.sv
rtl/common/hnl_ram_1rw.sv
rtl/common/hnl_clock_gate.sv
rtl/common/hnl_sync_fifo.sv
rtl/ctrl/hnl_ctrl_pkg.sv
rtl/ctrl/hnl_regs.sv
rtl/ctrl/hnl_profile_check.sv
rtl/ctrl/hnl_profile_store.sv
rtl/ctrl/hnl_power_ctrl.sv
rtl/ctrl/hnl_job_queue_regs.sv
rtl/ctrl/hnl_job_fetch.sv
rtl/ctrl/hnl_job_cpl_flags.sv
rtl/ctrl/hnl_job_cpl_writer.sv
rtl/ctrl/hnl_job_mgr.sv
rtl/dma/hnl_dma_pkg.sv
rtl/dma/hnl_dma_ram_fifo.sv
rtl/dma/hnl_dma_arbiter.sv
rtl/dma/hnl_dma_realign.sv
rtl/dma/hnl_dma_rd_client.sv
rtl/dma/hnl_dma_rd.sv
rtl/dma/hnl_dma_bounds.sv
rtl/dma/hnl_dma_wr_client.sv
rtl/dma/hnl_dma_wr.sv
rtl/dma/hnl_dma_wr_mux.sv
rtl/dma/hnl_dma.sv
rtl/fe/hnl_fe_pkg.sv
rtl/fe/hnl_stream_pkg.sv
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
rtl/enc/hnl_enc_pkg.sv
rtl/enc/hnl_enc_setup.sv
rtl/enc/hnl_enc_loader.sv
rtl/enc/hnl_enc_block_store.sv
rtl/enc/hnl_enc_source.sv
rtl/enc/hnl_enc_puncture.sv
rtl/enc/hnl_enc_parity_half.sv
rtl/enc/hnl_enc_parity.sv
rtl/enc/hnl_enc_emit.sv
rtl/enc/hnl_enc_packer.sv
rtl/enc/hnl_encoder.sv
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
rtl/hnl_scpcc_top.sv
