set report_path $::env(REPORTS_DIR)/6_pf_signoff.rpt
set report [open $report_path w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}

# UNROUTED NETS
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
