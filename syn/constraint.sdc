# Bojnice-TSN core clock, 320 MHz (ASAP7 units are picoseconds)

set clk_period 3125
set io_max_fraction 0.25
set io_min_fraction 0.05

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every port except the clock sees a neighbour's register through a quarter
# of the period. The reset comes from the synchronizer flop in front of the
# core, so its release is timed like any other input, as recovery and
# removal at the asynchronous clear pins. Floorplan switches those checks
# off in syn/preplace.tcl, before the reset net is buffered.
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $io_max_fraction}] -clock clk_i $inputs
set_input_delay -min [expr {$clk_period * $io_min_fraction}] -clock clk_i $inputs
set_output_delay -max [expr {$clk_period * $io_max_fraction}] -clock clk_i [all_outputs]
set_output_delay -min [expr {$clk_period * $io_min_fraction}] -clock clk_i [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
