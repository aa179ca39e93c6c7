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
