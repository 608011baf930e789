# Layout checks of one unit

source $::env(SCRIPTS_DIR)/load.tcl

set unit $::env(DESIGN_NAME)
set failures 0

proc fail {message} {
  puts "check: $::unit FAIL $message"
  incr ::failures
}

# Require the routed database, its parasitics and the router report
puts "check: $unit reading results in $::env(RESULTS_DIR)"
foreach file [list \
    $::env(RESULTS_DIR)/6_final.odb \
    $::env(RESULTS_DIR)/6_final.sdc \
    $::env(RESULTS_DIR)/6_final.spef \
    $::env(REPORTS_DIR)/5_route_drc.rpt] {
  if {![file exists $file]} {
    fail "missing [file tail $file]"
  }
}
if {$failures > 0} {
  exit 1
}

# Load the routed design with extracted parasitics
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Count cells and their area, leaving out fill, decap and tap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts [format "check: %s cells %d, area %.1f um2" $unit $cells $area]

# Count the cells of each hardened block in its own routed netlist, with the
# same exclusions, and give the unit's cells with every macro filled in
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK"} {
    dict incr macros [$master getName]
  }
}
set total $cells
dict for {macro count} $macros {
  set netlist [file join $::env(WORK_HOME) results $::env(PLATFORM) \
    $::env(DESIGN_NICKNAME)_$macro $::env(FLOW_VARIANT) 6_final.v]
  if {![file exists $netlist]} {
    continue
  }
  set macro_cells 0
  set macro_area 0.0
  set file [open $netlist]
  while {[gets $file line] >= 0} {
    if {![regexp {^\s*([A-Za-z_][A-Za-z0-9_]*)\s} $line -> name]} {
      continue
    }
    set master [[ord::get_db] findMaster $name]
    if {$master eq "NULL" || [$master getType] in {CORE_SPACER CORE_WELLTAP}} {
      continue
    }
    incr macro_cells
    set macro_area [expr {$macro_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
  close $file
  puts [format "check: %s macro %s, %d instances of %d cells, area %.1f um2 each" \
    $unit $macro $count $macro_cells $macro_area]
  set total [expr {$total - $count + $count * $macro_cells}]
}
if {$total != $cells} {
  puts [format "check: %s cells with the macros filled in %d" $unit $total]
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "check: $unit unrouted nets $unrouted"
if {$unrouted > 0} {
  fail "$unrouted unrouted nets"
}

# Count the violations the detailed router left
set report [open $::env(REPORTS_DIR)/5_route_drc.rpt]
set violations [regexp -all -line {^\s*violation type:} [read $report]]
close $report
puts "check: $unit router DRC violations $violations"
if {$violations > 0} {
  fail "$violations router DRC violations"
}

# Worst setup and hold slack at each corner, with the worst paths on a miss
foreach corner {WC BC} {
  foreach {check path_delay} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$path_delay]
    puts [format "check: %s %s %s worst slack %.1f ps" $unit $corner $check $slack]
    if {$slack < 0} {
      fail "$corner $check slack $slack ps"
      report_checks -path_delay $path_delay -corner $corner -group_path_count 5 \
        -endpoint_path_count 1 -fields {fanout cap slew}
    }
  }
}

if {$failures > 0} {
  exit 1
}
puts "check: $unit clean"
