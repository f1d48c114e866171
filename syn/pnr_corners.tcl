# Setup and hold at each corner of the routed design, with the parasitics of the final report.
set path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $path w]
puts $report "recovery_removal $::sta_recovery_removal_checks_enabled"
foreach corner {slow fast} {
  puts $report [format "corner %s setup_wns %.3f setup_tns %.3f hold_wns %.3f hold_tns %.3f" \
    $corner [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# ROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted } else { incr routed }
}
puts $report "nets routed $routed unrouted $unrouted"
close $report

# WORST PATHS
foreach corner {slow fast} {
  foreach kind {max min} {
    set report [open $path a]
    puts $report "begin_path $corner $kind"
    close $report
    report_checks -path_delay $kind -corner $corner -format full -digits 3 -fields {fanout} >> $path
    set report [open $path a]
    puts $report "end_path"
    close $report
  }
}
set report [open $path a]
puts $report "end_report"
close $report
