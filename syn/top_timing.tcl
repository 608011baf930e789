# Whole-design timing and cells per unit

set top $::env(SYN_TOP)

# Load the slow-corner cells, the macro and the netlist
foreach lib $::env(SYN_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc syn/unit_timing.sdc

# Count the cells and macros of each unit, and the cells left at the top
puts [format "%-20s %-20s %9s %7s" instance module cells macros]
set total 0
set top_cells 0
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    incr top_cells
    continue
  }
  set name [get_full_name $cell]
  set module [lindex [split [get_property $cell ref_name] {$}] 0]
  set count 0
  set macros 0
  foreach leaf [get_cells $name/*] {
    incr count
    if {[string match fakeregfile* [get_property $leaf ref_name]]} {
      incr macros
    }
  }
  puts [format "%-20s %-20s %9d %7d" $name $module $count $macros]
  incr total $count
}
puts [format "%-20s %-20s %9d" (top) $top $top_cells]
puts "cells [expr {$total + $top_cells}]"

# Report the worst slack and paths
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 1
