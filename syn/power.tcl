# -----------------------------------------------------------------------------
# power.tcl
# Power of the synthesized encoder per unit
# -----------------------------------------------------------------------------
# The tool takes no script arguments, so they come from the environment:
# POWER_NETLIST, POWER_TOP, POWER_SDC, POWER_ACTIVITY (a SAIF file or
# "default"), POWER_REPORT and POWER_LIBS (Liberty files, cells first), and
# POWER_SPEF, the parasitics of a routed netlist, where there is one.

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
if {[info exists ::env(POWER_SPEF)] && $::env(POWER_SPEF) ne ""} {
  read_spef $::env(POWER_SPEF)
  set_propagated_clock [all_clocks]
}

# Register outputs, gated clocks and ports from the RTL run; the rest is
# propagated
if {$activity ne "default"} {
  read_saif -scope $top $activity
}

# -----------------------------------------------------------------------------
# Instances
# -----------------------------------------------------------------------------

# Power of every instance in watts, with its cell. The instances are summed
# by unit afterwards, from the connections of the netlist.
set scene [sta::cmd_scene]
set file [open $report w]
foreach instance [get_cells *] {
  set total [lindex [sta::instance_power $instance $scene] 3]
  puts $file "[get_full_name $instance] [get_property $instance ref_name] $total"
}
close $file
