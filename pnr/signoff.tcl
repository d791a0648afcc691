# -----------------------------------------------------------------------------
# signoff.tcl
# Routing and corner timing figures of the final layout
# -----------------------------------------------------------------------------

# Runs at the end of the final report, on the extracted parasitics, and writes
# one "name value" line per figure to signoff.txt in the reports folder.

set signoff_file [open $::env(REPORTS_DIR)/signoff.txt w]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# Every net with two or more pins but the supplies must carry routed wire,
# clock nets included
set signal_nets   0
set clock_nets    0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {$type eq "CLOCK"} {
    incr clock_nets
  } else {
    incr signal_nets
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts "unrouted net [$net getName]"
  }
}

# A net whose wire misses one of its pins has wire all the same, so the
# connection of every pin is checked as well
set routed [design_is_routed -verbose]

puts $signoff_file "signal_nets   $signal_nets"
puts $signoff_file "clock_nets    $clock_nets"
puts $signoff_file "unrouted_nets $unrouted_nets"
puts $signoff_file "routing       [expr {$routed ? "complete" : "open"}]"

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------

# Fill and antenna cells are left out of the cell count and the cell area
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set cells      0
set macros     0
set cell_area  0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die      [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu) / 1.0e6}]

puts $signoff_file "cells         $cells"
puts $signoff_file "macros        $macros"
puts $signoff_file [format "cell_area     %.0f" $cell_area]
puts $signoff_file [format "macro_area    %.0f" $macro_area]
puts $signoff_file [format "die_area      %.3f" $die_area]

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

# Without extraction rules, or without detailed route, the final report
# times on estimated parasitics
set extracted [expr {[env_var_exists_and_non_empty RCX_RULES] && !$::env(SKIP_DETAILED_ROUTE)
                     && [file exists $::env(RESULTS_DIR)/6_final.spef]}]
puts $signoff_file "parasitics    [expr {$extracted ? "extracted" : "estimated"}]"

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $signoff_file [format "setup_slack_%-5s %.4f" $corner $setup]
  puts $signoff_file [format "hold_slack_%-5s  %.4f" $corner $hold]

  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Each port but the clock needs a minimum and a maximum delay, rise and fall
set port_delays [check_setup -verbose -no_input_delay -no_output_delay]
puts $signoff_file "port_delays   [expr {$port_delays ? "complete" : "missing"}]"

# An unclocked register or an untimed endpoint has no slack, so a late path
# through it would not show in the figures above
set timing_checks [check_setup -verbose -no_clock -unconstrained_endpoints -multiple_clock -loops \
                     -generated_clocks -clock_gating]
puts $signoff_file "timing_checks [expr {$timing_checks ? "complete" : "missing"}]"

close $signoff_file
