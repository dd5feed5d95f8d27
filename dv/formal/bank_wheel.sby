[options]
mode prove
depth 24

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang -DBJ_FORMAL --top bj_fv_bank_wheel bj_pkg.sv bj_rr_arb.sv bj_bm_wheel.sv bj_bm_wheel_grant.sv bj_fv_bank_wheel.sv -I .
prep -top bj_fv_bank_wheel
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_rr_arb.sv
../../rtl/bm/bj_bm_wheel.sv
../../rtl/bm/bj_bm_wheel_grant.sv
bj_fv_bank_wheel.sv
