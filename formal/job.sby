[tasks]
job_once
job_order
job_bound

[options]
job_once: mode bmc
job_once: depth 18
job_order: mode bmc
job_order: depth 20
job_bound: mode bmc
job_bound: depth 24

[engines]
job_once: abc bmc3
job_order: abc bmc3
job_bound: abc bmc3

[script]
job_once: read_slang -D HNL_FV_JOB_ONCE -f job.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_order: read_slang -D HNL_FV_JOB_ORDER -f job.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_bound: read_slang -f job.f hnl_fv_cpl_writer.sv --top hnl_fv_cpl_writer
job_once: prep -top hnl_fv_job_mgr
job_order: prep -top hnl_fv_job_mgr
job_bound: prep -top hnl_fv_cpl_writer

# Data that no property reads and that steers nothing is left free: the job
# counts and tags, which only fill records, the descriptor's first beat, which
# the environment could send with any value anyway, and the interrupt timers
job_once: cutpoint hnl_fv_job_mgr/t:$mem_v2 hnl_fv_job_mgr/*u_counts* %i
job_order: cutpoint hnl_fv_job_mgr/t:$mem_v2 hnl_fv_job_mgr/*u_counts* %i
job_once: cutpoint hnl_fv_job_mgr/w:u_mgr.ent_tag_r hnl_fv_job_mgr/w:u_mgr.u_fetch.beat0_r
job_order: cutpoint hnl_fv_job_mgr/w:u_mgr.ent_tag_r hnl_fv_job_mgr/w:u_mgr.u_fetch.beat0_r
job_once: cutpoint hnl_fv_job_mgr/w:u_mgr.u_queue_regs.irq_timer_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.irq_timeout_r
job_order: cutpoint hnl_fv_job_mgr/w:u_mgr.u_queue_regs.irq_timer_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.irq_timeout_r

[files]
../build/formal/job.f
hnl_fv_job_props.sv
hnl_fv_job_mgr.sv
hnl_fv_cpl_writer.sv
