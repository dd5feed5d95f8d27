[options]
mode prove
depth 40

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang --top bj_fv_read_count bj_pkg.sv bj_ram_tp.sv bj_bm_read_count.sv bj_fv_read_count.sv -I .
prep -top bj_fv_read_count
memory_map
opt_clean
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_ram_tp.sv
../../rtl/common/bj_assert.svh
../../rtl/bm/bj_bm_read_count.sv
bj_fv_read_count.sv
