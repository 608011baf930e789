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
read_sdc syn/unit_timing.sdc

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
puts [format "%-20s %-20s %9s %7s" instance module cells macros]
set total $top_cells
foreach name $units {
  puts [format "%-20s %-20s %9d %7d" $name $module($name) $count($name) $macros($name)]
  incr total $count($name)
}
puts [format "%-20s %-20s %9d" (top) $top $top_cells]
puts "cells $total"

# Group paths by the unit they end in, so every unit shows its worst path
foreach name $units {
  group_path -name $name -to $leaves($name)
}

# Report the worst slack, and the worst path and failing endpoints of each unit
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1
