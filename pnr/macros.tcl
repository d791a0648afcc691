# -----------------------------------------------------------------------------
# macros.tcl
# SRAM macros in two columns at the core edges
# -----------------------------------------------------------------------------

# The macros carry every signal pin on one side edge, so the left column is
# mirrored and both columns face the cells in the middle. The search of the
# macro placer ran for over six minutes on one unit without a result, so the
# columns are placed here.

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]

set core_left   [$core xMin]
set core_right  [$core xMax]
set core_bottom [$core yMin]
set core_top    [$core yMax]

# Vertical gap between macros of one column
set macro_gap [expr {round(20.0 * $dbu)}]

# Row height and site width, to keep macro edges on the cell grid
set row       [lindex [$block getRows] 0]
set row_pitch [[$row getSite] getHeight]
set site_step [[$row getSite] getWidth]

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list $inst [[$inst getMaster] getHeight]]
  }
}
set macros [lsort -integer -decreasing -index 1 $macros]

set column_top(left)  $core_bottom
set column_top(right) $core_bottom

foreach entry $macros {
  set inst   [lindex $entry 0]
  set master [$inst getMaster]
  set width  [$master getWidth]
  set height [$master getHeight]

  # The lower column takes the next macro
  set side [expr {$column_top(left) <= $column_top(right) ? "left" : "right"}]

  set y [expr {$column_top($side) + ($row_pitch - ($column_top($side) - $core_bottom) % $row_pitch) % $row_pitch}]
  if {$y + $height > $core_top} {
    error "macro [$inst getName] does not fit in the $side column of the core"
  }

  if {$side eq "left"} {
    set x [expr {$core_left}]
    set orientation MY
  } else {
    set x [expr {$core_right - $width}]
    set x [expr {$x - ($x - $core_left) % $site_step}]
    set orientation R0
  }

  place_macro -macro_name [$inst getName] \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation $orientation
  set column_top($side) [expr {$y + $height + $macro_gap}]
}
