# -----------------------------------------------------------------------------
# power.tcl
# Power of the synthesized encoder per unit
# -----------------------------------------------------------------------------
# The tool takes no script arguments, so they come from the environment:
# POWER_NETLIST, POWER_TOP, POWER_SDC, POWER_ACTIVITY (a SAIF file or
# "default"), POWER_REPORT and POWER_LIBS (Liberty files, cells first).

foreach name {NETLIST TOP SDC ACTIVITY REPORT LIBS} {
  if {![info exists ::env(POWER_$name)]} {
    puts "FAIL power: POWER_$name is not set"
    exit 1
  }
}
set netlist   $::env(POWER_NETLIST)
set top       $::env(POWER_TOP)
set sdc       $::env(POWER_SDC)
set activity  $::env(POWER_ACTIVITY)
set report    $::env(POWER_REPORT)
set libraries $::env(POWER_LIBS)

foreach library $libraries {
  read_liberty $library
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# Register outputs, gated clocks and ports from the RTL run; the rest is
# propagated
if {$activity ne "default"} {
  read_saif -scope $top $activity
}

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# Instances of the flat netlist are named after their unit instance. Each
# unit is split into flip-flops, SRAM macros, clock gates and other cells.
set units  {u_ctrl u_axi u_wcache u_ime u_fme u_intra u_md u_mc u_tq u_dbk u_ec u_rc}
set groups {registers macros gates logic}
set register_cells {^sg13g2_(dfrbp|dfrbpq|sdfbbp|sdfrbp|sdfrbpq|dllr|dllrq|dlhr|dlhrq|dlhq)_}

foreach unit [concat $units top] {
  foreach group [concat $groups total] {
    set sum($unit,$group) 0.0
  }
  set count($unit) 0
}

set scene [sta::cmd_scene]
foreach instance [get_cells *] {
  set name [get_full_name $instance]
  set unit top
  set dot [string first . $name]
  if {$dot > 0} {
    set prefix [string range $name 0 [expr {$dot - 1}]]
    if {$prefix in $units} {
      set unit $prefix
    }
  }
  set cell [get_property $instance ref_name]
  if {[regexp $register_cells $cell]} {
    set group registers
  } elseif {[string match RM_IHPSG13_* $cell]} {
    set group macros
  } elseif {[string match sg13g2_lgcp_* $cell]} {
    set group gates
  } else {
    set group logic
  }
  set total [lindex [sta::instance_power $instance $scene] 3]
  set sum($unit,$group) [expr {$sum($unit,$group) + $total}]
  set sum($unit,total)  [expr {$sum($unit,total) + $total}]
  incr count($unit)
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

# Milliwatts at the clock of the constraints
set file [open $report w]
puts $file [format "%-10s %9s %10s %10s %10s %10s %10s" unit cells registers macros gates logic total]
set design 0.0
foreach unit [concat $units top] {
  set line [format "%-10s %9d" $unit $count($unit)]
  foreach group [concat $groups total] {
    append line [format " %10.3f" [expr {1e3 * $sum($unit,$group)}]]
  }
  puts $file $line
  set design [expr {$design + $sum($unit,total)}]
}
puts $file [format "%-10s %9s %10s %10s %10s %10s %10.3f" design "" "" "" "" "" [expr {1e3 * $design}]]
close $file
