# Sign-off figures of the routed transmit sequencer

source [file join [file dirname [info script]] signoff.tcl]

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt a]

# Write the worst recovery and removal slack of each corner
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $signoff "worst $check slack $name none"
      continue
    }
    set slack [sta::time_sta_ui [[lindex $paths 0] slack]]
    puts $signoff [format "worst %s slack %s %.1f" $check $name $slack]
  }
}

# Count the timed clear and preset pins behind the reset and the fault clamp
# A path runs back through the clock tree, so look for the source flop among
# all of its pins.
set reset_pins 0
set clamp_pins 0
set other_pins 0
set paths [find_timing_paths -path_group asynchronous -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach path_end $paths {
  set names {}
  foreach pin [[$path_end path] pins] {
    lappend names [get_full_name $pin]
  }
  if {[lsearch -glob $names *u_rst_sync?chain*] >= 0} {
    incr reset_pins
  } elseif {[lsearch -glob $names *u_fault_sync?release_chain*] >= 0} {
    incr clamp_pins
  } else {
    incr other_pins
  }
}
puts $signoff "asynchronous pins from reset $reset_pins"
puts $signoff "asynchronous pins from fault clamp $clamp_pins"
puts $signoff "asynchronous pins from other sources $other_pins"
close $signoff
