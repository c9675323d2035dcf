source [file join [file dirname [info script]] sta_load.tcl]

# same sections as the stock post-synthesis report
set report $::env(REPORTS_DIR)/1_Post_synthesis.rpt
set file [open $report w]
close $file

proc section {title} {
  set file [open $::report a]
  puts $file "\n=========================================================================="
  puts $file "Post synthesis $title"
  puts $file "--------------------------------------------------------------------------"
  close $file
}

section report_worst_slack
report_worst_slack -max >> $report
# A path between two unit models has the same delay at both corners, so the
# critical path is reported at the slow corner to avoid picking the fast one.
section "report_checks -path_delay max"
report_checks -path_delay max -scenes WC -fields {slew cap input net fanout} -format full_clock_expanded \
  >> $report
section "worst reset path"
report_checks -path_delay max -scenes WC -from [get_ports i_rst_n] -format full_clock_expanded >> $report
section "report_checks -path_delay min"
report_checks -path_delay min -fields {slew cap input net fanout} -format full_clock_expanded \
  >> $report
# Hold across a unit boundary is timed at the fast corner only, where the
# unit models carry their hold arcs.
section "BC worst hold slack"
set file [open $report a]
puts $file "hold [format %.1f [expr {[sta::worst_slack_scene [sta::find_scene BC] min] * 1e12}]] ps"
close $file
section "BC report_checks -path_delay min"
report_checks -path_delay min -scenes BC -format full_clock_expanded >> $report
section check_setup
check_setup -verbose -unconstrained_endpoints >> $report

# worst path into and out of each unit that stands as a model
if {[llength $::env(OZK_MODELS)] > 0} {
  section "unit boundaries"
  foreach cell [get_cells *] {
    if {[lsearch -exact $::env(SYNTH_BLACKBOXES) [get_property $cell ref_name]] < 0} {
      continue
    }
    set file [open $report a]
    puts $file "\n[get_full_name $cell] ([get_property $cell ref_name])"
    close $file
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    set outputs [get_pins -of_objects $cell -filter "direction == output"]
    report_checks -path_delay max -to $inputs -format summary >> $report
    report_checks -path_delay max -through $outputs -format summary >> $report
    report_checks -path_delay min -scenes BC -to $inputs -format summary >> $report
    report_checks -path_delay min -scenes BC -through $outputs -format summary >> $report
  }
}
