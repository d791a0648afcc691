# -----------------------------------------------------------------------------
# synth.tcl
# Synthesis of one unit at the slow corner
# -----------------------------------------------------------------------------
# Words: top, output folder, SDC, technology LEF, Liberty files (cells first),
# parameters (NAME=VALUE), largest memory in bits, then the sources.

lassign $argv top out sdc lef libraries parameters memory_bits
set sources [lrange $argv 7 end]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

read_liberty {*}$libraries
read_lef -tech $lef

# Barred as in the flow's settings for this kit. The clock gate wrapper
# instantiates sg13g2_lgcp_1 itself, so that cell stays allowed.
set_dont_use {sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_tie_cells -low {sg13g2_tielo L_LO} -high {sg13g2_tiehi L_HI}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set read_options [list -top $top -define PAV_ICG_CELL]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources

set_design_rules -same_polarity
set_memory_limit $memory_bits
set_reset_inputs rst_n
if {[info exists ::env(SYN_THREADS)] && $::env(SYN_THREADS) ne ""} {
  set_thread_count $::env(SYN_THREADS)
} else {
  set_thread_count 2
}
read_sdc $sdc

# Inner stages guide the equivalence check of the layout
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES)} {
  synthesize -stages $out/stages
} else {
  synthesize
}

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------

report_results                            > $out/results.rpt
report_cell_usage                         > $out/cells.rpt
report_checks -path_count 5               > $out/timing.rpt
report_checks -path_count 200 -format end > $out/endpoints.rpt
report_estimate                           > $out/estimate.rpt
write_register_record -declared $out/registers.txt
write_netlist $out/$top.v
