# Unit port boundary check

# Load the cells, the netlists and the boundary table
puts "port check: reading [llength $::env(SYN_NETLIST)] netlists"
foreach lib $::env(SYN_STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design tcb_iocb
read_sdc [file join [file dirname [info script]] top_timing.sdc]
source $::env(SYN_BUDGETS)
if {![array exists port_boundary]} {
  error "port check: $::env(SYN_BUDGETS) defines no port_boundary table"
}
set period [format %.0f [get_property [get_clocks clk] period]]
puts "port check: linked tcb_iocb, [array size port_boundary] table entries,\
  period $period ps"

# Return the table value of a unit port bit from its own entry, else from its
# bus entry, as unit_ports.tcl looks it up, or default where it has neither
proc boundary_value {module name} {
  global port_boundary
  set bus [regsub {\[[0-9]+\]$} $name {}]
  foreach key [list $module:$name $module:$bus] {
    if {[info exists port_boundary($key)]} {
      return $port_boundary($key)
    }
  }
  return default
}

# Collect the nets reached from a top-level net through top-level gates, going
# from gate inputs to outputs (forward) or from outputs to inputs (backward)
proc gate_reach {net forward} {
  set reached [list $net]
  set queue [list $net]
  set seen($net) 1
  while {[llength $queue] > 0} {
    set queue [lassign $queue net]
    set pins [$net pin_iterator]
    while {[$pins has_next]} {
      set pin [$pins next]
      if {![$pin is_leaf] || ($forward ? ![$pin is_load] : ![$pin is_driver])} {
        continue
      }
      set gate_pins [[$pin instance] pin_iterator]
      while {[$gate_pins has_next]} {
        set gate_pin [$gate_pins next]
        set next [$gate_pin net]
        if {$next eq "NULL" || [info exists seen($next)]} {
          continue
        }
        if {$forward ? [$gate_pin is_driver] : [$gate_pin is_load]} {
          set seen($next) 1
          lappend reached $next
          lappend queue $next
        }
      }
      $gate_pins finish
    }
    $pins finish
  }
  return $reached
}

# Tell whether a top-level net reaches a port of the bridge
proc on_bridge_port {net} {
  if {$net eq "NULL"} {
    return 0
  }
  foreach forward {1 0} {
    foreach reached [gate_reach $net $forward] {
      if {[llength [$reached ports]] > 0} {
        return 1
      }
    }
  }
  return 0
}

# Tell whether a unit port bit is on a timed path. Inputs look at the unit's
# own loads, outputs at the unit's own driver and at every load of the net.
proc on_timed_path {pin unit} {
  set term [$pin term]
  if {$term eq "NULL" || [$term net] eq "NULL"} {
    return 0
  }
  set output [expr {[get_property $pin direction] eq "output"}]
  set leaves [[$term net] connected_pin_iterator]
  set timed 0
  while {!$timed && [$leaves has_next]} {
    set leaf [$leaves next]
    if {![$leaf is_leaf]} {
      continue
    }
    set own [string match $unit/* [get_full_name $leaf]]
    if {$output ? ($own || [$leaf is_load]) : ($own && [$leaf is_load])} {
      set slack [get_property $leaf slack_max]
      set timed [expr {[string is double -strict $slack] && abs($slack) < 1e29}]
    }
  }
  $leaves finish
  return $timed
}

# Classify every data port bit of every unit. A bit on no timed path still
# needs a number, because every unit port must carry a maximum delay.
array set count {bits 0 bridge 0 timed 0 untimed 0}
array set lacking {bridge 0 timed 0 untimed 0}
set defaulted {}
set missing {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  set unit [get_full_name $cell]
  set module [lindex [split [get_property $cell ref_name] {$}] 0]
  set unit_bits 0
  set unit_missing 0
  foreach pin [get_pins $unit/*] {
    set name [$pin port_name]
    if {$name eq "clk" || $name eq "rst_n"} {
      continue
    }
    if {[on_bridge_port [$pin net]]} {
      set class bridge
    } elseif {[on_timed_path $pin $unit]} {
      set class timed
    } else {
      set class untimed
    }
    incr count($class)
    incr count(bits)
    incr unit_bits
    set value [boundary_value $module $name]
    if {$value eq "default"} {
      lappend defaulted [list $module:$name $class]
    } elseif {![string is double -strict $value]} {
      lappend missing [list $module:$name $class]
      incr lacking($class)
      incr unit_missing
    }
  }
  puts "port check: $unit $module, $unit_bits port bits, $unit_missing without a\
    maximum delay"
}

# Fail when the design gave nothing to check
if {$count(bits) == 0} {
  error "port check: no unit port bits found in tcb_iocb"
}

# Print up to 200 bits of a list with their classes
proc list_bits {bits label} {
  set names {bridge "bridge port" timed timed untimed untimed}
  foreach bit [lrange $bits 0 199] {
    lassign $bit name class
    puts "port check: $label: $name ([dict get $names $class])"
  }
  if {[llength $bits] > 200} {
    puts "port check: $label: [expr {[llength $bits] - 200}] more bits not listed"
  }
}

# Summarize, then list the defaulted bits and those without a maximum delay
puts "port check: $count(bits) unit port bits, $count(bridge) on bridge ports,\
  $count(timed) on timed paths, [llength $defaulted] defaulted,\
  [llength $missing] without a maximum delay"
puts "port check: without a maximum delay: $lacking(bridge) on bridge ports,\
  $lacking(timed) on timed paths, $lacking(untimed) on neither"
list_bits $defaulted "defaulted to half the period"
list_bits $missing "no maximum delay"
if {[llength $missing] > 0} {
  error "port check: [llength $missing] unit port bits without a maximum delay"
}
puts "port check: passed"
