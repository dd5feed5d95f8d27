rtl/tx/bj_tx_select.sv
rtl/tx/bj_tx_lag.sv
rtl/tx/bj_tx_cbs.sv
rtl/tx/bj_tx_monitor.sv
rtl/tx/bj_tx_stage.sv
rtl/tx/bj_tx_row_fifo.sv
rtl/tx/bj_tx_reader.sv
rtl/tx/bj_tx_fetch.sv
rtl/tx/bj_tx_editor.sv
rtl/tx/bj_tx_ct_rdmux.sv
rtl/tx/bj_tx_ct_reader.sv
rtl/tx/bj_tx_adapter.sv
rtl/tx/bj_tx_port.sv
rtl/tx/bj_tx_gearbox.sv
