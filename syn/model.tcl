source [file join [file dirname [info script]] sta_load.tcl]

# A parent design reads the slow model (WC) for setup and the fast model (BC)
# for hold. The models leave out the port delays of the constraint, so a
# parent design charges its own on each path.
set name $::env(DESIGN_NAME)

proc scalar {group value} {
  return "$group\(scalar) { values(\"[format %.3f $value]\"); }"
}

proc write_port_model {name library path corner} {
  set period [get_property [get_clocks core_clock] period]
  set buses {}
  foreach port [get_ports *] {
    set full [get_full_name $port]
    if {$full eq "i_clk"} {
      continue
    }
    if {![regexp {^(.*)\[(\d+)\]$} $full -> bus bit]} {
      set bus $full
      set bit {}
    }
    if {![dict exists $buses $bus]} {
      dict set buses $bus [list [get_property $port direction] {}]
    }
    # The port slack properties are the worst over both corners, which errs
    # on the safe side. Both models must carry the same arcs, because OpenSTA
    # drops an arc of the second corner that the first one lacks.
    set slack [get_property $port slack_max]
    set hold_slack [get_property $port slack_min]
    set lines {}
    if {[get_property $port direction] eq "input"} {
      set cap [expr {[[get_nets $full] pin_capacitance [sta::cmd_scene] max] * 1e15}]
      lappend lines "direction : input;" "capacitance : [format %.4f $cap];"
      # an unloaded input reports a negative slack, so it gets no arc
      # the reset arc leaves out the tree allowance, which the parent charges
      set input_delay [expr {$full eq "i_rst_n" ? $::reset_max : $::input_max}]
      if {$cap > 0 && [string is double -strict $slack] && $slack < $period} {
        set setup [expr {$period - $input_delay - $slack}]
        lappend lines "timing() { related_pin : \"i_clk\"; timing_type : setup_rising;" \
          "  [scalar rise_constraint $setup] [scalar fall_constraint $setup] }"
      }
      if {$cap > 0 && [string is double -strict $hold_slack] && $hold_slack < $period} {
        set hold [expr {$::input_min - $hold_slack}]
        lappend lines "timing() { related_pin : \"i_clk\"; timing_type : hold_rising;" \
          "  [scalar rise_constraint $hold] [scalar fall_constraint $hold] }"
      }
    } else {
      lappend lines "direction : output;"
      if {[string is double -strict $slack] && $slack < $period
          && [string is double -strict $hold_slack]} {
        # the slow model gives the latest output, the fast one the earliest
        if {$corner eq "WC"} {
          set delay [expr {$period - $::output_max - $slack}]
          set slew [get_property $port slew_max]
        } else {
          set delay [expr {$hold_slack - $::output_min}]
          set slew [get_property $port slew_min]
        }
        lappend lines "timing() { related_pin : \"i_clk\"; timing_type : rising_edge;" \
          "  [scalar cell_rise $delay] [scalar cell_fall $delay]" \
          "  [scalar rise_transition $slew] [scalar fall_transition $slew] }"
      }
    }
    set bits [lindex [dict get $buses $bus] 1]
    dict set buses $bus [list [get_property $port direction] [lappend bits $bit $lines]]
  }

  set file [open $path w]
  puts $file "library ($library) {"
  puts $file "  delay_model : table_lookup;"
  puts $file "  time_unit : \"1ps\";"
  puts $file "  voltage_unit : \"1V\";"
  puts $file "  current_unit : \"1mA\";"
  puts $file "  pulling_resistance_unit : \"1kohm\";"
  puts $file "  leakage_power_unit : \"1pW\";"
  puts $file "  capacitive_load_unit (1,fF);"
  foreach edge {rise fall} {
    puts $file "  input_threshold_pct_$edge : 50;"
    puts $file "  output_threshold_pct_$edge : 50;"
    puts $file "  slew_lower_threshold_pct_$edge : 10;"
    puts $file "  slew_upper_threshold_pct_$edge : 90;"
  }
  puts $file "  nom_process : 1.0;"
  puts $file "  nom_temperature : 100.0;"
  puts $file "  nom_voltage : 0.63;"
  dict for {bus entry} $buses {
    set bits [dict keys [lindex $entry 1]]
    if {[lindex $bits 0] ne {}} {
      set high [tcl::mathfunc::max {*}$bits]
      set low [tcl::mathfunc::min {*}$bits]
      puts $file "  type ($bus) { base_type : array; data_type : bit; bit_width : [expr {$high - $low + 1}];\
        bit_from : $high; bit_to : $low; downto : true; }"
    }
  }
  puts $file "  cell ($name) {"
  puts $file "    pin (i_clk) { direction : input; clock : true; capacitance : 0; }"
  dict for {bus entry} $buses {
    lassign $entry direction bits
    if {[lindex [dict keys $bits] 0] eq {}} {
      puts $file "    pin ($bus) {\n      [join [dict get $bits {}] "\n      "]\n    }"
      continue
    }
    puts $file "    bus ($bus) {\n      bus_type : $bus;\n      direction : $direction;"
    dict for {bit lines} $bits {
      puts $file "      pin (\"${bus}\[$bit\]\") {\n        [join $lines "\n        "]\n      }"
    }
    puts $file "    }"
  }
  puts $file "  }\n}"
  close $file
}

# A design with a path from an input to an output gets the full extracted
# model. write_timing_model runs one search per input bit, which takes hours
# on the large units, so a design bounded by registers is modelled from the
# slack of each port bit instead, found in one timing update.
set through [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max]
foreach corner {WC BC} {
  sta::set_cmd_scene [sta::find_scene $corner]
  set library ${name}_$corner
  set path $::env(OZK_MODEL_DIR)/$::env(OZK_MODEL_NAME)_$corner.lib
  if {[llength $through] > 0} {
    puts "model $corner: extracted, paths from inputs to outputs"
    write_timing_model -scene $corner -library_name $library $path
  } else {
    puts "model $corner: from port slacks, no path from an input to an output"
    write_port_model $name $library $path $corner
  }
}
