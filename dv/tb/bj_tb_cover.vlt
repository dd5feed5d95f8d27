`verilator_config
// Line coverage counts the design only. The testbench's covergroups are user coverage and stay on.
coverage_off -file "*dv/*"
