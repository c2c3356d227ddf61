# =============================================================================
# pnr_check.tcl : per-corner slack and routing of a finished layout
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics spef
} else {
  estimate_parasitics -global_routing
  set parasitics global_route
}
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/7_mzd_check.rpt w]
puts $report "parasitics $parasitics"
puts $report "time_unit [sta::unit_scale time]"

# Cells and area
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[string match TAPCELL* [$master getName]] || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report "cells $cells"
puts $report [format "area_um2 %.1f" $area]

# Slack per corner
foreach corner {WC BC} {
  puts $report [format "setup_%s %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $report [format "hold_%s %.1f" $corner [sta::worst_slack -corner $corner -min]]
}

# Hold slack at the output ports
foreach corner {WC BC} {
  set paths [find_timing_paths -path_delay min -corner $corner -to [all_outputs] \
    -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    error "no hold path to an output port at $corner"
  }
  puts $report [format "hold_out_%s %.1f" $corner [get_property [lindex $paths 0] slack]]
}

# Unrouted signal nets
# A net with two or more pins and no routed wire counts as unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
