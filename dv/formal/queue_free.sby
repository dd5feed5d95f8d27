[options]
mode prove
depth 8

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang -DBJ_FORMAL --top bj_fv_queue_free bj_pkg.sv bj_ram_sp.sv bj_ram_banked.sv bj_fifo.sv bj_qm_free.sv bj_fv_queue_free.sv -I .
prep -top bj_fv_queue_free
memory_map
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_ram_sp.sv
../../rtl/common/bj_ram_banked.sv
../../rtl/common/bj_fifo.sv
../../rtl/cq/bj_qm_free.sv
bj_fv_queue_free.sv
