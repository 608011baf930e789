# Unit port delays from the boundary table

source [file join [file dirname [info script]] port_boundaries.tcl]

# Return the boundary time of a port of the current unit: its own entry, its
# bus's entry, or, where the table has neither (the ports of a hardened block),
# a third of the period for an input and two thirds for an output. The block's
# paths through its ports are timed end to end in its parent's run, against
# the block's model; this default leaves a path that enters and leaves the
# block a third of the period in the block's own run, where half the period on
# each port would leave it none.
proc port_boundary_time {port period direction} {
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
  return [expr {($direction eq "input" ? 1.0 : 2.0) * $period / 3.0}]
}

# Set the maximum delay of every data port from its boundary time, grouped by
# value
proc set_unit_port_delays {period inputs outputs args} {
  set groups [dict create]
  foreach port $inputs {
    dict lappend groups [list input [port_boundary_time $port $period input]] $port
  }
  foreach port $outputs {
    dict lappend groups [list output [expr {$period - [port_boundary_time $port $period output]}]] $port
  }
  dict for {key ports} $groups {
    lassign $key direction delay
    set_${direction}_delay -max $delay -clock clk {*}$args $ports
  }
}
