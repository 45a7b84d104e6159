# Sign-off figures of the routed layout

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Write the worst setup and hold slack of each corner
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $signoff "worst $check slack $name none"
      continue
    }
    set slack [sta::time_sta_ui [[lindex $paths 0] slack]]
    puts $signoff [format "worst %s slack %s %.1f" $check $name $slack]
  }
}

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

# Count the timed clear and preset pins by the flop that drives them
# A path runs back through the clock tree, so look for the source flop among
# all of its pins. A design script may name further sources before it sources
# this one.
if {![info exists clear_sources]} {
  set clear_sources {}
}
set clear_sources [linsert $clear_sources 0 reset *u_rst_sync?chain*]
foreach {source pattern} $clear_sources {
  set clear_pins($source) 0
}
set other_pins 0
set paths [find_timing_paths -path_group asynchronous -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach path_end $paths {
  set names {}
  foreach pin [[$path_end path] pins] {
    lappend names [get_full_name $pin]
  }
  set found 0
  foreach {source pattern} $clear_sources {
    if {[lsearch -glob $names $pattern] >= 0} {
      incr clear_pins($source)
      set found 1
      break
    }
  }
  if {!$found} {
    incr other_pins
  }
}
foreach {source pattern} $clear_sources {
  puts $signoff "asynchronous pins from $source $clear_pins($source)"
}
puts $signoff "asynchronous pins from other sources $other_pins"

# Count violating endpoints over all corners
puts $signoff "setup violations [sta::endpoint_violation_count max]"
puts $signoff "hold violations [sta::endpoint_violation_count min]"

# Count signal nets without wires
set block [ord::get_db_block]
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $signoff "unrouted nets $open_nets"

# Add up cells, core area and utilization
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $signoff "cells $cells"
puts $signoff [format "core area %.1f" $core_area]
puts $signoff [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
close $signoff
