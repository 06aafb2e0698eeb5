# Blocks of the DMA unit, placed by hand
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# A block sits on a multiple of 2.16 um in y and 1.728 um in x, so that its M4 and
# M5 pins stay on the parent's tracks and its edges on the site grid.
set x_step [expr {round(1.728 * $micron)}]
set y_step [expr {round(2.16 * $micron)}]

# Most pins of a write port are on its bottom edge, its write data in and its
# buffer data out to the feed. So we stack the two write ports with those edges
# facing each other and put the feed, which has pins on every side, in the
# channel between them. The other edges keep a channel to the die edge.
set gap [expr {round(40.0 * $micron)}]
set names {u_cpl u_wfeed u_state_wr}
set orients {MX R0 R0}

set insts {}
set stack 0
foreach name $names {
  set inst [$block findInst $name]
  if { $inst eq "NULL" } {
    error "dma_macros: no block instance $name"
  }
  lappend insts $inst
  set stack [expr {$stack + [[$inst getMaster] getHeight]}]
}
set stack [expr {$stack + 2 * $gap}]
if { $stack > [$core dy] } {
  error "dma_macros: core is [expr {double([$core dy]) / $micron}] um high,\
    the stack needs [expr {double($stack) / $micron}]"
}

set y [expr {[$core yMin] + ([$core dy] - $stack) / 2}]
foreach inst $insts orient $orients {
  set master [$inst getMaster]
  set x [expr {[$core xMin] + ([$core dx] - [$master getWidth]) / 2}]
  set x [expr {($x / $x_step) * $x_step}]
  set y_snapped [expr {(($y + $y_step - 1) / $y_step) * $y_step}]
  $inst setOrient $orient
  $inst setLocation $x $y_snapped
  $inst setPlacementStatus FIRM
  puts "[$inst getName] $orient at [expr {double($x) / $micron}]\
    [expr {double($y_snapped) / $micron}] um"
  set y [expr {$y_snapped + [$master getHeight] + $gap}]
}
