rtl/mgmt/bj_mgmt_axil.sv
rtl/mgmt/bj_mgmt_regs.sv
rtl/mgmt/bj_mgmt_table.sv
rtl/mgmt/bj_mgmt_counters.sv
rtl/mgmt/bj_mgmt.sv
