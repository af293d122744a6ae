# slow corner, pin loads without wires, one line per end point pattern
source [file join [file dirname [info script]] sta_setup.tcl]

# mapped cells on the worst path into each end point pattern
foreach pattern $::env(STA_ENDS) {
  set ends [get_pins -hierarchical $pattern]
  if {[llength $ends] == 0} {
    set ends [get_ports $pattern]
  }
  if {[llength $ends] == 0} {
    error "no end point matches $pattern"
  }
  foreach path [find_timing_paths -path_delay max -to $ends -group_path_count 1] {
    set cells 0
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
        incr cells
      }
    }
    puts [format "%s slack %.1f cells %d from %s to %s" $pattern [get_property $path slack] $cells \
            [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}
