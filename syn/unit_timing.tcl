# Synthesis for timing estimates

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set libs $::env(SYN_LIBS)
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# Load the cells and the register file macros as black boxes
foreach lib [concat $libs $::env(SYN_RAM_LIBS)] {
  yosys read_liberty -lib $lib
}

set shared [dict create]

# Read the design at its release parameters, or one module of an elaborated
# design, with the modules in SYN_BLACKBOX left as black boxes
if {[info exists ::env(SYN_RTLIL)]} {
  yosys read_rtlil $::env(SYN_RTLIL)
  if {[info exists ::env(SYN_BLACKBOX)]} {
    foreach module $::env(SYN_BLACKBOX) {
      yosys blackbox $module
    }
  }
  yosys hierarchy -check -top $top

  # Synthesize one copy of each tracker entry and let every entry of the
  # array use it. The elaboration gives each instance its own module, and the
  # generic passes take minutes on 128 identical entries in one flat array.
  # The name is matched anywhere in the line, because yosys -t prefixes a time.
  yosys tee -q -o $out.modules ls
  set modules [open $out.modules]
  foreach line [split [read $modules] "\n"] {
    if {[regexp {(tcb_(?:wr|rd)_entry)\$\S+} $line module base]} {
      if {![dict exists $shared $base]} {
        yosys rename $module $base
        yosys setattr -mod -set keep_hierarchy 1 $base
        dict set shared $base 1
      }
      yosys chtype -map $module $base
    }
  }
  close $modules
  yosys hierarchy -check -top $top
} else {
  yosys read_slang -I rtl {*}$::env(SYN_PARAMS) --top $top {*}$::env(SYN_SRCS)
  yosys hierarchy -check -top $top
}

# Keep every sub-module for a report of cells per sub-module
if {[info exists ::env(SYN_HIERARCHY)]} {
  yosys setattr -mod -set keep_hierarchy 1 *
}

# Synthesize and name the flops after their registers. The generic ABC pass of
# synth is skipped, because the Liberty mapping below maps the logic again and
# the generic pass took most of the run time on the write tracker.
yosys synth -flatten -noabc -top $top

# Flatten the shared entries into the unit before mapping. Mapped as their
# own module, the nets into the 128 entries reach ABC as single outputs with
# one load and are left unbuffered.
if {[dict size $shared] > 0 && ![info exists ::env(SYN_HIERARCHY)]} {
  foreach base [dict keys $shared] {
    yosys setattr -mod -unset keep_hierarchy $base
  }
  yosys flatten
  yosys opt_clean
}
yosys rename -wire {t:$_*DFF*}

# Map the flops to the slow-corner cells
yosys dfflibmap -liberty $::env(SYN_SEQ_LIB) {*}$dont_use

# Map the logic, then buffer and size it.
# ABC leaves the fanout of flops and inputs unbuffered unless it is given a
# driving cell, so the constraint file names one.
set constr [open $out.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_libs {}
foreach lib $libs {
  lappend abc_libs -liberty $lib
}
# Leave out &fraig -x and scorr. On the write tracker's 184,000 AIG nodes
# &fraig -x had not finished after nine minutes, where the rest of the script
# takes two, and scorr does nothing on a combinational network.
set abc_script "+strash;dc2;&get,-n;&dch,-f;&nf,{D};&put;buffer,-p;topo;upsize,{D};dnsize,{D};stime"
yosys abc -D $::env(SYN_PERIOD_PS) -constr $out.constr -script $abc_script {*}$abc_libs {*}$dont_use

# Clean up for OpenSTA
yosys setundef -zero
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y
yosys check -assert

# Write the netlist and its cell count
yosys tee -q -o $out.stat stat
yosys write_verilog -noattr -noexpr -nohex -nodec $out.v
