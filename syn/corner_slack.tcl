# worst slack of each corner after routing
set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "$corner setup [format %.2f [sta::worst_slack -corner $corner -max]]"
  puts $report "$corner hold [format %.2f [sta::worst_slack -corner $corner -min]]"
}
close $report
