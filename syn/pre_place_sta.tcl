# slow corner only, pin loads without wires
source [file join [file dirname [info script]] sta_setup.tcl]

set report $::env(STA_REPORT)

# worst paths
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
report_tns -digits 1 >> $report
report_wns -digits 1 >> $report
report_worst_slack -max -digits 1 >> $report

# summary line
set paths [find_timing_paths -path_delay max -group_path_count 1]
set summary [open $::env(STA_SUMMARY) w]
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $summary [format "slack_ps %.1f" [get_property $path slack]]
  puts $summary "start $start"
  puts $summary "end $end"
}
foreach path [find_timing_paths -path_delay max -from [all_registers] -to [all_registers] \
                 -group_path_count 1] {
  puts $summary [format "reg_slack_ps %.1f" [get_property $path slack]]
  puts $summary "reg_start [get_full_name [get_property $path startpoint]]"
  puts $summary "reg_end [get_full_name [get_property $path endpoint]]"
}
puts $summary [format "tns_ps %.1f" [total_negative_slack -max]]
close $summary

# worst slack per register group
set groups [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1] {
  set end [get_full_name [get_property $path endpoint]]
  regsub {/[A-Z]+$} $end {} key
  regsub {\$_DFF.*$} $key {} key
  regsub -all {\[[0-9]+\]} $key {} key
  set slack [get_property $path slack]
  if {![dict exists $groups $key] || $slack < [lindex [dict get $groups $key] 0]} {
    set start [get_full_name [get_property $path startpoint]]
    dict set groups $key [list $slack $start $end]
  }
}
set table [open $::env(STA_GROUPS) w]
foreach key [lsort [dict keys $groups]] {
  lassign [dict get $groups $key] slack start end
  puts $table [format "%-40s %8.1f  %s -> %s" $key $slack $start $end]
}
close $table
