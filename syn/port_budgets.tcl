# Unit port budgets from the whole-design timing

# The whole design is linked from its unit netlists and timed with the bridge's
# own port delays. Every unit port bit then gets a boundary time, the latest
# time after the clock at which its signal may cross the unit boundary. The
# driving unit sees the boundary time as its output's required time and every
# receiving unit sees it as its input's arrival time, so the two budgets of a
# boundary add up to exactly one period, less any top-level gates between
# them. Each unit port on the worst path through a boundary first gets up to
# 150 ps of the path's slack for the wires and buffers that placement adds, an
# equal part of it when the slack is smaller, and the rest of the slack is
# shared in proportion to the delay on each side. The path's driving and
# receiving unit have one port on it each, and every unit that it crosses
# without a register, as the feedthrough lists of make budgets give them, has
# two: an input and an output, each buffered, with the wire between. A unit
# input fed only from a bridge input keeps all of its slack, and so does a
# unit output read only at a bridge output, whose required time comes from the
# bridge port's own delay. An output that a unit input reaches without a
# register is then moved no earlier than the input's boundary time plus the
# delay between them, and the inputs it feeds are moved with it. A port on no
# timed path of the bridge gets half the period, so that every port of every
# unit has a maximum delay.

set period 2220.0
set allowance 150.0
set out_file $::env(SYN_BUDGETS)

