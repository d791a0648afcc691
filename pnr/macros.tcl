# -----------------------------------------------------------------------------
# macros.tcl
# SRAM macros in rows or columns at the core edges
# -----------------------------------------------------------------------------

# The search of the macro placer ran for over six minutes on one unit without
# a result, so the macros are placed here.

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]

set core_left   [$core xMin]
set core_right  [$core xMax]
set core_bottom [$core yMin]
set core_top    [$core yMax]

# Gap between neighbouring macros of a row or column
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
# Rows
# -----------------------------------------------------------------------------

# No routing layer crosses a macro from bottom to top. A macro with its signal
# pins on the bottom edge, in a row along the top core edge (R0) or the bottom
# edge (mirrored, MX), therefore faces the cells with its pins and needs no
# channel. Each macro joins the row with the smaller width so far. Units whose
# macros do not fit into the two rows take the columns below.

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list $inst [[$inst getMaster] getHeight]]
  }
}
set macros [lsort -integer -decreasing -index 1 $macros]

set row_macros(top)    {}
set row_macros(bottom) {}
set row_width(top)     0
set row_width(bottom)  0
set row_height(top)    0
set row_height(bottom) 0
set pins_facing        1
foreach entry $macros {
  set inst   [lindex $entry 0]
  set master [$inst getMaster]
  set pins_facing [expr {$pins_facing && [pins_on_bottom $master]}]
  set edge [expr {$row_width(top) <= $row_width(bottom) ? "top" : "bottom"}]
  if {[llength $row_macros($edge)] > 0} {
    incr row_width($edge) $macro_gap
  }
  incr row_width($edge) [$master getWidth]
  set row_height($edge) [expr {max($row_height($edge), [$master getHeight])}]
  lappend row_macros($edge) $inst
}

# The rows leave at least their own height of core for the cells between them
set in_rows [expr {$pins_facing &&
                   max($row_width(top), $row_width(bottom)) <= $core_right - $core_left &&
                   2 * ($row_height(top) + $row_height(bottom)) <= $core_top - $core_bottom}]

if {$in_rows} {
  foreach edge {top bottom} {
    set x [expr {$core_left + ($core_right - $core_left - $row_width($edge)) / 2}]
    foreach inst $row_macros($edge) {
      set master [$inst getMaster]
      set x [expr {$x + ($site_step - ($x - $core_left) % $site_step) % $site_step}]
      if {$edge eq "top"} {
        set y [expr {$core_top - [$master getHeight]}]
        set y [expr {$y - ($y - $core_bottom) % $row_pitch}]
        set orientation R0
      } else {
        set y $core_bottom
        set orientation MX
      }
      if {$x + [$master getWidth] > $core_right} {
        error "macro [$inst getName] does not fit in the $edge row of the core"
      }

      place_macro -macro_name [$inst getName] \
        -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
        -orientation $orientation
      set x [expr {$x + [$master getWidth] + $macro_gap}]
    }
  }
  return
}

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------

# The left column is mirrored, so that a macro with its signal pins on one
# side edge faces the cells in the middle.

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
