# -----------------------------------------------------------------------------
# pins.tcl
# Port edges kept clear of the macros
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]

# Macro halo of config.mk, which the flow clears before this step
set halo 20.0

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------

# No routing layer crosses a macro from bottom to top, so a port over a macro
# of the top or bottom row could reach the cells only around the row. Such
# parts of the top and bottom edges, widened by the macro halo, are left
# without ports, and the side edges are opened.

set in_rows  0
set row_args {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  if {[$box yMin] - [$die yMin] < 2 * $halo * $dbu} {
    set edge bottom
  } elseif {[$die yMax] - [$box yMax] < 2 * $halo * $dbu} {
    set edge top
  } else {
    set in_rows 0
    break
  }
  set in_rows 1
  set left  [expr {max(double([$box xMin]) / $dbu - $halo, double([$die xMin]) / $dbu)}]
  set right [expr {min(double([$box xMax]) / $dbu + $halo, double([$die xMax]) / $dbu)}]
  lappend row_args -exclude [format "%s:%.2f-%.2f" $edge $left $right]
}

if {$in_rows} {
  set pin_args [env_var_or_empty PLACE_PINS_ARGS]
  foreach side {left right} {
    set index [lsearch -exact $pin_args $side:*]
    if {$index > 0} {
      set pin_args [lreplace $pin_args [expr {$index - 1}] $index]
    }
  }
  set ::env(PLACE_PINS_ARGS) [concat $pin_args $row_args]
  return
}

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------

# Ports under or over a macro column had to run along the narrow strip between
# the macro and the die edge, which the global router could not fit on the
# window cache and the transform. The parts of the top and bottom edges that
# face a macro, widened by the macro halo, are left without ports.

set excluded {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box   [$inst getBBox]
  set left  [expr {max(double([$box xMin]) / $dbu - $halo, double([$die xMin]) / $dbu)}]
  set right [expr {min(double([$box xMax]) / $dbu + $halo, double([$die xMax]) / $dbu)}]
  lappend excluded [list $left $right]
}

# Overlapping ranges are merged, so that each edge part is excluded once
set merged {}
foreach range [lsort -real -index 0 $excluded] {
  lassign $range left right
  if {[llength $merged] > 0 && $left <= [lindex $merged end 1]} {
    lset merged end 1 [expr {max($right, [lindex $merged end 1])}]
  } else {
    lappend merged [list $left $right]
  }
}

set pin_args [env_var_or_empty PLACE_PINS_ARGS]
set free_length [expr {2.0 * [$die dx] / $dbu}]
set column_args {}
foreach range $merged {
  lassign $range left right
  set span [format "%.2f-%.2f" $left $right]
  lappend column_args -exclude bottom:$span -exclude top:$span
  set free_length [expr {$free_length - 2.0 * ($right - $left)}]
}

# A unit with more ports than the free parts can take, at every second track
# of 0.48 um, keeps the whole top and bottom edges, and the ports under a
# column reach the cells through the channel below its lowest macro. The side
# edges without a macro column are opened as well.
set ports [llength [$block getBTerms]]
if {$ports <= $free_length / 0.96} {
  set pin_args [concat $pin_args $column_args]
} else {
  foreach side {left right} {
    set column 0
    foreach inst [$block getInsts] {
      if {![[$inst getMaster] isBlock]} {
        continue
      }
      set box [$inst getBBox]
      if {($side eq "left" && [$box xMin] - [$die xMin] < 2 * $halo * $dbu) ||
          ($side eq "right" && [$die xMax] - [$box xMax] < 2 * $halo * $dbu)} {
        set column 1
      }
    }
    if {!$column && [lsearch -exact $pin_args $side:*] >= 0} {
      set index [lsearch -exact $pin_args $side:*]
      set pin_args [lreplace $pin_args [expr {$index - 1}] $index]
    }
  }
}
set ::env(PLACE_PINS_ARGS) $pin_args
