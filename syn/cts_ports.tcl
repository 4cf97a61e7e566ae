# The clock is propagated from here on, so the port delays are set again to count from the
# clock at a register of the unit (syn/bt_top.sdc). The first flip-flop found serves, because
# the tree keeps every register within its skew of the others.
set port_reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {[string match DFF* [get_property $cell ref_name]]} {
    set port_reference $pin
    break
  }
}
if {$port_reference eq ""} {
  error "cts_ports: no flip-flop to time the ports from"
}
source [file join [file dirname [info script]] bt_top.sdc]

# Placement has buffered the reset net by now, so its port takes the budget of the data inputs.
set reset_port [get_ports i_rst_n]
set_input_delay -max $input_max -clock core_clk -reference_pin $port_reference $reset_port
set_input_delay -min $input_min -clock core_clk -reference_pin $port_reference $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
