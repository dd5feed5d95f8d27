-f rtl/bj_tsn_switch.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/bj_tb_pkg.sv
dv/tb/bj_tb_if.sv
dv/tests/bj_tb_test_pkg.sv
dv/tb/bj_tb_rx_mac.sv
dv/tb/bj_tb_tx_mac.sv
dv/tb/bj_tb_mgmt_bfm.sv
dv/tb/bj_tb_axil_master.sv
dv/tb/tb_top.sv
dv/tb/bj_tb_cover.sv
rtl/tx/bj_tx_fit_pkg.sv
rtl/tx/bj_tx_assert_lag.sv
rtl/tx/bj_tx_assert_select.sv
rtl/tx/bj_tx_assert_express.sv
rtl/time/bj_gate_assert_cycle.sv
