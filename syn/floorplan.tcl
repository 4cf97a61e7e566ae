proc microns {value} {
  return [expr {$value / double([[ord::get_db_block] getDbUnitsPerMicron])}]
}

proc die_box {} {
  set die [[ord::get_db_block] getDieArea]
  return [list [microns [$die xMin]] [microns [$die yMin]] [microns [$die xMax]] [microns [$die yMax]]]
}

proc core_box {} {
  set core [[ord::get_db_block] getCoreArea]
  return [list [microns [$core xMin]] [microns [$core yMin]] [microns [$core xMax]] [microns [$core yMax]]]
}

# instance names as written in the RTL, without the escapes of the netlist
proc plain_name {inst} {
  return [string map {\\ ""} [$inst getName]]
}

# macros whose plain names match a regular expression, in name order
proc find_macros {pattern} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] && [regexp -- $pattern [plain_name $inst]]} {
      lappend found [list [plain_name $inst] $inst]
    }
  }
  if {$found eq {}} {
    error "floorplan: no macro matches $pattern"
  }
  return [lmap entry [lsort -dictionary -index 0 $found] {lindex $entry 1}]
}

proc macro_width {inst} {
  return [microns [[$inst getMaster] getWidth]]
}

proc macro_height {inst} {
  return [microns [[$inst getMaster] getHeight]]
}

# left or right: the edge of the unturned macro that holds its signal pins
proc pin_edge {master} {
  set sum 0.0
  set count 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$mterm getBBox]
    set sum [expr {$sum + ([$box xMin] + [$box xMax]) / 2.0}]
    incr count
  }
  if {$sum / $count < [$master getWidth] / 2.0} {
    return left
  }
  return right
}

# Places macros from the bottom up in one column whose left edge is at x, with their pins
# facing the side given, spread evenly between y_low and y_high.
proc place_stack {macros x facing y_low y_high} {
  set used 0.0
  foreach inst $macros {
    set used [expr {$used + [macro_height $inst]}]
  }
  set gap [expr {($y_high - $y_low - $used) / ([llength $macros] + 1)}]
  if {$gap < -1e-6} {
    error "floorplan: [llength $macros] macros do not fit between y = $y_low and $y_high"
  }
  set y [expr {$y_low + $gap}]
  foreach inst $macros {
    set orientation [expr {[pin_edge [$inst getMaster]] eq $facing ? "R0" : "MY"}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    set y [expr {$y + [macro_height $inst] + $gap}]
  }
}

# Closes the stretches of the given edges that lie beside a macro, with its halo, to pins, so
# that pins face the channels between macros.
proc close_edges_at_macros {edges reach} {
  lassign [core_box] x_low y_low x_high y_high
  lassign [die_box] die_left die_bottom die_right die_top
  lassign $::env(BT_MACRO_HALO) halo_x halo_y
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set box [$inst getBBox]
    set left [expr {[microns [$box xMin]] - $halo_x}]
    set right [expr {[microns [$box xMax]] + $halo_x}]
    set bottom [expr {[microns [$box yMin]] - $halo_y}]
    set top [expr {[microns [$box yMax]] + $halo_y}]
    foreach edge $edges {
      switch $edge {
        bottom { set near [expr {$bottom - $y_low < $reach}]; set span [list $left $right $die_right] }
        top { set near [expr {$y_high - $top < $reach}]; set span [list $left $right $die_right] }
        left { set near [expr {$left - $x_low < $reach}]; set span [list $bottom $top $die_top] }
        right { set near [expr {$x_high - $right < $reach}]; set span [list $bottom $top $die_top] }
      }
      if {$near} {
        lassign $span begin end limit
        exclude_io_pin_region -region [format "%s:%.3f-%.3f" $edge [expr {max($begin, 0.0)}] \
          [expr {min($end, $limit)}]]
      }
    }
  }
}

# the extent in x or y of a list of macros, as {low high} in microns
proc macros_span {macros axis} {
  set low 1e9
  set high -1e9
  foreach inst $macros {
    set box [$inst getBBox]
    if {$axis eq "x"} {
      set low [expr {min($low, [microns [$box xMin]])}]
      set high [expr {max($high, [microns [$box xMax]])}]
    } else {
      set low [expr {min($low, [microns [$box yMin]])}]
      set high [expr {max($high, [microns [$box yMax]])}]
    }
  }
  return [list $low $high]
}

proc port_names {pattern} {
  return [lmap port [get_ports $pattern] {get_full_name $port}]
}
