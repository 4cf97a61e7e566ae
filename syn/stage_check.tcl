set results $::env(CHECK_RESULTS_DIR)
set stage $::env(CHECK_STAGE)
set out $::env(CHECK_OUT_DIR)

define_corners wc bc
foreach lib $::env(CHECK_WC_LIBS) {
  read_liberty -corner wc $lib
}
foreach lib $::env(CHECK_BC_LIBS) {
  read_liberty -corner bc $lib
}
read_db $results/$stage.odb
read_sdc $results/$stage.sdc
source $::env(CHECK_RC)

# from the clock tree on, clocks are propagated; wires are those of global routing where the
# stage has them, and otherwise estimated from the placement
if {![string match {[123]_*} $stage]} {
  set_propagated_clock [all_clocks]
}
if {[grt::have_routes]} {
  set parasitics global_route
  estimate_parasitics -global_routing
} else {
  set parasitics placement
  estimate_parasitics -placement
}

set summary [open $out/stage_$stage.txt w]
puts $summary "parasitics $parasitics"
foreach corner {wc bc} {
  report_checks -corner $corner -path_delay max -group_path_count 10 -format end > $out/stage_${stage}_${corner}_max.rpt
  report_checks -corner $corner -path_delay max >> $out/stage_${stage}_${corner}_max.rpt
  report_checks -corner $corner -path_delay min -group_path_count 10 -format end > $out/stage_${stage}_${corner}_min.rpt
  report_checks -corner $corner -path_delay min >> $out/stage_${stage}_${corner}_min.rpt

  set scene [sta::find_scene $corner]
  puts $summary "${corner}_setup_wns [format %.1f [expr {1e12 * [sta::worst_slack_scene $scene max]}]]"
  puts $summary "${corner}_hold_wns [format %.1f [expr {1e12 * [sta::worst_slack_scene $scene min]}]]"
}

set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller]} {
    incr cells
  }
}
puts $summary "cells $cells"
puts $summary "macros $macros"
set core [$block getCoreArea]
set micron [$block getDbUnitsPerMicron]
puts $summary "core_area [format %.0f [expr {double([$core dx]) * [$core dy] / $micron / $micron}]]"
close $summary
