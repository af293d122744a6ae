set clk_period 3012
set io_max [expr {0.2 * $clk_period}]
set input_min 30
set output_min 0

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# resets and data ports
set reset_ports {}
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[string match *rst_n* [get_full_name $port]]} {
    lappend reset_ports $port
  } else {
    lappend data_inputs $port
  }
}

# Every unit input comes from a flop of the unit before it. A fifth of the
# period is left for the wire and for any logic ahead of the port.
set_input_delay -max $io_max -clock clk_i $data_inputs
set_input_delay -min $input_min -clock clk_i $data_inputs
set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# The resets have no buffer tree before placement, so their timing is left
# to the layout run and only data pins are timed here.
set_false_path -from $reset_ports
