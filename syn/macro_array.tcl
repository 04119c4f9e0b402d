# =============================================================================
# macro_array.tcl : RAM macros in an array at the core centre
# =============================================================================
# Sourced by the flow's macro placement step for a design that sets
# DGN_MACRO_ARRAY to "columns gap_x gap_y" (um). Every macro is placed and
# fixed, so the macro placer of the flow has nothing left to place.

lassign $::env(DGN_MACRO_ARRAY) columns gap_x gap_y

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

# Macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
if {[llength $macros] == 0} {
  error "macro_array: no macros in [$block getName]"
}
set macros [lsort -dictionary -index 0 $macros]

# Array size
# Every slot of the array takes the largest macro, and a smaller macro sits
# at the foot of its slot.
set width  0.0
set height 0.0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width  [expr {max($width, double([$master getWidth]) / $dbu)}]
  set height [expr {max($height, double([$master getHeight]) / $dbu)}]
}
set rows   [expr {([llength $macros] + $columns - 1) / $columns}]

set array_width  [expr {$columns * $width + ($columns - 1) * $gap_x}]
set array_height [expr {$rows * $height + ($rows - 1) * $gap_y}]
set core_width   [expr {double([$core dx]) / $dbu}]
set core_height  [expr {double([$core dy]) / $dbu}]
if {$array_width > $core_width || $array_height > $core_height} {
  error [format "macro_array: %.1f x %.1f um array exceeds the %.1f x %.1f um core" \
    $array_width $array_height $core_width $core_height]
}
set x0 [expr {double([$core xMin]) / $dbu + ($core_width - $array_width) / 2.0}]
set y0 [expr {double([$core yMin]) / $dbu + ($core_height - $array_height) / 2.0}]

# Placement
# Every pin of these macros is on the west edge, so every macro keeps that
# edge to the west. Rows below the middle of the array are mirrored about
# the x axis, which turns the read data pins at the foot of the pin edge
# towards the middle row or gap.
set index 0
foreach entry $macros {
  set row    [expr {$index / $columns}]
  set column [expr {$index % $columns}]
  set x [expr {$x0 + $column * ($width + $gap_x)}]
  set y [expr {$y0 + $row * ($height + $gap_y)}]
  set orientation [expr {2 * $row + 1 < $rows ? "MX" : "R0"}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr index
}
puts [format "macro_array: %d macros in %d x %d, %.1f x %.1f um at (%.1f, %.1f)" \
  [llength $macros] $rows $columns $array_width $array_height $x0 $y0]
