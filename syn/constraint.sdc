# Bojnice-TSN core clock, 320 MHz (ASAP7 units are picoseconds)

set clk_period 3125
set io_max_fraction 0.25
set io_min_fraction 0.05

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every port except the clock and the reset sees a neighbour's register
# through a quarter of the period
set data_inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max [expr {$clk_period * $io_max_fraction}] -clock clk_i $data_inputs
set_input_delay -min [expr {$clk_period * $io_min_fraction}] -clock clk_i $data_inputs
set_output_delay -max [expr {$clk_period * $io_max_fraction}] -clock clk_i [all_outputs]
set_output_delay -min [expr {$clk_period * $io_min_fraction}] -clock clk_i [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The reset input is asynchronous and is not buffered until placement, so
# only data pins are timed before then
set_false_path -from [get_ports rst_ni]
