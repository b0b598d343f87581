# 390.625 MHz stream clock; ASAP7 libraries are in picoseconds
set clk_period 2560
create_clock -name clk -period $clk_period [get_ports clk]

# Hold compares two paths from the same edge, so jitter does not count there
# and its margin is smaller than that of setup.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Ports are taken to be registered on the far side, with 30% of the period
# spent outside the block. The same numbers hold for a unit laid out alone.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -clock clk -max [expr {$clk_period * 0.3}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.3}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# The synchronous reset comes straight from a register outside and gets
# nearly the whole cycle, because its tree is only built at placement.
set_input_delay -clock clk -max 50 [get_ports rst_n]
set_input_delay -clock clk -min 20 [get_ports rst_n]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
