set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT_DIR)

set_thread_count $env(SYNTH_THREADS)

# slow corner first, as the first library sets the units, then the macros
foreach lib [concat $env(SYNTH_LIBS) $env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
set_tie_cells -high $env(SYNTH_TIE_HIGH) -low $env(SYNTH_TIE_LOW)

# sources
set files {}
set list_channel [open $env(SYNTH_FILE_LIST)]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend files $line
  }
}
close $list_channel

# the ram wrappers are black boxes unless SYNTH_RAMS builds them
set box_options {}
foreach module $env(SYNTH_BOXES) {
  lappend box_options -blackbox $module
}

# A mocked memory keeps one word, so that the paths at its ports are timed as at a register.
# The limit is raised to the widest word (the row store, 5,760 bits), which a mock cannot cut,
# so arrays up to that size are built whole.
if {$env(SYNTH_MOCK)} {
  set_memory_limit -mock -keep_mocked 8192
}

if {$env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}
read_rtl -top $top -ignore_assertions -boxes_by_parameters {*}$box_options {*}$files

set_reset_inputs i_rst_n

# registers keep their polarity, so that the equivalence check can pair them
set_design_rules -same_polarity

# A net that reaches the pins of many macros or registers (a read address or read enable
# across a wrapper) gets its buffer tree here, so that the netlist is timed as layout gets it.
if {$env(SYNTH_PIN_TREES) > 0} {
  set_layout_estimate -figures [list pin_trees $env(SYNTH_PIN_TREES)]
}
if {$env(SYNTH_COPY_FANOUT) > 0} {
  set_register_copies -max_fanout $env(SYNTH_COPY_FANOUT)
}

read_sdc $env(SYNTH_SDC)

if {$env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

# reports
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_check_types > $out/design_rules.rpt

set box_channel [open $out/boxes.rpt w]
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  foreach module $env(SYNTH_BOXES) {
    if {[string match "${module}__*" $ref] || $ref eq $module} {
      puts $box_channel "[get_full_name $cell] $ref"
    }
  }
}
close $box_channel

# worst endpoint of each block, with its full path
report_checks -path_count $env(SYNTH_ENDPOINTS) -format end > $out/endpoints.rpt

proc block_of {endpoint} {
  if {![string match */* $endpoint]} {
    return "(outputs)"
  }
  if {[regexp {^([^/]+)/} $endpoint -> instance] && ![string match {*$*} $instance]} {
    set path $instance
  } elseif {![regexp {^(.*)\.[^.]+$} $endpoint -> path]} {
    return "(top)"
  }
  return [regsub -all {\[[0-9]+\]} $path {[*]}]
}

set worst [dict create]
set channel [open $out/endpoints.rpt]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack ([-0-9.]+)(?:, from (\S+))?} $line -> endpoint slack from]} {
    continue
  }
  set block [block_of $endpoint]
  if {![dict exists $worst $block]} {
    dict set worst $block [list $endpoint $slack 0 0 $from]
  }
  lassign [dict get $worst $block] first first_slack count failing first_from
  incr count
  if {$slack < 0} {
    incr failing
  }
  dict set worst $block [list $first $first_slack $count $failing $first_from]
}
close $channel

# A full path per block takes a minute or more on the whole top, so SYNTH_PATHS=0 lists the
# start of each block's worst path only.
set full_paths [expr {![info exists env(SYNTH_PATHS)] || $env(SYNTH_PATHS)}]

set paths_channel [open $out/paths.rpt w]
set rank 0
dict for {block entry} $worst {
  lassign $entry endpoint slack count failing from
  incr rank
  if {!$full_paths} {
    puts $paths_channel "block $block endpoints $count failing $failing slack $slack depth - from $from to $endpoint"
    continue
  }
  set pins [get_pins -quiet $endpoint]
  if {[llength $pins] == 0} {
    set pins [get_ports $endpoint]
  }
  report_checks -to $pins > $out/path_$rank.rpt
  set path_channel [open $out/path_$rank.rpt]
  set text [read $path_channel]
  close $path_channel
  file delete $out/path_$rank.rpt

  set start "-"
  set depth 0
  foreach line [split $text "\n"] {
    regexp {^Startpoint ([^,\s]+)} $line -> start
    if {[regexp { -> } $line]} {
      incr depth
    }
  }
  if {[string match */CLK $start]} {
    incr depth -1
  }
  puts $paths_channel "block $block endpoints $count failing $failing slack $slack depth $depth from $start to $endpoint"
  puts $paths_channel $text
}
close $paths_channel

write_netlist $out/$top.v
