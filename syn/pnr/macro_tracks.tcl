# Set the macros between the vertical tracks above their pins

# The SRAM macros have their pins on M4, each as wide as a wire, beside the
# power straps inside the macro. Where an M5 track runs over a pin, the router
# drops its via into the pin and the wire end reaches the straps, which leaves
# spacing faults and shorts at every such pin. A macro is therefore moved
# sideways by less than half a track pitch, so that the centres of its pins
# lie half way between two M5 tracks.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set via_layer [$tech findLayer M5]
set grid [$block findTrackGrid $via_layer]
set track_origin [lindex [$grid getGridPatternX 0] 0]
set track_pitch [lindex [$grid getGridPatternX 0] 2]
set core [$block getCoreArea]

# Move each macro by the least step that puts its pins half way
set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Take the centre of the first signal pin on M4
  set centre ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set layers [lmap box [[lindex [$mterm getMPins] 0] getGeometry] {[$box getTechLayer] getName}]
    if {"M4" in $layers} {
      set pin_box [$iterm getBBox]
      set centre [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
      break
    }
  }
  if {$centre eq ""} {
    continue
  }

  # Choose the step, and the other way round where it would leave the core
  set phase [expr {($centre - $track_origin) % $track_pitch}]
  set step [expr {$track_pitch / 2 - $phase}]
  lassign [$inst getLocation] x y
  set box [$inst getBBox]
  if {[$box xMin] + $step < [$core xMin] || [$box xMax] + $step > [$core xMax]} {
    set step [expr {$step > 0 ? $step - $track_pitch : $step + $track_pitch}]
  }
  if {$step != 0} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $step}] $y
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "layout: $moved macros moved to put their pins between M5 tracks"
