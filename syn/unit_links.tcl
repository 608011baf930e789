# Top-level links between unit ports

foreach lib $::env(SYN_STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design tcb_iocb
read_sdc [file join [file dirname [info script]] top_timing.sdc]

# List every unit port bit with its top-level net
set bits 0
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  set unit [get_full_name $cell]
  set module [lindex [split [get_property $cell ref_name] {$}] 0]
  puts "unit $unit $module"
  foreach pin [get_pins $unit/*] {
    set port [$pin port_name]
    if {$port eq "clk" || $port eq "rst_n"} {
      continue
    }
    set net [$pin net]
    set name [expr {$net eq "NULL" ? "-" : [get_full_name $net]}]
    puts "bit $unit $port [get_property $pin direction] $name"
    incr bits
  }
}

# List the bridge's data ports with their nets
set ports 0
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "rst_n"} {
    continue
  }
  puts "bridge $name [get_property $port direction] [get_full_name [get_nets $name]]"
  incr ports
}

# List every top-level gate with its pins and the worst delay of each arc
set gates 0
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  puts "gate $name [get_property $cell ref_name]"
  foreach pin [get_pins -of_objects $cell] {
    set net [$pin net]
    set net_name [expr {$net eq "NULL" ? "-" : [get_full_name $net]}]
    puts "pin $name [$pin port_name] [get_property $pin direction] $net_name"
  }
  foreach from [get_pins -of_objects $cell -filter "direction == input"] {
    foreach to [get_pins -of_objects $cell -filter "direction == output"] {
      foreach edge [get_timing_edges -from $from -to $to] {
        set delays {}
        foreach property {delay_max_rise delay_max_fall} {
          set delay [get_property $edge $property]
          if {[string is double -strict $delay]} {
            lappend delays $delay
          }
        }
        if {[llength $delays] > 0} {
          puts [format "arc %s %s %s %.1f" $name [$from port_name] [$to port_name] \
            [tcl::mathfunc::max {*}$delays]]
        }
      }
    }
  }
  incr gates
}

puts "links: $bits unit port bits, $ports bridge ports, $gates top gates"
report_worst_slack -max -digits 1
