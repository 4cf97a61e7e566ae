set clock_period 2500

create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 75 [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]
set_clock_transition 20 [get_clocks core_clk]

# Logic outside the unit may take 40 % of the period at every port, which leaves a path from
# an input straight to an output 20 %. Two units joined at a port can still take 120 % between
# them, so paths across units are timed only where the whole top is built. The earliest change
# at an input is a fast-corner clock-to-output, and outputs promise no less.
set port_share 0.4
set input_max [expr {$port_share * $clock_period}]
set input_min 35
set output_max [expr {$port_share * $clock_period}]
set output_min -25

# The reset net has no buffers before placement, so its port is left out here and is timed
# from clock tree synthesis on (syn/cts_ports.tcl).
set data_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "i_clk" && $name ne "i_rst_n"} {
    lappend data_inputs $port
  }
}

# Port delays count from the clock at the register on the far side of the port. The top's clock
# tree brings the clock to the registers of every unit at one time, so that register sees the
# clock when this unit's own registers do, one tree latency after the clock port. The latency
# is 315 to 340 ps at WC in bt_harq and 547 to 577 ps in bt_load, less at BC, and grows with
# the die, so the budgets count from the ideal edge only while the clock is ideal. From clock
# tree synthesis on, syn/cts_ports.tcl reads this file again with port_reference set to the
# clock pin of one register of the unit, and every port delay then counts from the clock's
# arrival there, at each corner.
if {[info exists port_reference]} {
  set_input_delay -max $input_max -clock core_clk -reference_pin $port_reference $data_inputs
  set_input_delay -min $input_min -clock core_clk -reference_pin $port_reference $data_inputs
  set_output_delay -max $output_max -clock core_clk -reference_pin $port_reference [all_outputs]
  set_output_delay -min $output_min -clock core_clk -reference_pin $port_reference [all_outputs]
} else {
  set_input_delay -max $input_max -clock core_clk $data_inputs
  set_input_delay -min $input_min -clock core_clk $data_inputs
  set_output_delay -max $output_max -clock core_clk [all_outputs]
  set_output_delay -min $output_min -clock core_clk [all_outputs]
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
