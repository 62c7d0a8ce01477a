# MACRO PIN TRACKS
# Once the side pins of a macro lie between two tracks of the vertical layer above (see
# syn/pnr_macro_pins.tcl), one of those tracks still runs over the macro, in the gap between the pins
# and the ends of the macro's own power stripes on the pin layer. A via dropped onto that track puts
# its pad and the router's area patch against the stripe ends, which is a spacing fault. That track is
# therefore blocked along the pin column, so that every side pin is reached along the pin layer from
# outside the macro. The blockage is added after the power grid so that it cannot cut a stripe.
set track_block [ord::get_db_block]
set track_tech [[ord::get_db] getTech]
set track_dbu [$track_block getDefUnits]

foreach track_inst [$track_block getInsts] {
  if { ![[$track_inst getMaster] isBlock] } {
    continue
  }
  set track_box [$track_inst getBBox]

  # SIDE PINS AND STRIPE ENDS
  set track_left {}
  set track_right {}
  set track_layer ""
  set track_supply_low ""
  set track_supply_high ""
  foreach track_iterm [$track_inst getITerms] {
    set track_mterm [$track_iterm getMTerm]
    set track_supply [expr { [$track_mterm getSigType] in {POWER GROUND} }]
    foreach track_mpin [$track_mterm getMPins] {
      foreach track_shape [$track_mpin getGeometry] {
        set track_shape_layer [$track_shape getTechLayer]
        if { $track_shape_layer eq "NULL" || [$track_shape_layer getDirection] ne "HORIZONTAL" } {
          continue
        }
        set track_rect [$track_iterm getBBox]
        if { $track_supply } {
          if { $track_supply_low eq "" || [$track_rect xMin] < $track_supply_low } {
            set track_supply_low [$track_rect xMin]
          }
          if { $track_supply_high eq "" || [$track_rect xMax] > $track_supply_high } {
            set track_supply_high [$track_rect xMax]
          }
        } elseif { [$track_rect xMin] == [$track_box xMin] } {
          lappend track_left $track_rect
          set track_layer $track_shape_layer
        } elseif { [$track_rect xMax] == [$track_box xMax] } {
          lappend track_right $track_rect
          set track_layer $track_shape_layer
        }
      }
    }
  }
  if { $track_layer eq "" || $track_supply_low eq "" } {
    continue
  }

  # TRACKS ABOVE
  set track_above [$track_tech findRoutingLayer [expr { [$track_layer getRoutingLevel] + 1 }]]
  if { $track_above eq "NULL" } {
    continue
  }
  set track_grid [[$track_block findTrackGrid $track_above] getGridX]
  set track_width [$track_above getWidth]

  # BLOCKAGES
  # On each pin side, every track between the macro edge and the stripe ends is blocked over the
  # height of the pin column, one layer width wide, so the tracks beside it stay legal.
  foreach {track_pins track_low track_high} [list \
    $track_left [$track_box xMin] $track_supply_low \
    $track_right $track_supply_high [$track_box xMax]] {
    if { [llength $track_pins] == 0 } {
      continue
    }
    set track_bottom [lindex [lsort -integer [lmap track_rect $track_pins { $track_rect yMin }]] 0]
    set track_top [lindex [lsort -integer -decreasing [lmap track_rect $track_pins { $track_rect yMax }]] 0]
    foreach track_x $track_grid {
      if { $track_x <= $track_low || $track_x >= $track_high } {
        continue
      }
      odb::dbObstruction_create $track_block $track_above \
        [expr { $track_x - $track_width / 2 }] $track_bottom \
        [expr { $track_x + $track_width - $track_width / 2 }] $track_top
      puts [format "macro pin tracks: %s %s track at %.3f um blocked beside its %s pins" \
        [$track_inst getName] [$track_above getName] [expr { double($track_x) / $track_dbu }] \
        [$track_layer getName]]
    }
  }
}
