-f rtl/common/bj_common.f
-f rtl/tx/bj_tx.f
dv/unit/tx/tb_tx_port.sv
dv/unit/tx/tb_tx_port_net.sv
rtl/tx/bj_tx_fit_pkg.sv
rtl/tx/bj_tx_assert_lag.sv
rtl/tx/bj_tx_assert_express.sv
