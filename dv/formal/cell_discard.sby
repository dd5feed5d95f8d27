[options]
mode prove
depth 8

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang -DBJ_FORMAL --top bj_fv_cell_discard bj_pkg.sv bj_bm_discard.sv bj_fv_cell_discard.sv -I .
prep -top bj_fv_cell_discard
memory_map
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/bm/bj_bm_discard.sv
bj_fv_cell_discard.sv
