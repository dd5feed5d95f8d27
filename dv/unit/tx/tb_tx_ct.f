-f rtl/common/bj_common.f
-f rtl/tx/bj_tx.f
dv/unit/tx/tb_tx_ct.sv
