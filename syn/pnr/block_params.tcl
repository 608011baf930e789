# Parameters of a hardened block in its unit

yosys -import

set block $::env(DESIGN_NAME)
set unit tcb_$::env(PNR_UNIT)

# Elaborate the unit at the layout size with the block as a black box
set arguments {}
set layout [open [file join $::env(VERILOG_INCLUDE_DIRS) tcb_layout.f]]
while {[gets $layout line] >= 0} {
  if {[regexp {^-G([A-Z_]+)=([0-9]+)$} $line -> name value]} {
    lappend arguments -G $name=$value
  }
}
close $layout
read_slang -D SYNTHESIS --ignore-assertions -I$::env(VERILOG_INCLUDE_DIRS) \
  {*}$::env(VERILOG_FILES) --top $unit {*}$arguments --blackboxed-module $block
hierarchy -top $unit

# Collect the parameter list of every instance of the block
file mkdir $::env(OBJECTS_DIR)
set netlist [file join $::env(OBJECTS_DIR) ${unit}_instances.v]
select $unit
write_verilog -noattr -selected $netlist
select -clear
set file [open $netlist]
set text [read $file]
close $file
set lists [regexp -all -inline -line "^\\s*$block #\\(\\n((?:\\s*\\..*\\n)*?)\\s*\\) \\S+\\s+\\(" $text]
set count [expr {[llength $lists] / 2}]
set alike [lsort -unique [lmap {match list} $lists {string trim $list}]]
if {$count == 0} {
  puts "pnr: FAIL no instance of $block with parameters in $unit"
  exit 1
}
if {[llength $alike] != 1} {
  puts "pnr: FAIL $count instances of $block in $unit differ in their parameters"
  exit 1
}
puts "pnr: $count instances of $block in $unit, parameters alike"

# Compare the block's own parameters with those of the instances
proc value {constant} {
  if {![regexp {^\d+'s?([bdh])([0-9a-fA-F]+)$} $constant -> base digits]} {
    return $constant
  }
  switch $base {
    b {return [expr "0b$digits"]}
    d {return [scan $digits %d]}
    h {return [expr "0x$digits"]}
  }
}
set failures 0
foreach {name wanted} $::env(VERILOG_TOP_PARAMS) {
  if {![regexp "\\.$name\\((\[^)\]*)\\)" [lindex $alike 0] -> constant]} {
    continue
  }
  set found [value $constant]
  if {$found != $wanted} {
    puts "pnr: FAIL $name is $found in $unit and $wanted in the block"
    incr failures
  } else {
    puts "pnr: $name $found in $unit and in the block"
  }
}
exit [expr {$failures > 0}]
