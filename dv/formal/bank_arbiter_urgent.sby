[options]
mode prove
depth 40

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang -D BJ_FV_URGENT --top bj_fv_bank_arbiter bj_rr_arb.sv bj_bm_arbiter.sv bj_fv_bank_arbiter.sv -I .
prep -top bj_fv_bank_arbiter
opt -fast

[files]
../../rtl/common/bj_assert.svh
../../rtl/common/bj_rr_arb.sv
../../rtl/bm/bj_bm_arbiter.sv
bj_fv_bank_arbiter.sv
