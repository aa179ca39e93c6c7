rtl/hnl_pkg.sv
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
