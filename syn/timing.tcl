source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports $::env(REPORTS_DIR)
set summary [open $reports/synth_summary.txt w]

# Values go out in ps whatever unit the first Liberty file chose.
proc ps {value} {
  return [format "%.1f" [expr {$value * [sta::unit_scale time] * 1e12}]]
}

proc endpoint_line {path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  return "[ps [get_property $path_end slack]] $start $end"
}

# CLOCK
puts $summary "period_ps [ps [get_property [get_clocks clk] period]]"

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
set flops 0
set latches 0
array set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros($name)
  } elseif {[string match *DFF* $name]} {
    incr flops
  } elseif {[string match DHL* $name] || [string match DLL* $name]} {
    incr latches
  }
}
puts $summary "cells $cells"
puts $summary [format "area_um2 %.1f" $area]
puts $summary "flops $flops"
puts $summary "latches $latches"
foreach name [lsort [array names macros]] {
  puts $summary "macro $name $macros($name)"
}

# SLACK PER CORNER
foreach scene $::env(CORNERS) {
  puts $summary "setup_wns $scene [ps [sta::worst_slack -max -scene $scene]]"
  puts $summary "setup_tns $scene [ps [sta::total_negative_slack -max -scene $scene]]"
  puts $summary "hold_wns $scene [ps [sta::worst_slack -min -scene $scene]]"
  puts $summary "hold_tns $scene [ps [sta::total_negative_slack -min -scene $scene]]"

  report_checks -scenes $scene -path_delay max -group_path_count 20 -sort_by_slack \
    -fields {fanout slew capacitance net} > $reports/timing_setup_$scene.rpt
  report_checks -scenes $scene -path_delay min -group_path_count 20 -sort_by_slack \
    > $reports/timing_hold_$scene.rpt
}

# ENDPOINTS
# Every constrained endpoint once, worst first, for the per-unit figures.
foreach {kind delay scene} {setup max WC hold min BC} {
  set path_ends [find_timing_paths -scenes $scene -path_delay $delay \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  set endpoints [open $reports/endpoints_${kind}_$scene.txt w]
  foreach path_end $path_ends {
    puts $endpoints [endpoint_line $path_end]
  }
  close $endpoints
}

close $summary
