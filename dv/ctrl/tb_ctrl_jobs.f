-f rtl/hnl_common.f
-f rtl/ctrl/hnl_ctrl.f
+incdir+dv/ctrl
+incdir+dv/common
dv/ctrl/hnl_tb_axil_master.sv
dv/ctrl/hnl_cpl_pick_checks.sv
dv/ctrl/tb_ctrl_jobs.sv
