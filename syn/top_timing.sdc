# Bridge timing constraints

# The bridge follows the ASAP7 Liberty (ps, fF)
set clock_period 2220
set io_fraction 0.30
set io_delay [expr {$io_fraction * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# Give the neighbour of every bridge port 30% of the period
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Reset comes from the bridge's own port too. It is timed with no driving
# cell, because the synthesis has already built its buffer tree.
set_input_delay $io_delay -clock clk [get_ports rst_n]
