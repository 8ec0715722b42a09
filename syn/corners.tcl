# Per-corner slack and routing completeness of the final layout

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_path w]

# Report worst slack and total negative slack per corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "%s %s worst_slack %.1f tns %.1f" $corner $check $worst $total]
  }
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

close $report
puts "corners: wrote $report_path"
