set clk_period 3012
set io_max [expr {0.2 * $clk_period}]
set input_min 30
set output_min 0

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every unit input, the resets included, comes from a flop of the unit before
# it. A fifth of the period is left for the wire and for any logic ahead of the
# port.
#
# The flop before the port and the one after it sit on the same clock tree as
# this unit's flops, so the port delays are taken from the clock at one of this
# unit's own flops (-reference_pin) and not from the ideal clock at the port.
# Once the clock is propagated, the port delays then follow the tree's
# insertion delay at each corner. A virtual clock with a source latency was
# not used because that latency is one figure for both corners, while the
# tree's insertion differs by about a factor of two between WC and BC.
set reference [lindex [all_registers -clock clk_i -edge_triggered -clock_pins] 0]
if {$reference eq ""} {
  error "no flop on clk_i to take the port delays from"
}

set_input_delay -max $io_max -clock clk_i -reference_pin $reference [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk_i -reference_pin $reference [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_i -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk_i -reference_pin $reference [all_outputs]
