# Placement has buffered the reset net by now, so its port takes the budget of the data inputs
# in syn/bt_top.sdc, and the constraints written from here on keep it.
set reset_port [get_ports i_rst_n]
set reset_period [get_property [get_clocks core_clk] period]
set_input_delay -max [expr {0.4 * $reset_period}] -clock core_clk $reset_port
set_input_delay -min 35 -clock core_clk $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
