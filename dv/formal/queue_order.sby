[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DBJ_FORMAL --top bj_fv_queue_order bj_pkg.sv bj_ram_sp.sv bj_ram_banked.sv bj_fifo.sv bj_rr_arb.sv bj_qm_free.sv bj_qm_queue.sv bj_queue_manager.sv bj_fv_queue_order.sv -I .
prep -top bj_fv_queue_order
memory_map
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_ram_sp.sv
../../rtl/common/bj_ram_banked.sv
../../rtl/common/bj_fifo.sv
../../rtl/common/bj_rr_arb.sv
../../rtl/cq/bj_qm_free.sv
../../rtl/cq/bj_qm_queue.sv
../../rtl/cq/bj_queue_manager.sv
bj_fv_queue_order.sv
