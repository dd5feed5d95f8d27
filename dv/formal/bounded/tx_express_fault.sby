# Base case of tx_express, deep enough to reach a broken express bound from
# reset. Planted faults run it in a copy from dv/formal, and it must fail.
[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DBJ_FORMAL -DBJ_FV_EXPRESS --top bj_fv_tx_adapter bj_pkg.sv bj_crc_pkg.sv bj_ram_tp.sv bj_fifo.sv bj_tx_select.sv bj_tx_stage.sv bj_tx_row_fifo.sv bj_tx_reader.sv bj_tx_fetch.sv bj_tx_editor.sv bj_tx_ct_rdmux.sv bj_tx_ct_reader.sv bj_tx_adapter.sv bj_fv_tx_adapter.sv -I .
prep -top bj_fv_tx_adapter
memory_map
opt -fast

[files]
../../rtl/pkg/bj_pkg.sv
../../rtl/common/bj_assert.svh
../../rtl/common/bj_crc_pkg.sv
../../rtl/common/bj_ram_tp.sv
../../rtl/common/bj_fifo.sv
../../rtl/tx/bj_tx_select.sv
../../rtl/tx/bj_tx_stage.sv
../../rtl/tx/bj_tx_row_fifo.sv
../../rtl/tx/bj_tx_reader.sv
../../rtl/tx/bj_tx_fetch.sv
../../rtl/tx/bj_tx_editor.sv
../../rtl/tx/bj_tx_ct_rdmux.sv
../../rtl/tx/bj_tx_ct_reader.sv
../../rtl/tx/bj_tx_adapter.sv
bj_fv_tx_adapter.sv
