# Checks of a routed layout, after the final report

# The final report (POST_FINAL_REPORT_TCL runs at its end) has extracted the routed wires with
# RCX_RULES and read them back. The hook reads that SPEF again, so that its slacks are those of the
# routed wires whatever the report did. Each figure goes on a line of 6_checks.txt, "none" where it
# could not be had, for tools/pnr_report.py.

set reports $::env(REPORTS_DIR)
set results $::env(RESULTS_DIR)
set checks_path $reports/6_checks.txt
set path_report $reports/6_slacks.rpt
set drc_report $reports/6_drc.rpt
file delete -force $checks_path $path_report $drc_report
set checks [open $checks_path w]

# Read the parasitics of the routed wires
set spef $results/6_final.spef
set extracted 0
if {[info exists ::env(RCX_RULES)] && $::env(RCX_RULES) ne "" && [file exists $spef]
    && [file size $spef] > 0} {
  read_spef $spef
  set extracted 1
}
puts $checks "extracted $extracted"

# Count drivers without parasitics, leaving out outputs that drive nothing
set annotation $reports/6_annotation.txt
report_parasitic_annotation -report_unannotated > $annotation
set block [ord::get_db_block]
set handle [open $annotation r]
set counts {}
set bare_drivers 0
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Found (\d+) (partially )?unannotated drivers\.$} $line -> count]} {
    lappend counts $count
  } elseif {[regexp {^\s+(\S+)$} $line -> pin]} {
    set iterm [$block findITerm $pin]
    if {$iterm eq "NULL"} {
      incr bare_drivers
      continue
    }
    set net [$iterm getNet]
    if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      incr bare_drivers
    }
  }
}
close $handle
if {[llength $counts] == 2} {
  puts $checks "unannotated $bare_drivers"
} else {
  puts $checks "unannotated none"
}

# Count signal nets of two pins or more that have no wire
set bare 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr bare
  }
}
puts $checks "unrouted $bare"
puts $checks "routed [design_is_routed]"
puts $checks "opens [check_wiring]"

# Check the rules on the final layout, as the router checks them
drt::check_drc -output_file $drc_report -marker_name final_check
set category [$block findMarkerCategory final_check]
if {$category eq "NULL"} {
  puts $checks "drc none"
} else {
  puts $checks "drc [$category getMarkerCount]"
}

# Count the endpoints and inputs that have no constraint, which no slack covers. Messages of a
# timing update that the check starts are passed by.
sta::with_output_to_variable setup_text {
  check_setup -verbose -unconstrained_endpoints -no_input_delay -no_clock
}
set unconstrained 0
set setup_lines [split [string trim $setup_text] "\n"]
foreach line $setup_lines {
  if {[regexp {There (are|is) (\d+) } $line -> verb count]} {
    incr unconstrained $count
  } elseif {![regexp {^(\s|\[WARNING |\[INFO )} $line]} {
    set unconstrained none
    break
  }
}
puts $checks "unconstrained $unconstrained"
set handle [open $reports/6_unconstrained.txt w]
puts $handle $setup_text
close $handle

# Write the worst setup and hold slack of each corner, "none" where no path is timed
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    if {$extracted == 0 || abs($slack) >= 1e29} {
      puts $checks "$corner $check none"
    } else {
      puts $checks [format "%s %s %.2f" $corner $check $slack]
    }
    puts "pnr_checks: $corner worst $check slack $slack"
    report_checks -corner $corner -path_delay $delay -format full -fields {fanout} >> $path_report
  }
}

# Add the worst paths from the reset input
set reset [get_ports -quiet i_rst_n]
if {[llength $reset] > 0} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      report_checks -from $reset -corner $corner -path_delay $delay -format full \
        -fields {fanout} >> $path_report
    }
  }
}
puts $checks "end"
close $checks
