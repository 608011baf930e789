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

# Search one input bus at a time, so every input that reaches an output is
# listed and not only the worst one
set buses [dict create]
foreach port $inputs {
  dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
}
set count 0
dict for {bus ports} $buses {
  foreach path [find_timing_paths -from $ports -to [all_outputs] -path_delay max \
      -group_path_count 10000000 -endpoint_path_count [expr {2 * [llength $ports]}] \
      -unique_paths_to_endpoint] {
    puts [format "feed %s %s %.1f" [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [expr {$period - [get_property $path slack]}]]
    incr count
  }
}
puts "feeds $count"
