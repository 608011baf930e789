# Unit port delays from the boundary table

source [file join [file dirname [info script]] port_boundaries.tcl]

# Return the boundary time of a port of the current unit: its own entry, its
# bus's entry, or half the period where the table has neither
proc port_boundary_time {port period} {
  global port_boundary
  set module [lindex [split [current_design] {$}] 0]
  set name [get_full_name $port]
  set bus [regsub {\[[0-9]+\]$} $name {}]
  foreach key [list $module:$name $module:$bus] {
    if {[info exists port_boundary($key)]} {
      return $port_boundary($key)
    }
  }
  return [expr {0.5 * $period}]
}

# Set the maximum delay of every data port from its boundary time, grouped by
# value. A port that no timed path of the bridge uses is left untimed.
proc set_unit_port_delays {period inputs outputs args} {
  set groups [dict create]
  foreach port $inputs {
    set time [port_boundary_time $port $period]
    if {$time ne "none"} {
      dict lappend groups [list input $time] $port
    }
  }
  foreach port $outputs {
    set time [port_boundary_time $port $period]
    if {$time ne "none"} {
      dict lappend groups [list output [expr {$period - $time}]] $port
    }
  }
  dict for {key ports} $groups {
    lassign $key direction delay
    set_${direction}_delay -max $delay -clock clk {*}$args $ports
  }
}
