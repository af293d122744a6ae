# slow corner only, pin loads without wires, hierarchical netlist
foreach lib $::env(STA_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The reset synchronizer outputs have no buffer tree before placement, so the
# recovery and removal checks are left to the layout run, as in the units.
set sta_recovery_removal_checks_enabled 0

# worst path of the whole design
report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(STA_REPORT)
report_tns -digits 1 >> $::env(STA_REPORT)
report_wns -digits 1 >> $::env(STA_REPORT)

# worst setup slack into the registers of each top-level instance, and into the outputs
set worst [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set unit [lindex [split $name /] 0]
  set slack [get_property $pin slack_max]
  if {$slack eq "INF" || $slack eq ""} {
    continue
  }
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {$slack eq "INF" || $slack eq ""} {
    continue
  }
  if {![dict exists $worst outputs] || $slack < [dict get $worst outputs]} {
    dict set worst outputs $slack
  }
}

set summary [open $::env(STA_SUMMARY) w]
foreach unit [lsort [dict keys $worst]] {
  puts $summary [format "%s %.1f" $unit [dict get $worst $unit]]
}
close $summary
