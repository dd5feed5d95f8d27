rtl/time/bj_time_gate.sv
