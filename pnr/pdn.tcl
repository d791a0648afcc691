# -----------------------------------------------------------------------------
# pdn.tcl
# Power grid of the cells and SRAM macros
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Nets
# -----------------------------------------------------------------------------

add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground

# The macros take the array supply on a pin of its own, joined to the core's
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Cell grid
# -----------------------------------------------------------------------------

define_pdn_grid -name {core} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}

add_pdn_ring -grid {core} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5}

add_pdn_stripe -grid {core} -layer {Metal1}    -width {0.44} -pitch {7.56} -offset {0} \
  -followpins -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal1} -width {2.2}  -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal2} -width {2.2}  -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring

add_pdn_connect -grid {core} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {core} -layers {TopMetal1 TopMetal2}

# -----------------------------------------------------------------------------
# Macro grid
# -----------------------------------------------------------------------------

# The macro supply pins are vertical Metal4 bars. The logic supply bars reach
# only about 30 um in from the pin edge, so the Metal5 stripes keep a pitch of
# 20 um to cross each bar at least once.
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  }
}

if {$macro_count > 0} {
  define_pdn_grid -macro -default -name {sram} -voltage_domains {CORE} \
    -halo {2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {4.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
