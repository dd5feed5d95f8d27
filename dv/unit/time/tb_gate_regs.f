-f rtl/common/bj_common.f
-f rtl/time/bj_time.f
dv/unit/time/tb_gate_regs.sv
