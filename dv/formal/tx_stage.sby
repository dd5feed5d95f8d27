[options]
mode prove
depth 8

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang -DBJ_FORMAL --top bj_fv_tx_stage bj_pkg.sv bj_fifo.sv bj_ram_tp.sv bj_tx_stage.sv bj_fv_tx_stage.sv -I .
prep -top bj_fv_tx_stage
memory_map
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_fifo.sv
../../rtl/common/bj_ram_tp.sv
../../rtl/tx/bj_tx_stage.sv
bj_fv_tx_stage.sv
