# Pins of the DMA write port on the top and bottom edges between its RAM columns
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set reach [expr {round(2.0 * $micron)}]
set left [$die xMin]
set right [$die xMax]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  if { [$box xMin] - [$die xMin] < [$die xMax] - [$box xMax] } {
    set left [expr {max($left, [$box xMax] + $reach)}]
  } else {
    set right [expr {min($right, [$box xMin] - $reach)}]
  }
}

# A pin beside or over a RAM column would have to go around it to the cells.
set excludes [list -exclude left:* -exclude right:*]
foreach edge {top bottom} {
  lappend excludes -exclude [format "%s:%.3f-%.3f" $edge \
    [expr {double([$die xMin]) / $micron}] [expr {double($left) / $micron}]]
  lappend excludes -exclude [format "%s:%.3f-%.3f" $edge \
    [expr {double($right) / $micron}] [expr {double([$die xMax]) / $micron}]]
}
puts "Pins between [expr {double($left) / $micron}] and [expr {double($right) / $micron}] um"
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]
