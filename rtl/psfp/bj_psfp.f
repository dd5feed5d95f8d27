rtl/psfp/bj_psfp_pkg.sv
rtl/psfp/bj_psfp_sid.sv
rtl/psfp/bj_psfp_wildcard.sv
rtl/psfp/bj_psfp_gate.sv
rtl/psfp/bj_psfp_meter.sv
rtl/psfp/bj_psfp.sv
