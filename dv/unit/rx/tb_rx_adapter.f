-f rtl/common/bj_common.f
-f rtl/rx/bj_rx.f
dv/unit/rx/tb_rx_adapter.sv
