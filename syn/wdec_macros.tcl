# RAMs and blocks of the weight decoder, placed by hand
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Every macro sits on a multiple of 2.16 um in y and 1.728 um in x, so that its M4
# and M5 pins stay on the parent's tracks and its edges on the site grid.
set x_step [expr {round(1.728 * $micron)}]
set y_step [expr {round(2.16 * $micron)}]

# The unpack block has pins on all four edges, so it goes in the middle with a
# channel of about 30 um on every side. Its left and top edges carry the weight
# beats, mostly bits of tile 0 on the left and of tile 1 on top, so tile 0 of both
# banks stands in a column left of it and tile 1 in a facing pair above it. Its
# right and bottom edges carry the bias beats and the step entries, with the bias
# RAMs as a facing pair below on the right. The group queues have their pins near
# the lower left corner and sit at the right, level with the push groups on the
# unpack block's right and top edges.
# The blocks stay unmirrored, because their sides are not whole multiples of the
# track pitch, so a mirrored block has its pins off the parent's tracks and pin
# access fails (DRT-0073). Locations are the lower left corner from the core
# origin, in um.
set places {
  unpack   {124.0 108.0 R0}
  {weight 0 0} {10.0 66.0 MY}
  {weight 1 0} {10.0 162.0 MY}
  {weight 0 1} {108.0 220.0 MY}
  {weight 1 1} {181.0 220.0 R0}
  {bias 0} {148.0 18.0 MY}
  {bias 1} {220.0 18.0 R0}
  {queue 0} {236.0 114.0 R0}
  {queue 1} {236.0 234.0 R0}
}

# Instance names carry escaped brackets, so the roles are read from the names
set insts [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if { $name eq "u_unpack" } {
    set key unpack
  } elseif { [regexp {^g_bank\[(\d+)\]\.u_ram\..*g_tile\[(\d+)\]} $name -> bank tile] } {
    set key "weight $bank $tile"
  } elseif { [regexp {^u_bias_ram\..*g_tile\[(\d+)\]} $name -> tile] } {
    set key "bias $tile"
  } elseif { [regexp {^g_queue\[(\d+)\]\.u_group_queue$} $name -> queue] } {
    set key "queue $queue"
  } else {
    error "wdec_macros: unexpected macro $name"
  }
  dict set insts $key $inst
}
if { [dict size $insts] != [dict size $places] } {
  error "wdec_macros: expected [dict size $places] macros, found [dict size $insts]"
}

set boxes {}
dict for {key place} $places {
  if { ![dict exists $insts $key] } {
    error "wdec_macros: no macro for $key"
  }
  set inst [dict get $insts $key]
  set master [$inst getMaster]
  lassign $place x_um y_um orient
  set x [expr {[$core xMin] + round($x_um * $micron)}]
  set y [expr {[$core yMin] + round($y_um * $micron)}]
  set x [expr {(($x + $x_step - 1) / $x_step) * $x_step}]
  set y [expr {(($y + $y_step - 1) / $y_step) * $y_step}]
  set x_max [expr {$x + [$master getWidth]}]
  set y_max [expr {$y + [$master getHeight]}]
  if { $x_max > [$core xMax] || $y_max > [$core yMax] } {
    error "wdec_macros: $key runs off the core"
  }
  foreach box $boxes {
    lassign $box other x0 y0 x1 y1
    if { $x < $x1 && $x0 < $x_max && $y < $y1 && $y0 < $y_max } {
      error "wdec_macros: $key overlaps $other"
    }
  }
  lappend boxes [list $key $x $y $x_max $y_max]

  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts "[$inst getName] $orient at [expr {double($x) / $micron}]\
    [expr {double($y) / $micron}] um"
}
