# worst slack of each corner after routing
# Setup and hold are those of the clock's paths, recovery and removal those of the reset pins
# that are not tied off. A block without such pins gets none. A group with no path, or reset
# pins of which any lacks a path, gets untimed, which the layout report takes as a failure.
# A pin counts as tied off only when a tie cell drives it, because a case analysis in the
# constraints also makes a pin constant and would otherwise drop it from the count.
proc tied {pin} {
  foreach driver [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin] -filter "direction == output"] {
    if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      return 1
    }
  }
  return 0
}

set reset_pins {}
foreach pin [all_registers -async_pins] {
  if {![tied $pin]} {
    lappend reset_pins $pin
  }
}

proc worst {corner group delay} {
  set paths [find_timing_paths -path_group $group -path_delay $delay -corner $corner -sort_by_slack]
  if {[llength $paths] == 0} {
    return untimed
  }
  return [format %.2f [get_property [lindex $paths 0] slack]]
}

# The one search over every reset pin gives both the coverage and the worst slack.
proc worst_reset {corner delay pins} {
  set paths [find_timing_paths -to $pins -path_group asynchronous -path_delay $delay -corner $corner \
    -group_path_count [llength $pins] -endpoint_path_count 1 -sort_by_slack]
  set ends [dict create]
  foreach path $paths {
    dict set ends [get_full_name [get_property $path endpoint]] 1
  }
  if {[dict size $ends] < [llength $pins]} {
    return untimed
  }
  return [format %.2f [get_property [lindex $paths 0] slack]]
}

set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "$corner setup [worst $corner clk max]"
  puts $report "$corner hold [worst $corner clk min]"
  if {[llength $reset_pins] == 0} {
    puts $report "$corner recovery none"
    puts $report "$corner removal none"
  } else {
    puts $report "$corner recovery [worst_reset $corner max $reset_pins]"
    puts $report "$corner removal [worst_reset $corner min $reset_pins]"
  }
}
close $report
