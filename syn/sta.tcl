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

# The worst paths that start in one unit and end in another, at the top only. A name's unit is
# its first instance, and each core is a unit of its own.
if {[info exists ::env(STA_CROSSINGS)] && $::env(STA_CROSSINGS) > 0} {
  proc unit_of {name} {
    if {[regexp {^(g_core\\?\[[0-9]+\\?\]\.u_core)} $name -> core]} {
      return [string map {\\ {}} $core]
    }
    if {[regexp {^([^./]+)[./]} $name -> instance]} {
      return $instance
    }
    return "(port)"
  }

  report_checks -path_delay max -group_path_count $::env(STA_CROSSINGS) -format summary \
    > $out/sta_${corner}_summary.rpt
  set channel [open $out/sta_${corner}_summary.rpt]
  set crossings {}
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^(\S+) \(.*?\)\s+(\S+) \(.*\)\s+(-?[0-9.]+)\s*$} $line -> start end slack]} {
      set from [unit_of $start]
      set to [unit_of $end]
      if {$from ne $to} {
        lappend crossings [list $slack $from $to $start $end]
      }
    }
  }
  close $channel

  set report $out/sta_${corner}_crossings.rpt
  close [open $report w]
  set pairs [dict create]
  foreach crossing [lsort -real -index 0 $crossings] {
    lassign $crossing slack from to start end
    if {[dict exists $pairs "$from $to"]} {
      continue
    }
    dict set pairs "$from $to" 1
    set channel [open $report a]
    puts $channel "crossing $from $to slack $slack from $start to $end"
    close $channel
    set start_pin [concat [get_pins -quiet $start] [get_ports -quiet $start]]
    set end_pin [concat [get_pins -quiet $end] [get_ports -quiet $end]]
    if {[llength $start_pin] == 1 && [llength $end_pin] == 1} {
      report_checks -from $start_pin -to $end_pin -path_delay max >> $report
    }
  }
}
