`verilator_config
// The package serves every unit, so a lint run of one unit sees most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bj_pkg.sv"
// The assertion macros sample the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// Network ports carry no host sideband, and the management port has no MAC merge sublayer
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bj_tsn_switch.sv" -match "*'tx_host'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bj_tsn_switch.sv" -match "*'hold_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bj_tsn_switch.sv" -match "*'exp_eligible'*"
// Gate lists share one walker, pass and list unit between port gates and stream gates, and each kind leaves some of their outputs unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_gate_list.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_gate_hold.sv"
// A list window merges whole words but keeps only its fields, and the running list's hold advance has no register
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_gate_regs.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_time_gate.sv" -match "*'tick'*"
// Port lists keep their own RAMs and leave the group RAM port open, and a list with its own RAMs ignores that port's inputs
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_time_gate.sv" -match "*'ext_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_gate_store.sv" -match "*'ext_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_time_gate.sv" -match "*'hold'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_time_gate.sv" -match "*'ttc'*"
// The calculator job and a list row carry fields that only some steps read
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_gate_math.sv" -match "*'job_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_gate_math.sv" -match "*'quotient_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/time/bj_gate_ttc.sv" -match "*'nxt_row_i'*"
// The list controller takes the arbiter's index and leaves its one-hot grant open
lint_off -rule PINCONNECTEMPTY -file "*rtl/time/bj_gate_params.sv"
