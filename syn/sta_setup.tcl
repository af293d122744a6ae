# slow-corner libraries, one netlist, the unit constraints
foreach lib $::env(STA_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The resets have no buffer tree before placement, so their timing is left to
# the layout run and only data pins are timed here.
foreach port [all_inputs -no_clocks] {
  if {[string match *rst_n* [get_full_name $port]]} {
    set_false_path -from $port
  }
}
