# Whole-design timing and cells per unit

set top $::env(SYN_TOP)

# Load the slow-corner cells, the macro and the netlist
foreach lib $::env(SYN_STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $top
read_sdc syn/top_timing.sdc

# Count the leaf cells and macros of each unit, and the cells left at the top
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    set name [get_full_name $cell]
    lappend units $name
    set module($name) [lindex [split [get_property $cell ref_name] {$}] 0]
    set count($name) 0
    set macros($name) 0
    set leaves($name) {}
  }
}
set top_cells 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set path [split [get_full_name $cell] /]
  set name [lindex $path 0]
  if {[llength $path] == 1} {
    incr top_cells
    continue
  }
  incr count($name)
  lappend leaves($name) $cell
  if {[string match fakeregfile* [get_property $cell ref_name]]} {
    incr macros($name)
  }
}

# Group paths by the unit they end in, so every unit has its own worst path
foreach name $units {
  group_path -name $name -to $leaves($name)
}

# Print cells and worst setup slack per unit
puts "== units"
puts [format "%-20s %-20s %9s %7s %10s" instance module cells macros slack_ps]
set total $top_cells
foreach name $units {
  set ends [find_timing_paths -path_delay max -path_group $name -group_path_count 1]
  if {[llength $ends] == 1} {
    set slack [format %.1f [get_property [lindex $ends 0] slack]]
  } else {
    set slack none
  }
  puts [format "unit %-20s %-20s %9d %7d %10s" $name $module($name) $count($name) \
    $macros($name) $slack]
  incr total $count($name)
}
puts [format "%-20s %-20s %9d" (top) $top $top_cells]
puts "units [llength $units]"
puts "cells $total"

# List the ten worst endpoints of the whole netlist
puts "== worst paths"
set ends [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack]
set rank 0
foreach end [lrange $ends 0 9] {
  incr rank
  puts [format "path %2d %10.1f ps  %s -> %s" $rank [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]]]
}
puts "paths $rank"

# Find combinational paths from input ports to output ports. Reset is left
# out, and the inputs are searched a bus at a time, so each found pair names
# the input bus and the output bit.
puts "== port to port"
set buses {}
foreach port [all_inputs] {
  set bus [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {$bus eq "clk" || $bus eq "rst_n"} {
    continue
  }
  if {![info exists bus_ports($bus)]} {
    lappend buses $bus
    set bus_ports($bus) {}
  }
  lappend bus_ports($bus) $port
}
set through 0
foreach bus $buses {
  set ends [find_timing_paths -from $bus_ports($bus) -to [all_outputs] -unconstrained \
    -path_delay max -group_path_count 100000 -endpoint_path_count 1]
  foreach end $ends {
    incr through
    puts [format "through %s -> %s (from %s, slack %.1f ps)" $bus \
      [get_full_name [get_property $end endpoint]] \
      [get_full_name [get_property $end startpoint]] [get_property $end slack]]
  }
}
puts "input buses [llength $buses]"
puts "port paths $through"

# Report the worst slack, the worst path of each unit and the failing endpoints
puts "== timing"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1
puts "== end"
