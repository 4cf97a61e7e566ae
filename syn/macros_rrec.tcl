source [file join [file dirname [info script]] floorplan.tcl]

# Each bank and 64-bit slice has a column of eight macros, the four rows of buffer 0 below those
# of buffer 1. The two banks' columns of a slice face each other across a channel that holds
# the slice's adders and read multiplexers, and neighbouring slices stand back to back. Slices
# 0 to 2 stand left of the die's middle and slices 3 to 5 right of it, so that the soft-bit
# tiles and the placement logic, whose wiring runs in every direction, have a wide channel of
# their own between them instead of crossing the columns on M6.
lassign [core_box] x_low y_low x_high y_high
set slices 6
set channel 26.0
set width [macro_width [lindex [find_macros {u_macro$}] 0]]
set middle [expr {$x_high - $x_low - $slices * (2 * $width + $channel)}]

for {set slice 0} {$slice < $slices} {incr slice} {
  set x [expr {$x_low + $slice * ($channel + 2 * $width) + ($slice >= $slices / 2 ? $middle : 0)}]
  set column "\\.g_column\\\[$slice\\\]\\."
  place_stack [find_macros "^g_bank\\\[0\\\]\\..*$column"] $x right $y_low $y_high
  place_stack [find_macros "^g_bank\\\[1\\\]\\..*$column"] [expr {$x + $width + $channel}] left \
    $y_low $y_high
}
