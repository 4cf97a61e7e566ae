set corner $::env(STA_CORNER)
set out $::env(STA_OUT_DIR)

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# setup and hold by pin loads alone, since nothing is placed yet
check_setup -verbose > $out/sta_${corner}_setup_check.rpt
report_checks -path_delay max -group_path_count 20 -format end > $out/sta_${corner}_max.rpt
report_checks -path_delay max >> $out/sta_${corner}_max.rpt
report_checks -path_delay min -group_path_count 20 -format end > $out/sta_${corner}_min.rpt
report_checks -path_delay min >> $out/sta_${corner}_min.rpt

set summary [open $out/sta_${corner}.txt w]
puts $summary "setup_wns [format %.1f [sta::worst_slack -max]]"
puts $summary "setup_tns [format %.1f [sta::total_negative_slack -max]]"
puts $summary "hold_wns [format %.1f [sta::worst_slack -min]]"
puts $summary "hold_tns [format %.1f [sta::total_negative_slack -min]]"
close $summary
