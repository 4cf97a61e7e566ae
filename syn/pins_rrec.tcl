source [file join [file dirname [info script]] floorplan.tcl]

# The soft bits and blocks come in at the bottom, and the sums leave at the top, each only
# where a channel meets the edge.
close_edges_at_macros {bottom top} 5
set_io_pin_constraint -direction input -region bottom:*
set_io_pin_constraint -direction output -region top:*
