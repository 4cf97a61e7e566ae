source [file join [file dirname [info script]] floorplan.tcl]

# The decoder read data of each lane group leaves at the group's end of the die, at the bottom
# for groups 0 to 3 and at the top for groups 4 to 7, beside its channel where the channel's
# end has too few places. The fill beats come in on the left edge and the read-out beats leave
# on the right, both within the band between the rows.
lassign $::env(BT_MACRO_HALO) halo_x halo_y
set group_bits 384
set banks_per_group 6
set lower [find_macros {^g_buffer\[\d\]\.g_bank\[([0-9]|1[0-9]|2[0-3])\]\.}]
set upper [find_macros {^g_buffer\[\d\]\.g_bank\[(2[4-9]|3[0-9]|4[0-7])\]\.}]
set band_low [expr {[lindex [macros_span $lower y] 1] + $halo_y}]
set band_high [expr {[lindex [macros_span $upper y] 0] - $halo_y}]

for {set group 0} {$group < 8} {incr group} {
  set first [expr {$group * $banks_per_group}]
  set left [find_macros "^g_buffer\\\[0\\\]\\.g_bank\\\[$first\\\]\\."]
  set right [find_macros "^g_buffer\\\[0\\\]\\.g_bank\\\[[expr {$first + 3}]\\\]\\."]
  set begin [lindex [macros_span $left x] 0]
  set end [lindex [macros_span $right x] 1]
  set bits {}
  for {set bit [expr {$group * $group_bits}]} {$bit < ($group + 1) * $group_bits} {incr bit} {
    lappend bits "o_rd_data\[$bit\]"
  }
  set edge [expr {$group < 4 ? "bottom" : "top"}]
  set_io_pin_constraint -pin_names $bits -region [format "%s:%.3f-%.3f" $edge $begin $end]
}

set_io_pin_constraint -pin_names [port_names {i_fill_* o_fill_ready}] \
  -region [format "left:%.3f-%.3f" $band_low $band_high]
set_io_pin_constraint -pin_names [port_names {o_wbrd_* i_wbrd_ready}] \
  -region [format "right:%.3f-%.3f" $band_low $band_high]
