source [file join [file dirname [info script]] floorplan.tcl]

# Each of the eight lane groups (six banks of 64 bits, two buffers each) has two columns of six
# macros that face each other across a channel, where the group's write registers, read
# multiplexers and decoder read registers sit, and whose ends meet the group's read pins.
# Groups 0 to 3 stand in a row at the bottom of the die and groups 4 to 7 at the top, and the
# band between the rows holds the fill assembly and the lane-group shifts, whose wiring runs
# across all groups. Neighbouring groups stand back to back.
lassign [core_box] x_low y_low x_high y_high
set groups_per_row 4
set banks_per_group 6
set width [macro_width [lindex [find_macros {u_macro$}] 0]]
set height [macro_height [lindex [find_macros {u_macro$}] 0]]
# Tiles are whole sites wide, so that back-to-back columns meet exactly and do not overlap by a
# rounding step.
set site 0.054
set tile [expr {floor(($x_high - $x_low) / $groups_per_row / $site) * $site}]
set column [expr {$banks_per_group * $height}]

proc bank_macros {first count} {
  set macros {}
  for {set bank $first} {$bank < $first + $count} {incr bank} {
    foreach buffer {0 1} {
      lappend macros {*}[find_macros "^g_buffer\\\[$buffer\\\]\\.g_bank\\\[$bank\\\]\\."]
    }
  }
  return $macros
}

for {set group 0} {$group < 2 * $groups_per_row} {incr group} {
  set x [expr {$x_low + ($group % $groups_per_row) * $tile}]
  if {$group < $groups_per_row} {
    set bottom $y_low
    set top [expr {$y_low + $column + 1.0}]
  } else {
    set bottom [expr {$y_high - $column - 1.0}]
    set top $y_high
  }
  set first [expr {$group * $banks_per_group}]
  place_stack [bank_macros $first 3] $x right $bottom $top
  place_stack [bank_macros [expr {$first + 3}] 3] [expr {$x + $tile - $width}] left $bottom $top
}
