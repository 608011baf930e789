# Combinational paths through one unit

foreach lib $::env(SYN_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)

# Time every input at the clock and every output against it, so an output's
# slack gives the delay from each input that reaches it
set period 2220.0
create_clock -name clk -period $period [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# Search from one input bit at a time, so that each output it reaches is
# listed once with its worst delay from that bit
set count 0
foreach port $inputs {
  foreach path [find_timing_paths -from $port -to [all_outputs] -path_delay max \
      -group_path_count 10000000 -endpoint_path_count 1] {
    puts [format "feed %s %s %.1f" [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [expr {$period - [get_property $path slack]}]]
    incr count
  }
}
puts "feeds $count"
