-f rtl/common/bj_common.f
-f rtl/cq/bj_cq.f
dv/unit/cq/tb_queue_manager.sv
rtl/cq/bj_cq_assert.sv
