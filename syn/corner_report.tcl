# ============================================================================
# corner_report.tcl
# Slack per corner, constraint gaps and unrouted nets
# ============================================================================

set report_name $::env(REPORTS_DIR)/6_corners.rpt
set report_file [open $report_name w]

# ============================================================================
# Slack per corner
# ============================================================================

puts $report_file "==== slack"
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $report_file [format "corner %-4s setup %12.3f hold %12.3f" $corner $setup $hold]
}

# ============================================================================
# Unrouted nets
# ============================================================================

# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report_file "==== routing"
puts $report_file "unrouted $unrouted"

# ============================================================================
# Constraint gaps
# ============================================================================

# Every line below this title names a port or pin without a delay.
puts $report_file "==== constraint gaps"
close $report_file
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $report_name

set report_file [open $report_name a]
puts $report_file "==== end"
close $report_file
