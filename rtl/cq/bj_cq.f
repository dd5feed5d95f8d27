rtl/cq/bj_commit_context.sv
rtl/cq/bj_commit_ct.sv
rtl/cq/bj_commit.sv
rtl/cq/bj_qm_free.sv
rtl/cq/bj_qm_queue.sv
rtl/cq/bj_queue_manager.sv
