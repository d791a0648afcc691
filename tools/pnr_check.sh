#!/bin/sh
# -----------------------------------------------------------------------------
# pnr_check.sh
# Routing, DRC and corner timing verdict of one layout
# -----------------------------------------------------------------------------
# Usage: pnr_check.sh WORK_DIR UNIT
# Prints one line of figures and exits 1 when a net is unrouted or open, the
# router left a DRC violation, counted or not, a corner has negative setup or
# hold slack or none at all, a port lacks a delay, a register or endpoint is
# untimed, the parasitics were not extracted, or a figure is missing.

work=$1
unit=$2

signoff=$work/reports/ihp-sg13g2/$unit/base/signoff.txt
route=$work/logs/ihp-sg13g2/$unit/base/5_2_route.json

[ -f "$signoff" ] || { echo "FAIL pnr-$unit: no $signoff"; exit 1; }
[ -f "$route" ] || { echo "FAIL pnr-$unit: no $route"; exit 1; }

# The router writes its counts at the end of each run, and the highest count
# of all runs is taken. Violations that it leaves out of its count (in cells,
# in the supply grid, at fill or blockages) are violations all the same.
drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9][0-9]*\) *,\{0,1\} *$/\1/p' "$route" | sort -n | tail -1)
drc_other=$(sed -n 's/.*"detailedroute__route__drc_errors_not_counted": *\([0-9][0-9]*\) *,\{0,1\} *$/\1/p' "$route" | sort -n | tail -1)
[ -n "$drc" ] || { echo "FAIL pnr-$unit: no DRC count in $route"; exit 1; }
[ -n "$drc_other" ] || { echo "FAIL pnr-$unit: no count of uncounted DRC violations in $route"; exit 1; }

awk -v unit="$unit" -v drc="$drc" -v drc_other="$drc_other" '
  { value[$1] = $2 }
  END {
    status = 0
    count = split("cells macros cell_area die_area signal_nets clock_nets unrouted_nets routing parasitics setup_slack_slow hold_slack_slow setup_slack_fast hold_slack_fast port_delays timing_checks", names, " ")
    for (index_name = 1; index_name <= count; index_name++) {
      if (!(names[index_name] in value)) {
        print "FAIL pnr-" unit ": no " names[index_name] " figure"
        status = 1
      }
    }
    if (status) exit 1

    # Counts are whole numbers and slacks plain decimals. A slack of 1e20 ns
    # or more is what the timer returns when no path was timed.
    split("cells macros signal_nets clock_nets unrouted_nets", counts, " ")
    for (index_name = 1; index_name <= 5; index_name++) {
      if (value[counts[index_name]] !~ /^[0-9]+$/) {
        print "FAIL pnr-" unit ": unparsed " counts[index_name] " " value[counts[index_name]]
        status = 1
      }
    }
    split("setup_slack_slow hold_slack_slow setup_slack_fast hold_slack_fast", slacks, " ")
    for (index_name = 1; index_name <= 4; index_name++) {
      slack = value[slacks[index_name]]
      if (slack !~ /^-?[0-9]+(\.[0-9]+)?$/) {
        print "FAIL pnr-" unit ": unparsed " slacks[index_name] " " slack
        status = 1
      } else if (slack + 0 < 0) {
        print "FAIL pnr-" unit ": " slacks[index_name] " " slack
        status = 1
      } else if (slack + 0 >= 1e20) {
        print "FAIL pnr-" unit ": " slacks[index_name] " " slack ", no path timed"
        status = 1
      }
    }
    if (status) exit 1

    if (value["unrouted_nets"] != 0)        { print "FAIL pnr-" unit ": " value["unrouted_nets"] " unrouted nets"; status = 1 }
    if (value["routing"] != "complete")     { print "FAIL pnr-" unit ": routing " value["routing"] ", a wire misses a pin"; status = 1 }
    if (drc != 0)                           { print "FAIL pnr-" unit ": " drc " DRC violations"; status = 1 }
    if (drc_other != 0)                     { print "FAIL pnr-" unit ": " drc_other " DRC violations outside the router count"; status = 1 }
    if (value["parasitics"] != "extracted") { print "FAIL pnr-" unit ": parasitics " value["parasitics"] ", not extracted"; status = 1 }
    if (value["port_delays"] != "complete") { print "FAIL pnr-" unit ": port delays missing"; status = 1 }
    if (value["timing_checks"] != "complete") { print "FAIL pnr-" unit ": unclocked registers or untimed endpoints"; status = 1 }

    printf "%s cells %d macros %d area %.0f die %.3f nets %d unrouted %d drc %d setup slow %.3f fast %.3f hold slow %.3f fast %.3f\n",
           unit, value["cells"], value["macros"], value["cell_area"], value["die_area"],
           value["signal_nets"], value["unrouted_nets"], drc,
           value["setup_slack_slow"], value["setup_slack_fast"],
           value["hold_slack_slow"], value["hold_slack_fast"]
    if (status) exit 1
    print "PASS pnr-" unit
  }' "$signoff"
