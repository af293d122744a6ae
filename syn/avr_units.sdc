set clk_period 3012
set io_max [expr {0.2 * $clk_period}]
set input_min 30
set output_min 0

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every unit input, the resets included, comes from a flop of the unit before
# it. A fifth of the period is left for the wire and for any logic ahead of the
# port.
set_input_delay -max $io_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]
