# Layout figures of one routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set block [ord::get_db_block]
set report [open $::env(WORK_HOME)/pnr.txt w]

# Take the extracted parasitics of the finish step
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr: $spef is missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

# Count cells, macros and their area, fillers and end caps left out
set cells 0
set macros 0
set area_dbu 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area_dbu [expr {$area_dbu + double([$master getWidth]) * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_dbu [expr {double([$core dx]) * [$core dy]}]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area [format %.1f [expr {$area_dbu / $dbu / $dbu}]]"
puts $report "utilization [format %.1f [expr {100.0 * $area_dbu / $core_dbu}]]"

# Find signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# Report worst setup and hold slack of every corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $report "setup_$corner [format %.1f [sta::time_sta_ui [sta::worst_slack_scene $scene max]]]"
  puts $report "hold_$corner [format %.1f [sta::time_sta_ui [sta::worst_slack_scene $scene min]]]"
  report_checks -path_delay max -scenes $corner -format full_clock -digits 1 \
    > $::env(WORK_HOME)/setup-$corner.rpt
  report_checks -path_delay min -scenes $corner -format full_clock -digits 1 \
    > $::env(WORK_HOME)/hold-$corner.rpt
}
close $report
puts "pnr: wrote $::env(WORK_HOME)/pnr.txt"
