[options]
mode prove
depth 4

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang --top bj_fv_tx_express_select bj_pkg.sv bj_tx_select.sv bj_fv_tx_express_select.sv -I .
prep -top bj_fv_tx_express_select
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/tx/bj_tx_select.sv
bj_fv_tx_express_select.sv
