# Unit layout figures

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set summary [open $::env(REPORTS_DIR)/unit_summary.txt w]

# Count cells and area without fillers and taps
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" $cell_area]
puts $summary [format "core_um2 %.1f" $core_area]
puts $summary [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Take the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_%s_ps %.1f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "hold_%s_ps %.1f" $corner [worst_slack -min -corner $corner]]
}

# Count the router's violations from its report
# A report with text but no violation line is written as unparsed, which fails the table.
set violations 0
set other_lines 0
set drc_report [open $::env(REPORTS_DIR)/5_route_drc.rpt]
while {[gets $drc_report line] >= 0} {
  if {[string match "*violation type*" $line]} {
    incr violations
  } elseif {[string trim $line] ne ""} {
    incr other_lines
  }
}
close $drc_report
if {$violations == 0 && $other_lines > 0} {
  puts $summary "drc unparsed"
} else {
  puts $summary "drc $violations"
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"
close $summary

# List the worst setup endpoints of each corner for the path review
sta::redirect_file_begin $::env(REPORTS_DIR)/unit_paths.txt
foreach corner $::env(CORNERS) {
  puts "corner $corner"
  report_checks -path_delay max -corner $corner -group_path_count 80 -endpoint_path_count 1 -format end
}
sta::redirect_file_end
