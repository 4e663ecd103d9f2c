source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The routed parasitics of the final report, or the global route estimate
# where the flow did not extract them.
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  estimate_parasitics -global_routing
}
set_propagated_clock [all_clocks]

set reports $::env(REPORTS_DIR)
set summary [open $reports/layout_summary.txt w]

# Values go out in ps whatever unit the first Liberty file chose.
proc ps {value} {
  return [format "%.1f" [expr {$value * [sta::unit_scale time] * 1e12}]]
}

# CELLS AND AREA
# Fillers, tap cells and other physical-only cells are left out of the cell
# count and of the utilization.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type]
      || [string match ENDCAP* $type] || [regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" $area]
puts $summary [format "core_um2 %.1f" $core_area]
puts $summary [format "utilization_pct %.1f" [expr {100.0 * $area / $core_area}]]

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted [$net getName]"
  }
}
puts $summary "unrouted_nets $unrouted"

# SLACK PER CORNER
foreach scene $::env(CORNERS) {
  puts $summary "setup_wns $scene [ps [sta::worst_slack -max -scene $scene]]"
  puts $summary "setup_tns $scene [ps [sta::total_negative_slack -max -scene $scene]]"
  puts $summary "hold_wns $scene [ps [sta::worst_slack -min -scene $scene]]"
  puts $summary "hold_tns $scene [ps [sta::total_negative_slack -min -scene $scene]]"

  report_checks -scenes $scene -path_delay max -group_path_count 10 -sort_by_slack \
    -fields {fanout slew capacitance net} > $reports/layout_setup_$scene.rpt
  report_checks -scenes $scene -path_delay min -group_path_count 10 -sort_by_slack \
    > $reports/layout_hold_$scene.rpt
}

close $summary
