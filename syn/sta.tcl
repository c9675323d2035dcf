define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# The netlist keeps the parameters of a black-box instance, which the Verilog
# reader of OpenSTA rejects, so they are dropped from a copy.
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
set file [open $netlist r]
set text [read $file]
close $file
foreach module $::env(SYNTH_BLACKBOXES) {
  set pattern [string map [list MODULE $module] {(\n\s*MODULE) #\((?:\n\s*\.\w+\([^()\n]*\),?)+\n\s*\)}]
  regsub -all $pattern $text {\1} text
}
set netlist $::env(RESULTS_DIR)/1_2_yosys_sta.v
set file [open $netlist w]
puts -nonewline $file $text
close $file
read_verilog $netlist
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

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
section "report_checks -path_delay max"
report_checks -path_delay max -fields {slew cap input net fanout} -format full_clock_expanded \
  >> $report
section "report_checks -path_delay min"
report_checks -path_delay min -fields {slew cap input net fanout} -format full_clock_expanded \
  >> $report
section check_setup
check_setup -verbose -unconstrained_endpoints >> $report
