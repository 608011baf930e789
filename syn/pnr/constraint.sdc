# Unit layout constraints

# ASAP7 Liberty units (ps, fF)
set clock_period 2220
set io_min_delay 20

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are measured from the clock at one of the unit's own registers,
# so after clock tree synthesis a neighbouring unit is modelled on a balanced
# tree at each corner instead of launching at the clock port. The register is
# a flop of the unit, never a hardened block, whose clock pin clock tree
# synthesis drives early by the block's own insertion delay.
set reference ""
foreach pin [all_registers -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference $pin
    break
  }
}
if {$reference eq ""} {
  error "constraint.sdc: no flop clock pin to measure port delays from"
}
set inputs [delete_from_list [all_inputs] [get_ports clk]]

# Give each port its budget from the boundary table, so the driving unit's
# output delay and the receiving unit's input delay add up to one period
source $::env(UNIT_PORTS)
set_unit_port_delays $clock_period [delete_from_list $inputs [get_ports rst_n]] [all_outputs] \
  -reference_pin $reference

# Reset comes from the bridge's own port, whose neighbour takes 30% of the period.
# It is timed from the first step: the unit netlist arrives with its buffer
# tree, and the port budgets leave room for the paths from reset to outputs.
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk -reference_pin $reference \
  [get_ports rst_n]

# A neighbouring register changes its output no earlier than 20 ps after its
# clock, below any clock-to-output at the fast corner, and needs the same
# 20 ps of hold from this unit.
set_input_delay -min $io_min_delay -clock clk -reference_pin $reference $inputs
set_output_delay -min [expr {-$io_min_delay}] -clock clk -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
