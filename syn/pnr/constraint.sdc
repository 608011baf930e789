# Unit layout constraints

# ASAP7 Liberty units (ps, fF)
set clock_period 2220
set io_max_delay [expr {0.50 * $clock_period}]
set io_min_delay 20

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are measured from the clock at one of the unit's own registers,
# so after clock tree synthesis a neighbouring unit is modelled on a balanced
# tree at each corner instead of launching at the clock port.
set reference [lindex [all_registers -clock_pins] 0]
set inputs [delete_from_list [all_inputs] [get_ports clk]]

# Split the period evenly at every boundary between units, so the driving
# unit's output delay and the receiving unit's input delay add up to one period
set_input_delay -max $io_max_delay -clock clk -reference_pin $reference $inputs
set_output_delay -max $io_max_delay -clock clk -reference_pin $reference [all_outputs]

# A neighbouring register changes its output no earlier than 20 ps after its
# clock, below any clock-to-output at the fast corner, and needs the same
# 20 ps of hold from this unit.
set_input_delay -min $io_min_delay -clock clk -reference_pin $reference $inputs
set_output_delay -min [expr {-$io_min_delay}] -clock clk -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# Leave reset untimed until placement has buffered it. The flow removes this
# exception before clock tree synthesis, so reset is timed from there on.
set_false_path -from [get_ports rst_n]
