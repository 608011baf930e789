# Register paths of one unit

foreach lib $::env(SYN_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)

# Drive and load the ports as syn/unit_timing.sdc does
set period 2220.0
create_clock -name clk -period $period [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set outputs [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 $outputs

# Return the worst slack through a port, or nothing when no path is timed.
# Confirm a zero slack with a path search, because a port that connects to
# nothing also reports a slack of zero.
proc port_slack {port direction} {
  set slack [get_property $port slack_max]
  if {![string is double -strict $slack] || abs($slack) > 1e20} {
    return ""
  }
  if {$slack == 0.0 && [llength [find_timing_paths -$direction $port -path_delay max]] == 0} {
    return ""
  }
  return $slack
}

# Time every input at the clock with the outputs left open, so each input's
# slack comes from the registers it reaches and gives its delay to them
set_input_delay 0 -clock clk $inputs
set count 0
foreach port $inputs {
  set slack [port_slack $port from]
  if {$slack ne ""} {
    puts [format "in2reg %s %.1f" [get_full_name $port] [expr {$period - $slack}]]
    incr count
  }
}
puts "segments: $count inputs reach a register"

# Time every output against the clock with the inputs cut off, so each
# output's slack comes from the registers that drive it
set_false_path -from $inputs
set_output_delay 0 -clock clk $outputs
set count 0
foreach port $outputs {
  set slack [port_slack $port to]
  if {$slack ne ""} {
    puts [format "reg2out %s %.1f" [get_full_name $port] [expr {$period - $slack}]]
    incr count
  }
}
puts "segments: $count outputs driven from a register"

# Time reset against the clock with the registers cut off, so each output's
# slack gives its delay from reset. Reset has no driving cell here, because it
# has no buffer tree before placement; the budgets leave the tree its margin.
set_false_path -from [all_registers -clock_pins]
set_input_delay 0 -clock clk [get_ports rst_n]
set count 0
foreach path [find_timing_paths -from [get_ports rst_n] -to $outputs -path_delay max \
    -group_path_count 10000000 -endpoint_path_count 1] {
  puts [format "reset2out %s %.1f" [get_full_name [get_property $path endpoint]] \
    [expr {$period - [get_property $path slack]}]]
  incr count
}
puts "segments: $count outputs driven from reset"
