# Worst setup and hold slack of each corner, one slack table per corner and
# delay, for the sign-off check
set corner_report $::env(REPORTS_DIR)/6_corner_slack.rpt
close [open $corner_report w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $corner_report a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -path_delay $delay -corner $corner -format slack_only >> $corner_report
  }
}
