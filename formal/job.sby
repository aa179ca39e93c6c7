[tasks]
job_once
job_order
job_bound

[options]
job_once: mode prove
job_once: depth 2
job_order: mode prove
job_order: depth 2
job_bound: mode prove
job_bound: depth 20

[engines]
job_once: smtbmc bitwuzla
job_order: smtbmc bitwuzla
job_bound: smtbmc yices

[script]
job_once: read_slang -D HNL_FV_JOB_ONCE -f job.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_order: read_slang -D HNL_FV_JOB_ORDER -f job.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_bound: read_slang -f job.f hnl_fv_cpl_writer.sv --top hnl_fv_cpl_writer
job_once: prep -top hnl_fv_job_mgr
job_order: prep -top hnl_fv_job_mgr
job_bound: prep -top hnl_fv_cpl_writer

# Data that no property reads is left free: the job counts and tags, which
# only fill records, the descriptor's first beat, which the environment could
# send with any value anyway, and the queues' descriptor ring state, tail
# values being checked and interrupt state, which only hold back or discard a
# fetch. The completion ring's registers stay, because the properties read
# the record positions and addresses.
job_once: cutpoint hnl_fv_job_mgr/t:$mem_v2 hnl_fv_job_mgr/*u_counts* %i
job_order: cutpoint hnl_fv_job_mgr/t:$mem_v2 hnl_fv_job_mgr/*u_counts* %i
job_once: cutpoint hnl_fv_job_mgr/w:u_mgr.ent_tag_r hnl_fv_job_mgr/w:u_mgr.u_fetch.beat0_r
job_order: cutpoint hnl_fv_job_mgr/w:u_mgr.ent_tag_r hnl_fv_job_mgr/w:u_mgr.u_fetch.beat0_r
job_once: cutpoint hnl_fv_job_mgr/w:u_mgr.u_queue_regs.desc_* hnl_fv_job_mgr/w:u_mgr.u_queue_regs.fetch_ptr_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.irq_* hnl_fv_job_mgr/w:u_mgr.u_queue_regs.*_value_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.abort_*_r
job_order: cutpoint hnl_fv_job_mgr/w:u_mgr.u_queue_regs.desc_* hnl_fv_job_mgr/w:u_mgr.u_queue_regs.fetch_ptr_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.irq_* hnl_fv_job_mgr/w:u_mgr.u_queue_regs.*_value_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.abort_*_r

# The descriptor address only fills the read requests
job_once: cutpoint hnl_fv_job_mgr/w:u_mgr.u_fetch.next_addr_r
job_order: cutpoint hnl_fv_job_mgr/w:u_mgr.u_fetch.next_addr_r

[files]
../build/formal/job.f
hnl_fv_job_props.sv
hnl_fv_job_mgr.sv
hnl_fv_cpl_writer.sv
