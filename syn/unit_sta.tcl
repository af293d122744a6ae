# slow corner only, pin loads without wires, one unit of the hierarchical netlist
source [file join [file dirname [info script]] sta_setup.tcl]

set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
