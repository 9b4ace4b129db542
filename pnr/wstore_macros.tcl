# Weight store macros in channel groups by column

# Every read of the weight store takes one word from each of the four RAMs
# (bank and half) and picks one, so bit j of the record comes from the same
# column of all four. The macro placer spread the columns of one RAM across
# the die, which left every 4:1 mux, and the SINR multiply behind the first
# two columns, with its inputs on all sides. We place the 16 columns as 16
# groups of four macros instead. A group faces one channel of standard cells
# from both sides, two rows high, so its muxes and registers sit in that
# channel. The macros stand in 16 columns across the core, the outer two with
# their backs on the core edge and the others back to back in pairs, in four
# rows. Macros that are placed here are left alone by the macro placer.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

# First track and pitch of a layer's grid along x or y
proc ane_wstore_grid {layer_name axis} {
  set grid [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $layer_name]]
  set values [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $values 0] [expr {[lindex $values 1] - [lindex $values 0]}]]
}

proc ane_wstore_snap {value origin pitch direction} {
  set steps [expr {double($value - $origin) / $pitch}]
  set steps [expr {$direction eq "down" ? int(floor($steps)) : int(ceil($steps))}]
  return [expr {$origin + $steps * $pitch}]
}

# Macros by column, bank and half
set groups [dict create]
foreach inst [$block getInsts] {
  if {![string match fakeram7_* [[$inst getMaster] getName]]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {![regexp {g_bank\[(\d+)\]\.g_half\[(\d+)\]\..*g_col\[(\d+)\]} $name -> bank half column]} {
    puts "Weight store macros: [$inst getName] is not a bank, half and column"
    continue
  }
  dict set groups $column "$bank $half" $inst
}

# Channels from left to right, bottom block then top block. The first two
# columns hold the SINR fields, so they share the middle of the bottom block,
# next to each other, with the multiply between them.
set slots {6 4 2 0 1 3 5 7 14 12 10 8 9 11 13 15}
set channels 8

if {[dict size $groups] != 2 * $channels} {
  puts "Weight store macros: [dict size $groups] columns, not [expr {2 * $channels}], left to the macro placer"
} else {
  set master [[dict get $groups 0 "0 0"] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]

  # Pin edge, and the middle of the lowest pin, unturned
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL"} {
      set pin_box [$mterm getBBox]
      set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
      set pins_left [expr {[$pin_box xMin] == 0}]
      break
    }
  }

  # Read data pins are the lowest on the pin edge. The lower row of a block
  # is mirrored top to bottom so that both rows of a group have their read
  # data next to the row boundary.
  set back_gap [expr {round(0.1 * $dbu)}]
  set row_gap [expr {round(2.0 * $dbu)}]
  set core_width [expr {[$core xMax] - [$core xMin]}]
  set core_height [expr {[$core yMax] - [$core yMin]}]
  set channel [expr {($core_width - 2 * $channels * $width - ($channels - 1) * $back_gap) / $channels}]
  set spare [expr {$core_height - 4 * $height - 2 * $row_gap}]
  set margin [expr {$spare / 6}]
  set middle [expr {$spare - 2 * $margin}]
  set row_y [list [expr {[$core yMin] + $margin}] \
    [expr {[$core yMin] + $margin + $height + $row_gap}] \
    [expr {[$core yMin] + $margin + 2 * $height + $row_gap + $middle}] \
    [expr {[$core yMin] + $margin + 3 * $height + 2 * $row_gap + $middle}]]

  if {$channel <= 0 || $spare <= 0} {
    puts "Weight store macros: no room for the channels, left to the macro placer"
  } else {
    puts [format "Weight store macros: %d groups in %d channels of %.1f um, rows %.1f um apart at the middle" \
      [dict size $groups] $channels [expr {double($channel) / $dbu}] [expr {double($middle) / $dbu}]]

    # An M5 track 20 nm outside each pin edge, and the pins on M4 tracks, as
    # for the register-file macros
    set via_outside [expr {round(0.020 * $dbu)}]
    lassign [ane_wstore_grid M5 x] x_origin x_pitch
    lassign [ane_wstore_grid M4 y] y_origin y_pitch

    set period [expr {2 * $width + $back_gap + $channel}]
    for {set slot 0} {$slot < 2 * $channels} {incr slot} {
      set column [lindex $slots $slot]
      set lane_channel [expr {$slot % $channels}]
      set block_row [expr {2 * ($slot / $channels)}]

      # Channel between the pin edges of its left and right macros
      set channel_left [expr {[$core xMin] + $width + $lane_channel * $period}]
      set channel_right [expr {$channel_left + $channel}]

      # Half 0 on the left, half 1 on the right, bank 0 in the lower row
      foreach key [dict keys [dict get $groups $column]] {
        lassign $key bank half
        set inst [dict get $groups $column $key]
        set lower [expr {$bank == 0}]
        set y [lindex $row_y [expr {$block_row + ($lower ? 0 : 1)}]]

        if {$half == 0} {
          set track [ane_wstore_snap [expr {$channel_left + $via_outside}] $x_origin $x_pitch up]
          set x [expr {$track - $via_outside - $width}]
          set faces_right 1
        } else {
          set track [ane_wstore_snap [expr {$channel_right - $via_outside}] $x_origin $x_pitch down]
          set x [expr {$track + $via_outside}]
          set faces_right 0
        }
        set mirror_x [expr {$faces_right == $pins_left}]
        if {$lower} {
          set orient [expr {$mirror_x ? "R180" : "MX"}]
          set pin_offset [expr {$height - $pin_y}]
        } else {
          set orient [expr {$mirror_x ? "MY" : "R0"}]
          set pin_offset $pin_y
        }

        # Pins centred on M4 tracks
        set y [expr {[ane_wstore_snap [expr {$y + $pin_offset}] $y_origin $y_pitch down] - $pin_offset}]

        $inst setOrient $orient
        $inst setLocation $x $y
        $inst setPlacementStatus FIRM
      }
    }
  }
}
