[options]
mode prove
depth 5

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang -DBJ_FORMAL --top bj_fv_tx_lag bj_pkg.sv bj_tx_fit_pkg.sv bj_tx_lag.sv bj_fv_tx_lag.sv -I .
prep -top bj_fv_tx_lag
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/tx/bj_tx_fit_pkg.sv
../../rtl/tx/bj_tx_lag.sv
bj_fv_tx_lag.sv
