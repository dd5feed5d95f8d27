-f rtl/common/bj_common.f
-f rtl/tx/bj_tx.f
rtl/rx/bj_rx_ct_ring.sv
dv/unit/tx/tb_tx_ct.sv
rtl/tx/bj_tx_fit_pkg.sv
rtl/tx/bj_tx_assert_lag.sv
rtl/tx/bj_tx_assert_express.sv
