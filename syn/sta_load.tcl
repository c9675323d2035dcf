define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }

  # setup is read at WC and hold at BC
  foreach unit $::env(OZK_MODELS) {
    read_liberty -corner $corner $::env(OZK_MODEL_DIR)/${unit}_$corner.lib
  }
}

# The netlist keeps the parameters of a black-box instance, which the Verilog
# reader of OpenSTA rejects, so they are dropped from a copy.
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
if {[llength $::env(SYNTH_BLACKBOXES)] > 0} {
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
}
read_verilog $netlist
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
