# Unit port delays from the boundary table

source [file join [file dirname [info script]] port_boundaries.tcl]

# Return the boundary time of a port of the current unit: its own entry, its
# bus's entry, or half the period where the table has neither (the ports of a
# hardened block)
proc port_boundary_time {port period} {
  global port_boundary
  set module [lindex [split [current_design] {$}] 0]
  set name [get_full_name $port]
  set bus [regsub {\[[0-9]+\]$} $name {}]
  foreach key [list $module:$name $module:$bus] {
    if {[info exists port_boundary($key)]} {
      if {![string is double -strict $port_boundary($key)]} {
        error "unit ports: $key has no boundary time ($port_boundary($key))"
      }
      return $port_boundary($key)
    }
  }
  return [expr {0.5 * $period}]
}

# Set the maximum delay of every data port from its boundary time, grouped by
# value
proc set_unit_port_delays {period inputs outputs args} {
  set groups [dict create]
  foreach port $inputs {
    dict lappend groups [list input [port_boundary_time $port $period]] $port
  }
  foreach port $outputs {
    dict lappend groups [list output [expr {$period - [port_boundary_time $port $period]}]] $port
  }
  dict for {key ports} $groups {
    lassign $key direction delay
    set_${direction}_delay -max $delay -clock clk {*}$args $ports
  }
}
