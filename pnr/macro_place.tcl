# Register-file macros in a grid of back-to-back pairs, pin edges facing open core

# The fakeregfile macro has all its signal pins on M4 along one long edge, one
# pin every third track, with its M4 supply bars ending 24 nm behind them. We
# pair the macros back to back so that every pin edge faces a channel of
# standard cells, never the back of another macro, and spread the pairs evenly
# over the core so that the channels are as wide as the core allows. Macros
# that are placed here are left alone by the macro placer that runs next.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

# First track and pitch of a layer's grid along x or y
proc ane_track_grid {layer_name axis} {
  set grid [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $layer_name]]
  set values [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $values 0] [expr {[lindex $values 1] - [lindex $values 0]}]]
}

# Nearest grid point at or below (down) or at or above (up) a value
proc ane_snap {value origin pitch direction} {
  set steps [expr {double($value - $origin) / $pitch}]
  set steps [expr {$direction eq "down" ? int(floor($steps)) : int(ceil($steps))}]
  return [expr {$origin + $steps * $pitch}]
}

set macros {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

if {[llength $macros] > 0} {
  set master [[lindex $macros 0] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]

  # Pin edge and the height of one pin, unturned
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL"} {
      set pin_box [$mterm getBBox]
      set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
      set pins_left [expr {[$pin_box xMin] == 0}]
      break
    }
  }

  # An M5 track 20 nm outside the pin edge takes the via of each pin. A track
  # 2 nm outside gave the packet detector three times the router faults
  # midway through routing.
  set via_outside [expr {round(0.020 * $dbu)}]
  set back_gap [expr {round(0.1 * $dbu)}]
  lassign [ane_track_grid M5 x] x_origin x_pitch
  lassign [ane_track_grid M4 y] y_origin y_pitch

  # The M3 grid must also sit the same way at every pin edge. The ingress
  # buffer had the nearest M3 track 7 nm inside the right pin edge at 10 of
  # its 32 right-facing macros, and each of those kept 54 to 87 router faults
  # while the other 54 macros had five in all. We keep the arrangement of the
  # LLR framer, which routed clean: the M3 track 13 nm inside a left pin edge
  # and 5 nm outside a right one. The M5 track moves away from the partner
  # until it fits.
  lassign [ane_track_grid M3 x] m3_origin m3_pitch
  set m3_left [expr {$m3_pitch - round(0.013 * $dbu)}]
  set m3_right [expr {$m3_pitch - round(0.005 * $dbu)}]

  # Columns and rows of pairs with the widest channels
  set pairs [expr {([llength $macros] + 1) / 2}]
  set core_width [expr {[$core xMax] - [$core xMin]}]
  set core_height [expr {[$core yMax] - [$core yMin]}]
  set best {}
  for {set columns 1} {$columns <= $pairs} {incr columns} {
    set rows [expr {($pairs + $columns - 1) / $columns}]
    set channel [expr {($core_width - $columns * (2 * $width + $back_gap)) / ($columns + 1)}]
    set gap [expr {($core_height - $rows * $height) / ($rows + 1)}]
    if {$channel > 0 && $gap > 0} {
      set score [expr {min($channel, 2 * $gap)}]
      if {$best eq {} || $score > [lindex $best 0]} {
        set best [list $score $columns $channel $gap]
      }
    }
  }

  if {$best eq {}} {
    puts "Register-file macros: no grid fits the core, left to the macro placer"
  } else {
    lassign $best score columns channel gap
    puts [format "Register-file macros: %d in %d columns of pairs, channels %.1f um, gaps %.1f um" \
      [llength $macros] $columns [expr {double($channel) / $dbu}] [expr {double($gap) / $dbu}]]

    set index 0
    foreach inst $macros {
      set pair [expr {$index / 2}]
      set column [expr {$pair % $columns}]
      set row [expr {$pair / $columns}]
      set pair_x [expr {[$core xMin] + ($column + 1) * $channel + $column * (2 * $width + $back_gap)}]
      set y [expr {[$core yMin] + ($row + 1) * $gap + $row * $height}]

      # Pins on the left for the first of a pair, on the right for the second.
      # Each macro is snapped away from its partner, so the backs never overlap.
      if {$index % 2 == 0} {
        set orient [expr {$pins_left ? "R0" : "MY"}]
        set track [ane_snap [expr {$pair_x - $via_outside}] $x_origin $x_pitch down]
        for {set step 0} {$step < $m3_pitch} {incr step} {
          set edge [expr {$track + $via_outside}]
          if {($edge - $m3_origin) % $m3_pitch == $m3_left} {
            break
          }
          set track [expr {$track - $x_pitch}]
        }
        set x $edge
      } else {
        set orient [expr {$pins_left ? "MY" : "R0"}]
        set track [ane_snap [expr {$pair_x + 2 * $width + $back_gap + $via_outside}] \
          $x_origin $x_pitch up]
        for {set step 0} {$step < $m3_pitch} {incr step} {
          set edge [expr {$track - $via_outside}]
          if {($edge - $m3_origin) % $m3_pitch == $m3_right} {
            break
          }
          set track [expr {$track + $x_pitch}]
        }
        set x [expr {$edge - $width}]
      }
      if {$step == $m3_pitch} {
        puts "Register-file macros: [$inst getName] has no edge on both grids"
      }

      # Pins centred on M4 tracks
      set y [expr {[ane_snap [expr {$y + $pin_y}] $y_origin $y_pitch down] - $pin_y}]

      $inst setOrient $orient
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM
      incr index
    }
  }
}
