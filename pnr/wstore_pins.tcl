# Weight store ports beside the channel of their column group

# The write data of both lanes and the read record, bit for bit, are placed
# on the core edge nearest the channel whose macros hold that bit
# (wstore_macros.tcl), between the outer edges of the group's macros. The
# other ports are left to the pin placer.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle_y [expr {([$die yMin] + [$die yMax]) / 2}]

# Record bits per macro: the width of its read port
set groups [dict create]
set tile_width 0
foreach inst [$block getInsts] {
  if {![string match fakeram7_* [[$inst getMaster] getName]]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {[regexp {g_col\[(\d+)\]} $name -> column]} {
    dict lappend groups $column [$inst getBBox]
  }
  if {$tile_width == 0} {
    foreach mterm [[$inst getMaster] getMTerms] {
      if {[string match {rd_out*} [$mterm getName]]} {
        incr tile_width
      }
    }
  }
}

proc ane_wstore_width {block name} {
  set width 0
  foreach bterm [$block getBTerms] {
    set bus [string map {\\ {}} [$bterm getName]]
    if {[regexp {^(\w+)\[(\d+)\]$} $bus -> base bit] && $base eq $name} {
      set width [expr {max($width, $bit + 1)}]
    }
  }
  return $width
}

# The write port carries two lanes, each with the SINR scale (18 bits) in its
# lowest bits and the record above it
set record_width [ane_wstore_width $block o_wrec]
set lane_width [expr {[ane_wstore_width $block i_wwr] / 2}]
set scale_width 18

if {$tile_width == 0 || $record_width == 0 || $lane_width == 0} {
  puts "Weight store pins: macros or ports not found, left to the pin placer"
} else {
  dict for {column boxes} $groups {
    set x_min [$die xMax]
    set x_max [$die xMin]
    set y_sum 0
    foreach box $boxes {
      set x_min [expr {min($x_min, [$box xMin])}]
      set x_max [expr {max($x_max, [$box xMax])}]
      incr y_sum [expr {([$box yMin] + [$box yMax]) / 2}]
    }
    set edge [expr {$y_sum / [llength $boxes] < $middle_y ? "bottom" : "top"}]

    set names {}
    for {set bit [expr {$column * $tile_width}]} \
      {$bit < min(($column + 1) * $tile_width, $record_width)} {incr bit} {
      lappend names "o_wrec\[$bit\]"
      for {set lane 0} {$lane < 2} {incr lane} {
        lappend names "i_wwr\[[expr {$lane * $lane_width + $scale_width + $bit}]\]"
      }
    }
    set region [format "%s:%.3f-%.3f" $edge [expr {double($x_min) / $dbu}] [expr {double($x_max) / $dbu}]]
    set_io_pin_constraint -pin_names $names -region $region
  }
  puts "Weight store pins: [dict size $groups] column groups placed by their channels"
}
