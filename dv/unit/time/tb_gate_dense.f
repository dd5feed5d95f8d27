-f rtl/common/bj_common.f
-f rtl/time/bj_time.f
rtl/time/bj_gate_assert_cycle.sv
dv/unit/time/tb_time_gate.sv
dv/unit/time/tb_gate_dense.sv
