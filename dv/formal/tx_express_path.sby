[options]
mode prove
depth 8

[engines]
abc pdr
smtbmc bitwuzla

[script]
read_slang --top bj_fv_tx_express_path bj_pkg.sv bj_crc_pkg.sv bj_tx_fetch.sv bj_tx_editor.sv bj_fv_tx_express_path.sv -I .
prep -top bj_fv_tx_express_path
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_crc_pkg.sv
../../rtl/tx/bj_tx_fetch.sv
../../rtl/tx/bj_tx_editor.sv
bj_fv_tx_express_path.sv
