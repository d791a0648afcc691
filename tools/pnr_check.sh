#!/bin/sh
# -----------------------------------------------------------------------------
# pnr_check.sh
# Routing, DRC and corner timing verdict of one layout
# -----------------------------------------------------------------------------
# Usage: pnr_check.sh WORK_DIR UNIT
# Prints one line of figures and exits 1 when a net is unrouted, the router
# left a DRC violation, a corner has negative setup or hold slack, a port
# lacks a delay, or a figure is missing.

work=$1
unit=$2

signoff=$work/reports/ihp-sg13g2/$unit/base/signoff.txt
route=$work/logs/ihp-sg13g2/$unit/base/5_2_route.json

[ -f "$signoff" ] || { echo "FAIL pnr-$unit: no $signoff"; exit 1; }
[ -f "$route" ] || { echo "FAIL pnr-$unit: no $route"; exit 1; }

drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' "$route")
[ -n "$drc" ] || { echo "FAIL pnr-$unit: no DRC count in $route"; exit 1; }

awk -v unit="$unit" -v drc="$drc" '
  { value[$1] = $2 }
  END {
    status = 0
    count = split("cells macros cell_area die_area signal_nets unrouted_nets setup_slack_slow hold_slack_slow setup_slack_fast hold_slack_fast port_delays", names, " ")
    for (index_name = 1; index_name <= count; index_name++) {
      if (!(names[index_name] in value)) {
        print "FAIL pnr-" unit ": no " names[index_name] " figure"
        status = 1
      }
    }
    if (status) exit 1

    if (value["unrouted_nets"] != 0) { print "FAIL pnr-" unit ": " value["unrouted_nets"] " unrouted nets"; status = 1 }
    if (drc != 0)                    { print "FAIL pnr-" unit ": " drc " DRC violations"; status = 1 }
    if (value["port_delays"] != "complete") { print "FAIL pnr-" unit ": port delays missing"; status = 1 }
    split("setup_slack_slow hold_slack_slow setup_slack_fast hold_slack_fast", slacks, " ")
    for (index_name = 1; index_name <= 4; index_name++) {
      if (value[slacks[index_name]] + 0 < 0) {
        print "FAIL pnr-" unit ": " slacks[index_name] " " value[slacks[index_name]]
        status = 1
      }
    }

    printf "%s cells %d macros %d area %.0f die %.3f nets %d unrouted %d drc %d setup slow %.3f fast %.3f hold slow %.3f fast %.3f\n",
           unit, value["cells"], value["macros"], value["cell_area"], value["die_area"],
           value["signal_nets"], value["unrouted_nets"], drc,
           value["setup_slack_slow"], value["setup_slack_fast"],
           value["hold_slack_slow"], value["hold_slack_fast"]
    if (status) exit 1
    print "PASS pnr-" unit
  }' "$signoff"
