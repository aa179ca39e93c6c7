[tasks]
job_once job_mgr prove
job_order job_mgr prove
job_drop job_mgr prove
job_once_small job_mgr prove
job_order_small job_mgr prove
job_cover job_mgr
job_drop_fault job_mgr
job_bound
job_reserve

[options]
# Take the time limit that make gives
--pycode-begin--
import os
if "HNL_FORMAL_TIMEOUT" in os.environ:
    output("timeout " + os.environ["HNL_FORMAL_TIMEOUT"])
--pycode-end--
prove: mode prove
prove: depth 2
job_cover: mode cover
job_cover: depth 24
job_drop_fault: mode bmc
job_drop_fault: depth 20
job_bound: mode prove
job_bound: depth 20
job_reserve: mode prove
job_reserve: depth 2

[engines]
prove: smtbmc bitwuzla
job_cover: smtbmc yices
job_drop_fault: smtbmc yices
job_bound: smtbmc yices
job_reserve: smtbmc yices

[script]
job_once: read_slang -D HNL_FV_JOB_ONCE -f job.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_order: read_slang -D HNL_FV_JOB_ORDER -f job.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_drop: read_slang -D HNL_FV_JOB_DROP -f job.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_once_small: read_slang -D HNL_FV_JOB_ONCE -f job_small.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_order_small: read_slang -D HNL_FV_JOB_ORDER -f job_small.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_cover: read_slang -D HNL_FV_JOB_COVER -f job_small.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_drop_fault: read_slang -D HNL_FV_JOB_DROP -f job_fault.f hnl_fv_job_props.sv hnl_fv_job_mgr.sv --top hnl_fv_job_mgr
job_bound: read_slang -f job.f hnl_fv_cpl_writer.sv --top hnl_fv_cpl_writer
job_reserve: read_slang -f job.f hnl_fv_job_fetch.sv --top hnl_fv_job_fetch
job_mgr: prep -top hnl_fv_job_mgr
job_bound: prep -top hnl_fv_cpl_writer
job_reserve: prep -top hnl_fv_job_fetch

# Data that no property reads is left free: the job counts and tags, which
# only fill records, the descriptor's first beat, which the environment could
# send with any value anyway, and the queues' descriptor ring state, tail
# values being checked and interrupt state, which only hold back or discard a
# fetch. The completion ring's registers stay, because the properties read
# the record positions and addresses.
job_mgr: cutpoint hnl_fv_job_mgr/t:$mem_v2 hnl_fv_job_mgr/*u_counts* %i
job_mgr: cutpoint hnl_fv_job_mgr/w:u_mgr.ent_tag_r hnl_fv_job_mgr/w:u_mgr.u_fetch.beat0_r
job_mgr: cutpoint hnl_fv_job_mgr/w:u_mgr.u_queue_regs.desc_* hnl_fv_job_mgr/w:u_mgr.u_queue_regs.fetch_ptr_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.irq_* hnl_fv_job_mgr/w:u_mgr.u_queue_regs.*_value_r hnl_fv_job_mgr/w:u_mgr.u_queue_regs.abort_*_r

# The descriptor address only fills the read requests
job_mgr: cutpoint hnl_fv_job_mgr/w:u_mgr.u_fetch.next_addr_r

# Check only the drop rule on the faulty copy, whose own drop mark the invariants would catch first
job_drop_fault: chformal -remove hnl_fv_job_mgr/c:*a_inv_*

[files]
# Take the stripped RTL lists from the proof folder that make gives
--pycode-begin--
import os
folder = os.environ.get("HNL_FORMAL_DIR", "../build/formal")
output(os.path.join(folder, "job.f"))
output(os.path.join(folder, "job_small.f"))
output(os.path.join(folder, "job_fault.f"))
--pycode-end--
hnl_fv_job_props.sv
hnl_fv_job_mgr.sv
hnl_fv_cpl_writer.sv
hnl_fv_job_fetch.sv
