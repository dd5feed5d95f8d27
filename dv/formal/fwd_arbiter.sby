[options]
mode prove
depth 40

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang --top bj_fv_fwd_arbiter bj_pkg.sv bj_rr_arb.sv bj_fwd_arbiter.sv bj_fv_fwd_arbiter.sv -I .
prep -top bj_fv_fwd_arbiter
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_rr_arb.sv
../../rtl/fwd/bj_fwd_arbiter.sv
bj_fv_fwd_arbiter.sv
