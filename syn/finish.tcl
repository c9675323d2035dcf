set report $::env(REPORTS_DIR)/6_corners.rpt
set file [open $report w]
close $file

proc section {title} {
  set file [open $::report a]
  puts $file "\n=========================================================================="
  puts $file "finish $title"
  puts $file "--------------------------------------------------------------------------"
  close $file
}

proc note {line} {
  set file [open $::report a]
  puts $file $line
  close $file
}

# worst slack of each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  section "$corner worst slack"
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $delay]
    note "$check [format %.1f [expr {$slack * 1e12}]] ps"
  }
  foreach delay {max min} {
    section "$corner report_checks -path_delay $delay"
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded >> $report
  }
}

# signal nets left without a wire
section "unrouted nets"
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
note "unrouted nets $unrouted"
