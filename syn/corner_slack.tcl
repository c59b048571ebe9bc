# worst slack of each corner after routing
# Setup and hold are those of the clock's paths, recovery and removal those of the reset pins
# that are not tied off. A block without such pins gets none. Reset pins without a timed path
# get untimed, which the layout report takes as a failure, as it does a group with no path.
set reset_pins 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] ni {0 1}} {
    incr reset_pins
  }
}

proc worst {corner group delay} {
  set paths [find_timing_paths -path_group $group -path_delay $delay -corner $corner -sort_by_slack]
  if {[llength $paths] == 0} {
    return untimed
  }
  return [format %.2f [get_property [lindex $paths 0] slack]]
}

set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "$corner setup [worst $corner clk max]"
  puts $report "$corner hold [worst $corner clk min]"
  if {$reset_pins == 0} {
    puts $report "$corner recovery none"
    puts $report "$corner removal none"
  } else {
    puts $report "$corner recovery [worst $corner asynchronous max]"
    puts $report "$corner removal [worst $corner asynchronous min]"
  }
}
close $report
