# slow corner only, pin loads without wires
foreach lib $::env(STA_LIB_FILES) {
  read_liberty $lib
}

set period 3012
set io_delay [expr {0.2 * $period}]
set required [expr {$period - $io_delay}]

# the adaptation unit answers slot REG_UNIT_ADAPT = 1 of the response array
set slot_width 34
set slot 1
set hit_bit [expr {$slot * $slot_width + 33}]
set error_bit [expr {$slot * $slot_width + 32}]
set rdata_low [expr {$slot * $slot_width}]

proc worst_slack {args} {
  set paths [eval find_timing_paths -path_delay max -group_path_count 1 $args]
  if {[llength $paths] == 0} {
    error "no path for $args"
  }
  return [get_property [lindex $paths 0] slack]
}

# logic delay of a port-to-port path, less the input delay at the unit boundary
proc port_logic {args} {
  global required io_delay
  return [expr {$required - [eval worst_slack $args] - $io_delay}]
}

proc port_pins {name low high} {
  set pins {}
  for {set bit $low} {$bit <= $high} {incr bit} {
    lappend pins [get_ports "$name\[$bit\]"]
  }
  return $pins
}

# register block
read_verilog $::env(STA_REGS_NETLIST)
link_design avr_regs
read_sdc $::env(STA_SDC)
set regs_data [port_logic -from [get_ports {paddr_i* pwdata_i* pstrb_i*}] -to [get_ports unit_req_o*]]
set regs_control [port_logic -from [get_ports {psel_i penable_i pwrite_i}] -to [get_ports unit_req_o*]]
set regs_error [port_logic -from [get_ports [list "unit_rsp_i\[$hit_bit\]" "unit_rsp_i\[$error_bit\]"]] \
                  -to [get_ports pslverr_o]]
set regs_rdata [port_logic -from [port_pins unit_rsp_i $rdata_low [expr {$rdata_low + 31}]] \
                  -to [get_ports prdata_o*]]

# adaptation unit, reg_req_t is read 47, write 46, addr 45:36, wdata 35:4, strb 3:0
read_verilog $::env(STA_ADAPT_NETLIST)
link_design avr_adapt
read_sdc $::env(STA_SDC)
set data_in [port_pins reg_req_i 0 45]
set control_in [port_pins reg_req_i 46 47]
set response [port_pins reg_rsp_o 32 33]
set rdata_out [port_pins reg_rsp_o 0 31]
set check_flops [get_pins -hierarchical *ratio_ok_q*/D]
set check_slack [worst_slack -from $data_in -to $check_flops]
set flop_error [expr {$required - [worst_slack -from [get_cells -hierarchical *ratio_ok_q*] -to $response]}]
set data_error [port_logic -from $data_in -to $response]
set control_error [port_logic -from $control_in -to $response]
set data_rdata [port_logic -from $data_in -to $rdata_out]
set control_rdata [port_logic -from $control_in -to $rdata_out]

# sums across both units, with the input and output delays at the APB pins
set summary [open $::env(STA_SUMMARY) w]

proc line {name terms} {
  global period summary
  set total [expr [join $terms +]]
  set rounded {}
  foreach term $terms {
    lappend rounded [format %.0f $term]
  }
  puts $summary [format "%-30s %s = %.0f ps, slack %+.0f ps" $name [join $rounded " + "] $total [expr {$period - $total}]]
}

puts $summary [format "%-30s %.0f + adaptation unit slack %+.0f ps, slack %+.0f ps" \
  "apb to ratio check flops" $regs_data $check_slack [expr {$check_slack - $regs_data}]]
line "ratio check flop to pslverr_o" [list $flop_error $regs_error $io_delay]
line "apb address to pslverr_o" [list $io_delay $regs_data $data_error $regs_error $io_delay]
line "apb control to pslverr_o" [list $io_delay $regs_control $control_error $regs_error $io_delay]
line "apb address to prdata_o" [list $io_delay $regs_data $data_rdata $regs_rdata $io_delay]
line "apb control to prdata_o" [list $io_delay $regs_control $control_rdata $regs_rdata $io_delay]
close $summary
