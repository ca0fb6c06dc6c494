# Routed nets, size and slack at every corner of one laid-out unit.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The layout is judged against the project's SDC as committed, which
# replaces the flow's copy of it clock by clock and port by port.
read_sdc $::env(SDC_FILE)

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/7_corners.rpt w]

# ROUTED NETS
# A net counts when it joins two or more pins. Power nets are routed by the
# power grid, not by the router.
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "routed_nets $routed_nets"

# SIZE
# Taps, fillers and other physical-only cells are left out.
set physical_only [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report "cells $cells"
puts $report [format "area_um2 %.1f" $area]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $report [format "setup_ps %s %.1f" $corner $setup]
  puts $report [format "hold_ps %s %.1f" $corner $hold]
  report_checks -corner $corner -path_delay max -digits 1 -format full_clock_expanded
  report_checks -corner $corner -path_delay min -digits 1 -format full_clock_expanded
}
close $report
