# MACRO PIN ALIGNMENT
# The memory macros have their signal pins on a horizontal layer (M4) along one side edge, 24 nm
# outside the ends of their own power stripes on that layer. Where a track of the vertical layer
# above crosses such a pin, the router lands a via on it, and the pad of that via reaches past the
# pin towards the stripe ends, which is a spacing fault. Each macro is therefore moved sideways by
# at most half a track pitch, so that its pins lie midway between two tracks of the layer above and
# the router reaches them along M4 from outside the macro.
set pin_block [ord::get_db_block]
set pin_tech [[ord::get_db] getTech]
set pin_grid_step [expr { max(1, [$pin_tech getManufacturingGrid]) }]
set pin_core [$pin_block getCoreArea]

foreach pin_inst [$pin_block getInsts] {
  if { ![[$pin_inst getMaster] isBlock] } {
    continue
  }
  set pin_box [$pin_inst getBBox]

  # EDGE PINS
  # Signal pins on a horizontal layer that touch the left or right edge of the macro
  set pin_spans {}
  set pin_layer ""
  foreach pin_iterm [$pin_inst getITerms] {
    set pin_mterm [$pin_iterm getMTerm]
    if { [$pin_mterm getSigType] in {POWER GROUND} } {
      continue
    }
    foreach pin_mpin [$pin_mterm getMPins] {
      foreach pin_shape [$pin_mpin getGeometry] {
        set pin_shape_layer [$pin_shape getTechLayer]
        if { $pin_shape_layer eq "NULL" || [$pin_shape_layer getDirection] ne "HORIZONTAL" } {
          continue
        }
        set pin_rect [$pin_iterm getBBox]
        if { [$pin_rect xMin] == [$pin_box xMin] || [$pin_rect xMax] == [$pin_box xMax] } {
          lappend pin_spans [list [$pin_rect xMin] [$pin_rect xMax]]
          set pin_layer $pin_shape_layer
        }
      }
    }
  }
  set pin_spans [lsort -unique $pin_spans]
  if { [llength $pin_spans] == 0 } {
    continue
  }
  if { [llength $pin_spans] > 1 } {
    puts "macro pins: [$pin_inst getName] has side pins at [llength $pin_spans] positions, left in place"
    continue
  }

  # TRACKS ABOVE
  set pin_above [$pin_tech findRoutingLayer [expr { [$pin_layer getRoutingLevel] + 1 }]]
  if { $pin_above eq "NULL" } {
    continue
  }
  set pin_tracks [[$pin_block findTrackGrid $pin_above] getGridX]
  set pin_origin [lindex $pin_tracks 0]
  set pin_pitch [expr { [lindex $pin_tracks 1] - $pin_origin }]

  # SHIFT
  # Twice the pin centre is used so that a pin of odd width stays in whole database units.
  lassign [lindex $pin_spans 0] pin_low pin_high
  set pin_centre2 [expr { $pin_low + $pin_high }]
  set pin_target2 [expr { 2 * $pin_origin + $pin_pitch }]
  set pin_offset2 [expr { ($pin_target2 - $pin_centre2) % (2 * $pin_pitch) }]
  if { $pin_offset2 > $pin_pitch } {
    set pin_offset2 [expr { $pin_offset2 - 2 * $pin_pitch }]
  }
  set pin_shift [expr { $pin_grid_step * round($pin_offset2 / 2.0 / $pin_grid_step) }]
  if { $pin_shift == 0 } {
    continue
  }
  if { [$pin_box xMin] + $pin_shift < [$pin_core xMin] || [$pin_box xMax] + $pin_shift > [$pin_core xMax] } {
    set pin_shift [expr { $pin_shift > 0 ? $pin_shift - $pin_pitch : $pin_shift + $pin_pitch }]
  }

  lassign [$pin_inst getLocation] pin_x pin_y
  set pin_status [$pin_inst getPlacementStatus]
  $pin_inst setPlacementStatus PLACED
  $pin_inst setLocation [expr { $pin_x + $pin_shift }] $pin_y
  $pin_inst setPlacementStatus $pin_status
  puts [format "macro pins: %s moved by %d nm, %s pins between %s tracks" [$pin_inst getName] \
    [expr { round($pin_shift * 1000.0 / [$pin_block getDefUnits]) }] [$pin_layer getName] \
    [$pin_above getName]]
}
