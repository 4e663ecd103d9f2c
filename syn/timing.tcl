source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset paths are left out before placement. The reset net has no buffer tree
# yet, so its fanout would swamp every report. The layout times them.
set_false_path -from [get_ports rst_n]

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

# HIERARCHY
# Yosys flattens modules below its size threshold and writes their instance
# path into the names with dots, so a unit whose own logic is small shows up
# as u_rd_tracker.u_burst_table. Those dots count as levels. A flop keeps its
# register name, so a flop of a flattened unit is found from its own name.
proc levels_of {path} {
  set levels {}
  foreach part [lrange $path 0 end-1] {
    lappend levels {*}[split $part .]
  }
  set leaf [lindex $path end]
  if {[llength $path] == 1 && [string match {u_*.*} $leaf]} {
    lappend levels [lindex [split $leaf .] 0]
  }
  return $levels
}

# CELLS AND AREA
# Every cell is counted against each hierarchy level above it, so a row
# includes the submodules that Yosys kept. Flops are grouped by register name
# to find the arrays that stayed in flops.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
set flops 0
set latches 0
array set macros {}
array set level_cells {}
array set level_flops {}
array set level_area {}
array set level_macros {}
array set register_bits {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set is_flop 0
  set is_macro 0
  incr cells
  set area [expr {$area + $cell_area}]
  if {[$master isBlock]} {
    incr macros($name)
    set is_macro 1
  } elseif {[string match *DFF* $name]} {
    incr flops
    set is_flop 1
  } elseif {[string match DHL* $name] || [string match DLL* $name]} {
    incr latches
  }

  set path [split [string map {\\ {}} [$inst getName]] /]
  set hierarchy [levels_of $path]
  set levels [list top]
  for {set depth 1} {$depth <= [llength $hierarchy]} {incr depth} {
    lappend levels [join [lrange $hierarchy 0 [expr {$depth - 1}]] /]
  }
  foreach level $levels {
    incr level_cells($level)
    incr level_flops($level) $is_flop
    incr level_macros($level) $is_macro
    set level_area($level) [expr {[info exists level_area($level)] ? $level_area($level) + $cell_area : $cell_area}]
  }

  if {$is_flop} {
    set register [lindex $path end]
    regsub {\$_.*$} $register {} register
    regsub {(\[[0-9]+\])+$} $register {} register
    incr register_bits([join [lreplace $path end end $register] /])
  }
}
puts $summary "cells $cells"
puts $summary [format "area_um2 %.1f" $area]
puts $summary "flops $flops"
puts $summary "latches $latches"
foreach name [lsort [array names macros]] {
  puts $summary "macro $name $macros($name)"
}

set hierarchy [open $reports/synth_hierarchy.txt w]
foreach level [lsort [array names level_cells]] {
  puts $hierarchy [format "%s %d %d %.3f %d" $level $level_cells($level) $level_flops($level) \
    $level_area($level) $level_macros($level)]
}
close $hierarchy

set registers [open $reports/synth_registers.txt w]
foreach register [array names register_bits] {
  puts $registers "$register_bits($register) $register"
}
close $registers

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

# WORST PATHS
# One line per path with the hierarchy levels it passes through, in order.
proc level_of {pin} {
  set hierarchy [levels_of [lrange [split [get_full_name $pin] /] 0 end-1]]
  if {[llength $hierarchy] == 0} {
    return top
  }
  return [join $hierarchy /]
}

foreach {kind delay scene} {setup max WC hold min BC} {
  set path_end [lindex [find_timing_paths -scenes $scene -path_delay $delay \
    -group_path_count 1 -sort_by_slack] 0]
  if {$path_end eq ""} {
    continue
  }
  set crossed {}
  set cells_on_path {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set level [level_of $pin]
    if {[lindex $crossed end] ne $level} {
      lappend crossed $level
    }
    set owner [file dirname [get_full_name $pin]]
    if {$owner ne "." && [lindex $cells_on_path end] ne $owner} {
      lappend cells_on_path $owner
    }
  }
  puts $summary "worst_${kind}_path $scene [endpoint_line $path_end] [llength $cells_on_path] [join $crossed ,]"
}

close $summary
