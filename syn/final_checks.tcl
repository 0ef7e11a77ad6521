# FIGURES FOR THE UNIT SUMMARY
set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/unit_checks.rpt w]

set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { $type eq "BLOCK" } {
    incr macros
  } elseif { [string match "CORE*" $type] && ![string match "CORE_*" $type] } {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [string match "ENDCAP*" [$master getType]] } {
    continue
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts $out [format "area_um2 %.1f" $area]

# Every signal net with two or more pins needs wires
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

close $out

# WORST SLACK PER CORNER
set checks $::env(REPORTS_DIR)/unit_checks.rpt
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set out [open $checks a]
    puts $out "slack $delay $corner"
    close $out
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $checks
  }
}

# WORST PATHS PER CORNER
set paths $::env(REPORTS_DIR)/unit_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format end -group_path_count 10 >> $paths
  report_checks -path_delay min -scenes $corner -format end -group_path_count 10 >> $paths
  report_checks -path_delay max -scenes $corner >> $paths
  report_checks -path_delay min -scenes $corner >> $paths
}