foreach lib $::env(SYN_STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design tcb_iocb
read_sdc syn/top_timing.sdc

# Worst arrival and required time over a list of leaf pins. A pin on no
# timed path reports an infinite slack and is left out.
proc pin_times {pins} {
  set arrival ""
  set required ""
  foreach pin $pins {
    foreach edge {rise fall} {
      set slack [get_property $pin slack_max_$edge]
      set time [get_property $pin arrival_max_$edge]
      if {![string is double -strict $slack] || ![string is double -strict $time]
          || abs($slack) > 1e20 || abs($time) > 1e20} {
        continue
      }
      if {$arrival eq "" || $time > $arrival} {
        set arrival $time
      }
      if {$required eq "" || $time + $slack < $required} {
        set required [expr {$time + $slack}]
      }
    }
  }
  return [list $arrival $required]
}

# Leaf pins of a top-level net, by the unit that holds them ("" at the top)
proc net_leaves {net} {
  set leaves {}
  set iter [$net connected_pin_iterator]
  while {[$iter has_next]} {
    set pin [$iter next]
    if {[get_property $pin is_hierarchical]} {
      continue
    }
    set path [split [get_full_name $pin] /]
    set owner [expr {[llength $path] > 2 ? [lindex $path 0] : ""}]
    lappend leaves [list $owner $pin [get_property $pin direction]]
  }
  $iter finish
  return $leaves
}

# Collect every unit port bit with its top-level net
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    set name [get_full_name $cell]
    lappend units $name
    set module($name) [lindex [split [get_property $cell ref_name] {$}] 0]
  }
}
set bits {}
foreach unit $units {
  foreach hpin [get_pins $unit/*] {
    set port [string range [get_full_name $hpin] [string length $unit/] end]
    if {$port eq "clk" || $port eq "rst_n"} {
      continue
    }
    set net [lindex [get_nets -of_objects $hpin] 0]
    if {$net eq ""} {
      continue
    }
    lappend bits [list $unit $port [get_property $hpin direction] $net]
  }
}

# Top-level gates: the nets each one reads and drives
set top_gates {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ins {}
  set outs {}
  foreach pin [get_pins -of_objects $cell] {
    set net [lindex [get_nets -of_objects $pin] 0]
    if {$net eq ""} {
      continue
    }
    if {[get_property $pin direction] eq "output"} {
      lappend outs [get_full_name $net]
    } else {
      lappend ins [get_full_name $net]
    }
  }
  foreach in $ins {
    lappend gate_fanout($in) {*}$outs
  }
  foreach out $outs {
    lappend gate_fanin($out) {*}$ins
  }
}

# Nets that carry a unit output, and unit inputs by net
foreach bit $bits {
  lassign $bit unit port direction net
  set key [get_full_name $net]
  if {$direction eq "output"} {
    set unit_driven($key) 1
  } else {
    lappend net_inputs($key) "$unit $port"
  }
}

# A unit input is fed by a unit when a unit output reaches it through top
# gates, and is fed from the bridge's ports otherwise
proc fed_by_unit {net seen} {
  global unit_driven gate_fanin
  if {[info exists unit_driven($net)]} {
    return 1
  }
  if {[lsearch -exact $seen $net] >= 0 || ![info exists gate_fanin($net)]} {
    return 0
  }
  foreach in $gate_fanin($net) {
    if {[fed_by_unit $in [concat $seen $net]]} {
      return 1
    }
  }
  return 0
}

# Unit inputs reached from a net through top gates
proc reached_inputs {net seen} {
  global net_inputs gate_fanout
  set found {}
  if {[info exists net_inputs($net)]} {
    set found $net_inputs($net)
  }
  if {[lsearch -exact $seen $net] < 0 && [info exists gate_fanout($net)]} {
    foreach out $gate_fanout($net) {
      lappend found {*}[reached_inputs $out [concat $seen $net]]
    }
  }
  return $found
}

# Paths through each unit without a register, read from the feedthrough lists
# of make budgets ("feed input output delay" per line)
set feeds {}
foreach unit $units {
  set file [open [file join $::env(SYN_FEEDS) $unit.feed]]
  foreach line [split [read $file] "\n"] {
    if {[lindex $line 0] eq "feed"} {
      lappend feeds [list $unit {*}[lrange $line 1 3]]
    }
  }
  close $file
}
foreach feed $feeds {
  lassign $feed unit input output delay
  lappend feed_in($unit,$output) [list $input $delay]
  lappend feed_out($unit,$input) [list $output $delay]
}

# Arrival and required time of every unit input bit
foreach bit $bits {
  lassign $bit unit port direction net
  if {$direction eq "output"} {
    continue
  }
  set pins {}
  foreach leaf [net_leaves $net] {
    lassign $leaf owner pin pin_direction
    if {$owner eq $unit && $pin_direction ne "output"} {
      lappend pins $pin
    }
  }
  lassign [pin_times $pins] arrival required
  if {$arrival eq "" || $required eq ""} {
    set boundary($unit,$port) none
    continue
  }
  set arrival_at($unit,$port) $arrival
  set required_at($unit,$port) $required
  set from_unit($unit,$port) [fed_by_unit [get_full_name $net] {}]
}

# Arrival and required time of every unit output bit, and the unit inputs
# that it reaches. Its loads are the input pins of other units and of top
# gates, and the bridge output ports on its net.
foreach bit $bits {
  lassign $bit unit port direction net
  if {$direction ne "output"} {
    continue
  }
  set own {}
  set loads {}
  foreach leaf [net_leaves $net] {
    lassign $leaf owner pin pin_direction
    if {$owner eq $unit && $pin_direction eq "output"} {
      lappend own $pin
    } elseif {$owner ne $unit && ($pin_direction ne "output" || [get_property $pin is_port])} {
      lappend loads $pin
    }
  }
  lassign [pin_times $own] arrival unused
  lassign [pin_times $loads] unused required
  if {$arrival eq "" || $required eq ""} {
    set boundary($unit,$port) none
    continue
  }
  set arrival_at($unit,$port) $arrival
  set required_at($unit,$port) $required
  set fed($unit,$port) [reached_inputs [get_full_name $net] {}]
  foreach input $fed($unit,$port) {
    lassign $input other other_port
    lappend drivers($other,$other_port) "$unit,$port"
  }
}

# Unit boundaries that the worst path through a port crosses before and after
# it. A path goes on through a unit from an input to an output when that output
# is reached from it without a register and the two times agree within 20 ps:
# backwards from the input whose arrival plus the delay is latest, if it comes
# that near the output's arrival, and forwards through every output whose
# required time less the delay comes that near the input's.
proc crossed_before {key} {
  global drivers feed_in arrival_at crossed_earlier chain_start
  if {[info exists crossed_earlier($key)]} {
    return $crossed_earlier($key)
  }
  set crossed_earlier($key) 0
  set chain_start($key) $key
  set count 0
  if {[info exists drivers($key)]} {
    foreach source $drivers($key) {
      lassign [split $source ,] unit port
      set latest ""
      if {[info exists feed_in($source)]} {
        foreach entry $feed_in($source) {
          lassign $entry input delay
          if {[info exists arrival_at($unit,$input)] &&
              ($latest eq "" || $arrival_at($unit,$input) + $delay > $latest)} {
            set latest [expr {$arrival_at($unit,$input) + $delay}]
            set through $unit,$input
          }
        }
      }
      if {$latest ne "" && $latest >= $arrival_at($source) - 20.0} {
        set crossed [expr {1 + [crossed_before $through]}]
        if {$crossed > $count} {
          set count $crossed
          set chain_start($key) $chain_start($through)
        }
      }
    }
  }
  set crossed_earlier($key) $count
  return $count
}
proc crossed_after {key} {
  global fed feed_out required_at crossed_later
  if {[info exists crossed_later($key)]} {
    return $crossed_later($key)
  }
  set crossed_later($key) 0
  set count 0
  lassign [split $key ,] unit port
  if {[info exists feed_out($key)] && [info exists required_at($key)]} {
    foreach entry $feed_out($key) {
      lassign $entry output delay
      if {![info exists required_at($unit,$output)] ||
          $required_at($unit,$output) - $delay > $required_at($key) + 20.0} {
        continue
      }
      foreach target $fed($unit,$output) {
        lassign $target other other_port
        set count [expr {max($count, 1 + [crossed_after $other,$other_port])}]
      }
    }
  }
  set crossed_later($key) $count
  return $count
}

# Boundary time of every unit input bit, and the share of its slack that the
# driving side may use. A path that crosses n units without a register has
# 2n + 2 unit ports on it: one in its driving unit, one in its receiving unit
# and two in each unit it crosses. A path from a bridge input has no driving
# unit and one port less. The driving side holds the driving unit's port and
# both ports of each unit crossed before the boundary.
set timed 0
foreach bit $bits {
  lassign $bit unit port direction net
  if {$direction eq "output" || ![info exists required_at($unit,$port)]} {
    continue
  }
  set arrival $arrival_at($unit,$port)
  set required $required_at($unit,$port)
  set slack [expr {$required - $arrival}]
  set share 0.0
  if {$from_unit($unit,$port) && $slack > 0} {
    set ahead [crossed_before $unit,$port]
    set driving $from_unit($chain_start($unit,$port))
    set ports_on_path [expr {2 * ($ahead + [crossed_after $unit,$port]) + $driving + 1}]
    set after [expr {$period - $required}]
    set each [expr {min($allowance, $slack / $ports_on_path)}]
    set rest [expr {$slack - $ports_on_path * $each}]
    set share [expr {(2 * $ahead + $driving) * $each + $rest * max($arrival, 0.0) / max($arrival + $after, 1.0)}]
  }
  set boundary($unit,$port) [expr {$arrival + $share}]
  set driver_share($unit,$port) $share
  incr timed
}

# Boundary time of every unit output bit: its own arrival plus the smallest
# share left to it by the inputs it reaches, or all of its slack when it
# reaches only bridge outputs
foreach bit $bits {
  lassign $bit unit port direction net
  if {$direction ne "output" || ![info exists required_at($unit,$port)]} {
    continue
  }
  set share [expr {$required_at($unit,$port) - $arrival_at($unit,$port)}]
  foreach input $fed($unit,$port) {
    lassign $input other other_port
    if {[info exists driver_share($other,$other_port)]} {
      set share [expr {min($share, $driver_share($other,$other_port))}]
    }
  }
  set boundary($unit,$port) [expr {$arrival_at($unit,$port) + max($share, 0.0)}]
  incr timed
}

proc is_time {value} {
  return [expr {$value ne "none"}]
}

# Move outputs behind the inputs that reach them inside their unit
set moved 1
set rounds 0
while {$moved} {
  set moved 0
  incr rounds
  if {$rounds > 20} {
    error "budgets: feedthrough times did not settle in 20 rounds"
  }
  foreach feed $feeds {
    lassign $feed unit input output delay
    if {![info exists boundary($unit,$input)] || ![info exists boundary($unit,$output)]} {
      continue
    }
    if {![is_time $boundary($unit,$input)] || ![is_time $boundary($unit,$output)]} {
      continue
    }
    set earliest [expr {$boundary($unit,$input) + $delay + 2.0}]
    if {$boundary($unit,$output) >= $earliest - 1.0} {
      continue
    }
    set boundary($unit,$output) $earliest
    set moved 1
    set fed_through($unit,$output) 1
    set fed_through($unit,$input) 1
    foreach target $fed($unit,$output) {
      lassign $target other other_port
      if {![info exists boundary($other,$other_port)] || ![is_time $boundary($other,$other_port)]} {
        continue
      }
      set gap [expr {max($arrival_at($other,$other_port) - $arrival_at($unit,$output), 0.0)}]
      set boundary($other,$other_port) [expr {max($boundary($other,$other_port), $earliest + $gap)}]
      set fed_through($other,$other_port) 1
    }
  }
}
puts "budgets: [llength $feeds] feedthrough paths, settled in $rounds rounds"

# Give every port on no timed path half the period
set untimed_bits 0
foreach bit $bits {
  lassign $bit unit port
  if {$boundary($unit,$port) eq "none"} {
    set boundary($unit,$port) [expr {0.5 * $period}]
    set no_path($unit,$port) 1
    incr untimed_bits
  }
}

# Merge the bits of a bus whose boundary times lie within 10 ps, taking the
# latest input time and the earliest output time so that budgets still add up
# to at least one period. Bits moved for a path through a unit keep their own
# times.
set lines {}
set worst_bus ""
foreach unit $units {
  set buses {}
  foreach bit $bits {
    lassign $bit bit_unit port direction
    if {$bit_unit ne $unit} {
      continue
    }
    set bus [regsub {\[[0-9]+\]$} $port {}]
    if {![info exists members($unit,$bus)]} {
      lappend buses $bus
      set members($unit,$bus) {}
      set bus_direction($unit,$bus) $direction
    }
    lappend members($unit,$bus) $port
  }
  foreach bus $buses {
    set values {}
    set untimed 0
    set keep 0
    foreach port $members($unit,$bus) {
      if {[info exists fed_through($unit,$port)]} {
        set keep 1
      }
      if {[info exists no_path($unit,$port)]} {
        incr untimed
      }
      lappend values $boundary($unit,$port)
    }
    set input [expr {$bus_direction($unit,$bus) ne "output"}]
    set whole [expr {$untimed == 0 || $untimed == [llength $values]}]
    if {!$keep && $whole && [tcl::mathfunc::max {*}$values] - [tcl::mathfunc::min {*}$values] <= 10.0} {
      set value [expr {$input ? ceil([tcl::mathfunc::max {*}$values]) :
        floor([tcl::mathfunc::min {*}$values])}]
      lappend lines [list $module($unit) $bus [format %.0f $value]]
    } else {
      foreach port $members($unit,$bus) {
        set value [expr {$input ? ceil($boundary($unit,$port)) : floor($boundary($unit,$port))}]
        lappend lines [list $module($unit) $port [format %.0f $value]]
      }
    }
  }
}

# Write the table
set file [open $out_file w]
puts $file "# Unit port budgets"
puts $file ""
puts $file "# Generated by syn/port_budgets.tcl (make budgets) from the whole-design"
puts $file "# timing of the layout size. Each entry gives a port or bus of a unit and its"
puts $file "# boundary time in ps after the clock, which is half the period where no timed"
puts $file "# path of the bridge uses the port. Edit the generator, not this file."
puts $file "array set port_boundary \{"
foreach line $lines {
  lassign $line unit_module port value
  puts $file "  [list $unit_module:$port] $value"
}
puts $file "\}"
close $file

puts "budgets: [llength $units] units, $timed timed port bits, $untimed_bits untimed, [llength $lines] entries"
report_worst_slack -max -digits 1
