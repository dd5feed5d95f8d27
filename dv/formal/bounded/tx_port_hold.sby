[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -DBJ_FORMAL -DBJ_FV_HOLD --top bj_fv_tx_port bj_pkg.sv bj_crc_pkg.sv bj_ram_tp.sv bj_fifo.sv bj_tx_fit_pkg.sv bj_tx_select.sv bj_tx_lag.sv bj_tx_cbs.sv bj_tx_monitor.sv bj_tx_stage.sv bj_tx_row_fifo.sv bj_tx_reader.sv bj_tx_fetch.sv bj_tx_editor.sv bj_tx_ct_rdmux.sv bj_tx_ct_reader.sv bj_tx_adapter.sv bj_tx_port.sv bj_fv_tx_port.sv -I .
prep -top bj_fv_tx_port
memory_map
opt -fast

[files]
../../../rtl/pkg/bj_pkg.sv
../../../rtl/common/bj_assert.svh
../../../rtl/common/bj_crc_pkg.sv
../../../rtl/common/bj_ram_tp.sv
../../../rtl/common/bj_fifo.sv
../../../rtl/tx/bj_tx_fit_pkg.sv
../../../rtl/tx/bj_tx_select.sv
../../../rtl/tx/bj_tx_lag.sv
../../../rtl/tx/bj_tx_cbs.sv
../../../rtl/tx/bj_tx_monitor.sv
../../../rtl/tx/bj_tx_stage.sv
../../../rtl/tx/bj_tx_row_fifo.sv
../../../rtl/tx/bj_tx_reader.sv
../../../rtl/tx/bj_tx_fetch.sv
../../../rtl/tx/bj_tx_editor.sv
../../../rtl/tx/bj_tx_ct_rdmux.sv
../../../rtl/tx/bj_tx_ct_reader.sv
../../../rtl/tx/bj_tx_adapter.sv
../../../rtl/tx/bj_tx_port.sv
../bj_fv_tx_port.sv
