rtl/time/bj_gate_pkg.sv
rtl/time/bj_time_counter.sv
rtl/time/bj_gate_math.sv
rtl/time/bj_gate_step.sv
rtl/time/bj_gate_calc.sv
rtl/time/bj_gate_walker.sv
rtl/time/bj_gate_offsets.sv
rtl/time/bj_gate_ttc.sv
rtl/time/bj_gate_store.sv
rtl/time/bj_gate_hold.sv
rtl/time/bj_gate_bank.sv
rtl/time/bj_gate_regs.sv
rtl/time/bj_gate_params.sv
rtl/time/bj_gate_list.sv
rtl/time/bj_time_gate.sv
