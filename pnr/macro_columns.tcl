# Macros in columns at the right edge of the core, unturned
#
# Every RAM macro, the 1R1W register file among them, has all its pins on its
# left edge, on M4 at three times the track pitch. They fall on the M4 tracks
# only in the macro's own orientation, or mirrored left to right, and half a
# track off when it is turned by 180 degrees or flipped top to bottom, which
# the router cannot reach cleanly. So we place every macro ourselves in its
# own orientation (R0), pins towards the cells, before the macro placer runs.

set block [ord::get_db_block]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set halo_x [ord::microns_to_dbu $halo_x]
set halo_y [ord::microns_to_dbu $halo_y]

# Origins on a grid of 2.16 um vertically, a whole number of rows (0.27 um)
# and of M4 tracks (0.048 um), where the pins of R0 land on the tracks.
# Across, the left edge sits 0.123 um past a multiple of 0.144 um, so that no
# M3 or M5 track (0.036 and 0.048 um pitch) crosses the 0.024 um of a pin.
# With a track over the pins the router dropped vias onto them at every
# pin, 0.144 um apart, and ended with some 800 violations at each macro.
set grid_x [ord::microns_to_dbu 0.144]
set offset_x [ord::microns_to_dbu 0.123]
set grid_y [ord::microns_to_dbu 2.16]
proc snap_down {value grid {offset 0}} {
  return [expr {(($value - $offset) / $grid) * $grid + $offset}]
}
proc snap_up {value grid} {
  return [expr {(($value + $grid - 1) / $grid) * $grid}]
}

# Macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# Columns from the right edge, bottom to top
set bottom [snap_up [expr {[$core yMin] + $halo_y}] $grid_y]
set top [expr {[$core yMax] - $halo_y}]
set column_right [expr {[$core xMax] - $halo_x}]
set column_width 0
set y $bottom
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]

  if {$y + $height > $top && $y > $bottom} {
    set column_right [expr {$column_right - $column_width - 2 * $halo_x}]
    set column_width 0
    set y $bottom
  }
  set x [snap_down [expr {$column_right - $width}] $grid_x $offset_x]
  if {$x - $halo_x < [$core xMin] || $y + $height > $top} {
    error "macro $name does not fit a column of the core"
  }

  place_macro -macro_name $name -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]] \
    -orientation R0 -exact

  # Halo kept free of cells, for the wires to the pins. It is soft, as the
  # macro placer makes it, because the rows beside the macro keep their taps.
  set halo [odb::dbBlockage_create $block [expr {$x - $halo_x}] [expr {$y - $halo_y}] \
    [expr {$x + $width + $halo_x}] [expr {$y + $height + $halo_y}] $inst]
  $halo setSoft

  if {$width > $column_width} {
    set column_width $width
  }
  set y [snap_up [expr {$y + $height + 2 * $halo_y}] $grid_y]
}
puts "macro_columns: [llength $macros] macros placed in R0"
