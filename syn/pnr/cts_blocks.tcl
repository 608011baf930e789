# Clock tree synthesis around hardened blocks

# Let legalization search 100 um for a clock buffer's site. A leaf buffer of a
# group of block clock pins can be put over the block array, farther from a
# free row than the default search of 500 sites by 100 rows.
rename detailed_placement tcb_detailed_placement
proc detailed_placement {args} {
  if {[lsearch -exact $args -max_displacement] < 0} {
    lappend args -max_displacement {100 100}
  }
  tcb_detailed_placement {*}$args
}
