# -----------------------------------------------------------------------------
# macros.tcl
# SRAM macros in two columns at the core edges
# -----------------------------------------------------------------------------

# The left column is mirrored, so that a macro with its signal pins on one
# side edge faces the cells in the middle. The search of the macro placer ran
# for over six minutes on one unit without a result, so the columns are
# placed here.

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]

set core_left   [$core xMin]
set core_right  [$core xMax]
set core_bottom [$core yMin]
set core_top    [$core yMax]

# Vertical gap between macros of one column
set macro_gap [expr {round(20.0 * $dbu)}]

# The single-port macros carry their signal pins on the bottom edge, and the
# nets of a 256x64 macro did not fit through a 20 um gap to the cells (GRT-0116
# on the transform). Such a macro gets a channel of 60 um below it.
set pin_channel [expr {round(60.0 * $dbu)}]

proc pins_on_bottom {master} {
  set bottom 0
  set signal 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    incr signal
    if {[[$mterm getBBox] yMin] == 0} {
      incr bottom
    }
  }
  return [expr {$signal > 0 && 2 * $bottom > $signal}]
}

# Row height and site width, to keep macro edges on the cell grid
set row       [lindex [$block getRows] 0]
set row_pitch [[$row getSite] getHeight]
set site_step [[$row getSite] getWidth]

# -----------------------------------------------------------------------------
# Mode decision row
# -----------------------------------------------------------------------------

# The mode decision unit has more ports than the top and bottom edges beside
# two columns can take, and the nets of ports under a column did not fit
# through the channel below its macro (GRT-0116). Its macros stand in one row,
# centered at the top core edge with their bottom-edge pins facing the cells,
# so that the other three edges and the top corners take the ports.

if {[env_var_equals DESIGN_NICKNAME md]} {
  set row_macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend row_macros $inst
    }
  }
  set row_macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $row_macros]

  set row_width [expr {-$macro_gap}]
  foreach inst $row_macros {
    set row_width [expr {$row_width + [[$inst getMaster] getWidth] + $macro_gap}]
  }
  if {$row_width > $core_right - $core_left} {
    error "the macro row is wider than the core"
  }

  set x [expr {$core_left + ($core_right - $core_left - $row_width) / 2}]
  set x [expr {$x - ($x - $core_left) % $site_step}]
  foreach inst $row_macros {
    set master [$inst getMaster]
    set y [expr {$core_top - [$master getHeight]}]
    set y [expr {$y - ($y - $core_bottom) % $row_pitch}]
    place_macro -macro_name [$inst getName] \
      -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation R0
    set x [expr {$x + [$master getWidth] + $macro_gap}]
    set x [expr {$x + ($site_step - ($x - $core_left) % $site_step) % $site_step}]
  }
  return
}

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

# A core narrower than two macros side by side takes a single column at the
# left edge. The mode decision unit, with two macros and few cells, has such
# a core at the utilization of config.mk.
set widest 0
foreach entry $macros {
  set widest [expr {max($widest, [[[lindex $entry 0] getMaster] getWidth])}]
}
set single_column [expr {2 * $widest + $macro_gap > $core_right - $core_left}]

foreach entry $macros {
  set inst   [lindex $entry 0]
  set master [$inst getMaster]
  set width  [$master getWidth]
  set height [$master getHeight]

  # The lower column takes the next macro
  set side [expr {$single_column || $column_top(left) <= $column_top(right) ? "left" : "right"}]

  set y $column_top($side)
  if {[pins_on_bottom $master]} {
    set y [expr {$y + $pin_channel - ($y > $core_bottom ? $macro_gap : 0)}]
  }
  set y [expr {$y + ($row_pitch - ($y - $core_bottom) % $row_pitch) % $row_pitch}]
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
