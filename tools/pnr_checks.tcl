# Worst slacks of each corner, after global route

if {![info exists ::env(CORNERS)] || $::env(CORNERS) eq ""} {
  error "pnr_slacks: CORNERS is not set"
}
set slack_path $::env(REPORTS_DIR)/5_slacks.txt
set path_report $::env(REPORTS_DIR)/5_slacks.rpt
file delete -force $slack_path $path_report
set slack_file [open $slack_path w]

# Write "CORNER setup|hold SLACK" for every corner, "none" where no path is timed
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    if {abs($slack) >= 1e29} {
      puts $slack_file "$corner $check none"
    } else {
      puts $slack_file [format "%s %s %.2f" $corner $check $slack]
    }
    puts "pnr_slacks: $corner worst $check slack $slack"
    report_checks -corner $corner -path_delay $delay -format full -fields {fanout} \
      >> $path_report
  }
}
close $slack_file

# Add the worst paths from the reset input
set reset [get_ports -quiet i_rst_n]
if {[llength $reset] > 0} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      report_checks -from $reset -corner $corner -path_delay $delay -format full -fields {fanout} \
        >> $path_report
    }
  }
}
