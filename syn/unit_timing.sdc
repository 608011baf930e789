# Unit timing constraints

# Units follow the ASAP7 Liberty (ps, fF)
set clock_period 2220

create_clock -name clk -period $clock_period [get_ports clk]

# Give each port its budget from the boundary table
source $::env(UNIT_PORTS)
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_unit_port_delays $clock_period $data_inputs [all_outputs]

# Reset comes from the bridge's own port, whose neighbour takes 30% of the period
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk [get_ports rst_n]

# Give every port the layout's minimum delays
set_input_delay -min 20 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay -min -20 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Reset is timed: the layout synthesis has buffered it, and it has no driving
# cell here, as in the segments that syn/port_maxmin.py reads
