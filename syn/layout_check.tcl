set results $::env(CHECK_RESULTS_DIR)
set out $::env(CHECK_OUT_DIR)

define_corners wc bc
foreach lib $::env(CHECK_WC_LIBS) {
  read_liberty -corner wc $lib
}
foreach lib $::env(CHECK_BC_LIBS) {
  read_liberty -corner bc $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

set summary [open $out/layout.txt w]
foreach corner {wc bc} {
  report_checks -corner $corner -path_delay max -group_path_count 10 -format end > $out/layout_${corner}_max.rpt
  report_checks -corner $corner -path_delay max >> $out/layout_${corner}_max.rpt
  report_checks -corner $corner -path_delay min -group_path_count 10 -format end > $out/layout_${corner}_min.rpt
  report_checks -corner $corner -path_delay min >> $out/layout_${corner}_min.rpt

  # the scene queries answer in seconds
  set scene [sta::find_scene $corner]
  puts $summary "${corner}_setup_wns [format %.1f [expr {1e12 * [sta::worst_slack_scene $scene max]}]]"
  puts $summary "${corner}_hold_wns [format %.1f [expr {1e12 * [sta::worst_slack_scene $scene min]}]]"
}

# signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted"
close $summary
