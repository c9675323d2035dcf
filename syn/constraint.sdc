current_design $::env(DESIGN_NAME)

set clock_period 3255
set input_max [expr {$clock_period * 0.2}]
set input_min 50
set output_max [expr {$clock_period * 0.2}]
set output_min 50

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# Before placement one inverter or buffer can drive every reset pin of a
# unit, and its slew, extrapolated from the Liberty tables, reaches several
# nanoseconds. make synth therefore sets OZK_RESET_IDEAL. Every net that the
# reset port reaches through buffers and inverters is then given zero load,
# so that its driver switches as if unloaded, and the reset input is charged
# reset_tree ps more than the other inputs for the buffer tree that
# placement builds. Six levels of BUFx4f at fanout 8, enough for 262,144
# pins, take 236 ps at the slow corner without wire. The logic that the reset
# meets on its way to a flip-flop or an output is timed as it is.
set reset_tree 300
set reset_max $input_max

# The port net keeps its pin load, which the unit models read as the reset
# pin capacitance. The port itself drives it without delay.
proc reset_tree_nets {} {
  set nets {}
  set todo [list {*}[get_nets i_rst_n]]
  while {[llength $todo] > 0} {
    set net [lindex $todo 0]
    set todo [lrange $todo 1 end]
    foreach pin [get_pins -of_objects $net -filter "direction == input"] {
      if {[get_property $pin is_hierarchical]} {
        lappend todo {*}[get_nets [get_full_name $pin]]
        continue
      }
      set cell [get_cells -of_objects $pin]
      set lib [get_lib_cells -of_objects $cell]
      if {[get_property $lib is_buffer] || [get_property $lib is_inverter]} {
        set out [get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
        lappend nets {*}$out
        lappend todo {*}$out
      }
    }
  }
  return $nets
}

if {[info exists ::env(OZK_RESET_IDEAL)] && $::env(OZK_RESET_IDEAL)} {
  set reset_max [expr {$input_max + $reset_tree}]
  set_input_delay -max $reset_max -clock core_clock [get_ports i_rst_n]
  set tree [reset_tree_nets]
  if {[llength $tree] > 0} {
    set_load -subtract_pin_load 0 $tree
  }
}
