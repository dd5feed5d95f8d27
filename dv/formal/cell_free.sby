[options]
mode prove
depth 8

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang -DBJ_FORMAL --top bj_fv_cell_free bj_pkg.sv bj_fifo.sv bj_ram_tp.sv bj_ram_sp.sv bj_rr_arb.sv bj_bm_wheel.sv bj_bm_wheel_grant.sv bj_bm_read_count.sv bj_bm_free_list.sv bj_bm_bank.sv bj_fv_cell_free.sv -I .
prep -top bj_fv_cell_free
memory_map
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_fifo.sv
../../rtl/common/bj_ram_tp.sv
../../rtl/common/bj_ram_sp.sv
../../rtl/common/bj_rr_arb.sv
../../rtl/bm/bj_bm_wheel.sv
../../rtl/bm/bj_bm_wheel_grant.sv
../../rtl/bm/bj_bm_read_count.sv
../../rtl/bm/bj_bm_free_list.sv
../../rtl/bm/bj_bm_bank.sv
bj_fv_cell_free.sv
